module acb_regs_log
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // errors, registered
    input logic [         NP-1:0] proto_err_i,
    input logic [ROUTE_ERR_W-1:0] route_err_new_i,
    input logic [LINE_ADDR_W-1:0] route_err_addr_i,
    input logic [      TXN_W-1:0] route_err_txn_i,
    input logic [    AGENT_W-1:0] route_err_agent_i,
    input logic                   refused_i,
    input logic [ APB_ADDR_W-1:0] refused_addr_i,
    input logic                   timeout_i,
    input logic [     PEER_W-1:0] timeout_peer_i,
    input logic [LINE_ADDR_W-1:0] timeout_addr_i,
    input logic [      TXN_W-1:0] timeout_txn_i,
    input logic [         NP-1:0] link_down_i,
    input logic [         NP-1:0] sw_fence_i,
    input logic                   poison_i,
    input logic [     PEER_W-1:0] poison_peer_i,
    input logic [LINE_ADDR_W-1:0] poison_addr_i,
    input logic [         NP-1:0] snp_state_i,

    // register writes
    input logic                   clear_i,
    input logic [ERROR_CODES-1:0] irq_clear_i,

    output logic                         log_valid_o,
    output acb_error_e                   log_code_o,
    output logic       [     PEER_W-1:0] log_peer_o,
    output logic       [LINE_ADDR_W-1:0] log_addr_o,
    output logic       [      TXN_W-1:0] log_txn_o,
    output logic       [    AGENT_W-1:0] log_agent_o,
    output logic       [ APB_DATA_W-1:0] error_count_o,
    output logic       [ERROR_CODES-1:0] irq_status_o
);

  `include "acb_assert.svh"

  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned ERROR_INC_W = 5;

  logic                         log_capture;
  acb_error_e                   new_code;
  logic       [     PEER_W-1:0] new_peer;
  logic       [LINE_ADDR_W-1:0] new_addr;
  logic       [      TXN_W-1:0] new_txn;
  logic       [    AGENT_W-1:0] new_agent;
  logic                         log_valid_q;
  acb_error_e                   log_code_q;
  logic       [     PEER_W-1:0] log_peer_q;
  logic       [LINE_ADDR_W-1:0] log_addr_q;
  logic       [      TXN_W-1:0] log_txn_q;
  logic       [    AGENT_W-1:0] log_agent_q;
  logic                         route_err;
  logic       [ERROR_INC_W-1:0] error_events;
  logic       [ERROR_INC_W-1:0] error_events_q;
  logic       [     DATA_W-1:0] error_count_q;
  logic       [     DATA_W-1:0] error_count;
  logic       [ERROR_CODES-1:0] irq_set;
  logic       [ERROR_CODES-1:0] irq_status_q;

  // several routing errors can arrive in one cycle, and every one of them counts
  assign route_err = (route_err_new_i != '0);

  always_comb begin
    error_events = ERROR_INC_W'(route_err_new_i) + ERROR_INC_W'(refused_i) + ERROR_INC_W'(timeout_i)
                   + ERROR_INC_W'(poison_i);
    for (int unsigned p = 0; p < NP; p++) begin
      error_events = error_events + ERROR_INC_W'(proto_err_i[p]) + ERROR_INC_W'(link_down_i[p])
                     + ERROR_INC_W'(sw_fence_i[p]) + ERROR_INC_W'(snp_state_i[p]);
    end
  end

  // The errors of a cycle are added to the count one cycle later, to keep the late error inputs
  // off the 32-bit add. ERROR_COUNT reads the count plus the held errors and is exact in every cycle.
  acb_count_add #(
      .WIDTH   (DATA_W),
      .INC_W   (ERROR_INC_W),
      .SATURATE(1'b1)
  ) u_count_add (
      .count_i(error_count_q),
      .inc_i  (error_events_q),
      .count_o(error_count)
  );

  function automatic logic [PEER_W-1:0] lowest_peer(logic [NP-1:0] peers);
    lowest_peer = '0;
    for (int unsigned p = NP; p > 0; p--) begin
      if (peers[p-1]) begin
        lowest_peer = PEER_W'(p - 1);
      end
    end
  endfunction

  // lowest code first, then lowest peer
  always_comb begin
    new_code  = ERR_NONE;
    new_peer  = '0;
    new_addr  = '0;
    new_txn   = '0;
    new_agent = '0;
    if (route_err) begin
      new_code  = ERR_ROUTE;
      new_addr  = route_err_addr_i;
      new_txn   = route_err_txn_i;
      new_agent = route_err_agent_i;
    end else if (proto_err_i != '0) begin
      new_code = ERR_PROTOCOL;
      new_peer = lowest_peer(proto_err_i);
    end else if (refused_i) begin
      new_code = ERR_REFUSED;
      new_addr = LINE_ADDR_W'(refused_addr_i);
    end else if (timeout_i) begin
      new_code = ERR_TIMEOUT;
      new_peer = timeout_peer_i;
      new_addr = timeout_addr_i;
      new_txn  = timeout_txn_i;
    end else if (link_down_i != '0) begin
      new_code = ERR_LINK_DOWN;
      new_peer = lowest_peer(link_down_i);
    end else if (sw_fence_i != '0) begin
      new_code = ERR_FENCE;
      new_peer = lowest_peer(sw_fence_i);
    end else if (poison_i) begin
      new_code = ERR_POISON;
      new_peer = poison_peer_i;
      new_addr = poison_addr_i;
    end else if (snp_state_i != '0) begin
      new_code = ERR_SNP_STATE;
      new_peer = lowest_peer(snp_state_i);
    end
  end

  assign log_capture = (new_code != ERR_NONE) && (!log_valid_q || clear_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q    <= 1'b0;
      log_code_q     <= ERR_NONE;
      log_peer_q     <= '0;
      log_addr_q     <= '0;
      log_txn_q      <= '0;
      log_agent_q    <= '0;
      error_count_q  <= '0;
      error_events_q <= '0;
    end else begin
      if (log_capture) begin
        log_valid_q <= 1'b1;
        log_code_q  <= new_code;
        log_peer_q  <= new_peer;
        log_addr_q  <= new_addr;
        log_txn_q   <= new_txn;
        log_agent_q <= new_agent;
      end else if (clear_i) begin
        log_valid_q <= 1'b0;
        log_code_q  <= ERR_NONE;
        log_peer_q  <= '0;
        log_addr_q  <= '0;
        log_txn_q   <= '0;
        log_agent_q <= '0;
      end

      error_events_q <= error_events;
      if (clear_i) begin
        error_count_q <= '0;
      end else begin
        error_count_q <= error_count;
      end
    end
  end

  // interrupt status
  always_comb begin
    irq_set                  = '0;
    irq_set[ERR_ROUTE-1]     = route_err;
    irq_set[ERR_PROTOCOL-1]  = (proto_err_i != '0);
    irq_set[ERR_REFUSED-1]   = refused_i;
    irq_set[ERR_TIMEOUT-1]   = timeout_i;
    irq_set[ERR_LINK_DOWN-1] = (link_down_i != '0);
    irq_set[ERR_FENCE-1]     = (sw_fence_i != '0);
    irq_set[ERR_POISON-1]    = poison_i;
    irq_set[ERR_SNP_STATE-1] = (snp_state_i != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear_i) | irq_set;
    end
  end

  assign log_valid_o   = log_valid_q;
  assign log_code_o    = log_code_q;
  assign log_peer_o    = log_peer_q;
  assign log_addr_o    = log_addr_q;
  assign log_txn_o     = log_txn_q;
  assign log_agent_o   = log_agent_q;
  assign error_count_o = error_count;
  assign irq_status_o  = irq_status_q;

`ifndef SYNTHESIS
  `ACB_ASSERT(code_when_valid, log_valid_q == (log_code_q != ERR_NONE))
`endif

endmodule
