module acb_regs_events
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_DEPTH = DEF_HT_DEPTH,
    parameter int unsigned SNP_SRC = NUM_SLICES,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic                clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [SOCKET_W-1:0] socket_id_i,

    // link packers and unpackers
    input logic     [NP-1:0]                 flit_i,
    input logic     [NP-1:0]                 data_flit_i,
    input logic     [NP-1:0][NUM_SLICES-1:0] link_req_valid_i,
    input logic     [NP-1:0][NUM_SLICES-1:0] link_req_ready_i,
    input logic     [NP-1:0][   SNP_SRC-1:0] link_snp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the opcode and txn of a snoop are looked at
    input acb_msg_t [NP-1:0][   SNP_SRC-1:0] link_snp_msg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [NP-1:0][   SNP_SRC-1:0] link_snp_ready_i,
    input logic     [NP-1:0]                 proto_err_i,
    input logic     [NP-1:0]                 snp_state_i,

    // responses leaving on die
    input logic     [NP-1:0][DIE_RSP_SLOTS-1:0] die_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the opcode and destination of a response are looked at
    input acb_msg_t [NP-1:0][DIE_RSP_SLOTS-1:0] die_rsp_msg_i,
    // verilator lint_on UNUSEDSIGNAL

    // routing errors with their requests
    input logic                   route_err_i,
    input logic [ROUTE_ERR_W-1:0] route_err_new_i,
    input logic [LINE_ADDR_W-1:0] route_err_addr_i,
    input logic [      TXN_W-1:0] route_err_txn_i,
    input logic [    AGENT_W-1:0] route_err_agent_i,

    // containment counts, registered
    input logic [NP-1:0] count_timeout_i,
    input logic [NP-1:0] count_fence_i,
    input logic [NP-1:0] count_poison_i,

    output acb_stat_t [         NP-1:0] stat_o,
    output logic      [         NP-1:0] proto_err_o,
    output logic      [         NP-1:0] snp_state_o,
    output logic                        route_err_o,
    output logic      [ROUTE_ERR_W-1:0] route_err_new_o,
    output logic      [LINE_ADDR_W-1:0] route_err_addr_o,
    output logic      [      TXN_W-1:0] route_err_txn_o,
    output logic      [    AGENT_W-1:0] route_err_agent_o
);

  `include "acb_assert.svh"

  localparam logic [TXN_INDEX_W-1:0] OWN_SNOOP_BASE = TXN_INDEX_W'(HT_DEPTH / NUM_SLICES);
  localparam logic [2:0] SOCKETS = 3'(NUM_SOCKETS);

  acb_stat_t [NP-1:0] stat_d;

  function automatic logic [STAT_INC_W-1:0] count_ones(logic [SNP_SRC-1:0] bits);
    logic [STAT_INC_W-1:0] sum;
    sum = '0;
    for (int unsigned i = 0; i < SNP_SRC; i++) begin
      sum = sum + STAT_INC_W'(bits[i]);
    end
    return sum;
  endfunction

  // per peer
  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      logic [SNP_SRC-1:0] snoop;
      logic [SNP_SRC-1:0] eviction;
      logic [SNP_SRC-1:0] back_invalidation;

      for (int unsigned k = 0; k < SNP_SRC; k++) begin
        snoop[k] = link_snp_valid_i[p][k] && link_snp_ready_i[p][k];
        eviction[k] = snoop[k] && (link_snp_msg_i[p][k].opcode == OP_SNP_INV);
        back_invalidation[k] = snoop[k] && (link_snp_msg_i[p][k].opcode == OP_SNP_UNIQUE)
                               && (link_snp_msg_i[p][k].txn[TXN_W-1-:2] == UNIT_SNP)
                               && (link_snp_msg_i[p][k].txn[TXN_INDEX_W-1:0] >= OWN_SNOOP_BASE);
      end

      stat_d[p].flit              = flit_i[p];
      stat_d[p].data_flit         = data_flit_i[p];
      stat_d[p].request           = STAT_INC_W'((link_req_valid_i[p] & link_req_ready_i[p]) != '0);
      stat_d[p].snoop             = count_ones(snoop);
      stat_d[p].eviction          = count_ones(eviction);
      stat_d[p].back_invalidation = count_ones(back_invalidation);
      stat_d[p].timeout           = count_timeout_i[p];
      stat_d[p].fence             = count_fence_i[p];
      stat_d[p].poisoned          = count_poison_i[p];

      stat_d[p].retry             = '0;
      for (int unsigned l = 0; l < NP; l++) begin
        for (int unsigned k = 0; k < DIE_RSP_SLOTS; k++) begin
          if (die_rsp_valid_i[l][k] && (die_rsp_msg_i[l][k].opcode == OP_RETRY) && (peer_of(
                  socket_id_i, die_rsp_msg_i[l][k].dst_socket, SOCKETS
              ) == PEER_W'(p))) begin
            stat_d[p].retry = stat_d[p].retry + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o          <= '0;
      proto_err_o     <= '0;
      snp_state_o     <= '0;
      route_err_o     <= 1'b0;
      route_err_new_o <= '0;
    end else begin
      stat_o          <= stat_d;
      proto_err_o     <= proto_err_i;
      snp_state_o     <= snp_state_i;
      route_err_o     <= route_err_i;
      route_err_new_o <= route_err_new_i;
    end
  end

  always_ff @(posedge clk_i) begin
    route_err_addr_o  <= route_err_addr_i;
    route_err_txn_o   <= route_err_txn_i;
    route_err_agent_o <= route_err_agent_i;
  end

`ifndef SYNTHESIS
  initial begin
    assert ((SNP_SRC < (1 << STAT_INC_W)) && (NP < (1 << STAT_INC_W)))
    else $error("%m: event counts do not fit STAT_INC_W");
  end

  for (genvar p = 0; p < NP; p++) begin : g_checks
    `ACB_ASSERT(one_request_per_link, $onehot0(link_req_valid_i[p] & link_req_ready_i[p]))
  end
`endif

endmodule
