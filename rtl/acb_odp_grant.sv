module acb_odp_grant
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned LOCAL_RSP_DEPTH = 4,
    parameter int unsigned GRANT_DEPTH = 2,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned CLASS_W = (NP > 1) ? $clog2(NP) : 1
) (
    input logic                clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [SOCKET_W-1:0] socket_id_i,

    // retried requesters per home and slice, from the lanes
    input  logic [NP-1:0][NUM_SLICES-1:0][     NP-1:0] record_push_i,
    input  logic [NP-1:0][   AGENT_W-1:0]              push_agent_i,
    output logic [NP-1:0][NUM_SLICES-1:0][     NP-1:0] record_lane_full_o,
    output logic [NP-1:0][NUM_SLICES-1:0]              record_empty_o,

    // one grant per slice into a class that may allocate, unless the slice is held
    input  logic [NUM_SLICES-1:0][     NP-1:0] can_alloc_i,
    input  logic [NUM_SLICES-1:0]              hold_i,
    output logic [NUM_SLICES-1:0]              grant_send_o,
    output logic [NUM_SLICES-1:0][CLASS_W-1:0] grant_peer_o,

    // RETRYs leaving the lane FIFOs toward the die
    input logic     [NP-1:0] local_pop_i,
    input acb_msg_t [NP-1:0] local_head_i,

    // grant queue per slice
    input  logic     [NUM_SLICES-1:0] grant_pop_i,
    output logic     [NUM_SLICES-1:0] grant_empty_o,
    output acb_msg_t [NUM_SLICES-1:0] grant_head_o
);

  `include "acb_assert.svh"

  localparam int unsigned RETRY_DEPTH = 1 << AGENT_W;
  localparam int unsigned RETRY_COUNT_W = 8;
  localparam int unsigned RETRY_HELD_W = $clog2(NP * LOCAL_RSP_DEPTH + 1);
  localparam logic [2:0] SOCKETS = 3'(NUM_SOCKETS);

  logic     [        NP-1:0][NUM_SLICES-1:0]                   record_pop;
  logic     [        NP-1:0][NUM_SLICES-1:0]                   head_valid;
  logic     [        NP-1:0][NUM_SLICES-1:0][     AGENT_W-1:0] head_agent;
  logic     [NUM_SLICES-1:0][        NP-1:0]                   grant_candidate;
  logic     [NUM_SLICES-1:0][        NP-1:0]                   grant_onehot;
  logic     [NUM_SLICES-1:0][   CLASS_W-1:0]                   grant_peer;
  logic     [NUM_SLICES-1:0]                                   grant_send;
  acb_msg_t [NUM_SLICES-1:0]                                   grant_msg;
  logic     [NUM_SLICES-1:0]                                   grant_full;
  logic     [NUM_SLICES-1:0]                                   grant_empty;
  acb_msg_t [NUM_SLICES-1:0]                                   grant_head;
  logic     [        NP-1:0][NUM_SLICES-1:0][RETRY_HELD_W-1:0] retry_held_q;
  logic     [        NP-1:0][NUM_SLICES-1:0]                   retry_held;
  logic     [        NP-1:0][   SLICE_W-1:0]                   local_slice;

  assign grant_send_o  = grant_send;
  assign grant_peer_o  = grant_peer;
  assign grant_empty_o = grant_empty;
  assign grant_head_o  = grant_head;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    // one credit grant per slice, homes in turn
    always_comb begin
      for (int unsigned p = 0; p < NP; p++) begin
        grant_candidate[s][p] = head_valid[p][s] && can_alloc_i[s][p] && !grant_full[s]
                             && !retry_held[p][s];
      end
    end

    logic [NP-1:0] grant_won;

    acb_rr_arb #(
        .N(NP)
    ) u_grant_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (grant_candidate[s]),
        .grant_o      (grant_won),
        .grant_index_o(grant_peer[s]),
        .advance_i    (1'b1)
    );

    assign grant_send[s]   = (grant_candidate[s] != '0) && !hold_i[s];
    assign grant_onehot[s] = grant_won & {NP{grant_send[s]}};

    for (genvar p = 0; p < NP; p++) begin : g_pop
      assign record_pop[p][s] = grant_onehot[s][p];
    end

    logic [     NP-1:0][AGENT_W-1:0] slice_agent;
    logic [AGENT_W-1:0]              grant_agent;

    always_comb begin
      for (int unsigned p = 0; p < NP; p++) begin
        slice_agent[p] = head_agent[p][s];
      end
    end

    acb_onehot_mux #(
        .T(logic [AGENT_W-1:0]),
        .N(NP)
    ) u_agent_mux (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .select_i(grant_won),
        .data_i  (slice_agent),
        .data_o  (grant_agent)
    );

    always_comb begin
      grant_msg[s]            = '0;
      grant_msg[s].opcode     = OP_CREDIT_GRANT;
      grant_msg[s].agent      = grant_agent;
      grant_msg[s].txn        = TXN_W'({UNIT_HT, SLICE_W'(s), TXN_INDEX_W'(0)});
      grant_msg[s].dst_socket = socket_of(socket_id_i, PEER_W'(grant_peer[s]), SOCKETS);
    end

    // verilator lint_off PINCONNECTEMPTY
    acb_fifo #(
        .T    (acb_msg_t),
        .DEPTH(GRANT_DEPTH)
    ) u_grant_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (grant_send[s]),
        .data_i (grant_msg[s]),
        .full_o (grant_full[s]),
        .pop_i  (grant_pop_i[s]),
        .data_o (grant_head[s]),
        .empty_o(grant_empty[s]),
        .count_o()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // A grant waits while a RETRY of its class is still queued toward the die, because an entry
  // freed right after a retry would otherwise let the grant overtake the RETRY it answers.
  always_comb begin
    for (int unsigned l = 0; l < NP; l++) begin
      local_slice[l] = slice_of(local_head_i[l].addr);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_held_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          logic [RETRY_HELD_W-1:0] count;
          count = retry_held_q[p][s];
          for (int unsigned l = 0; l < NP; l++) begin
            count = count + RETRY_HELD_W'(record_push_i[p][s][l]);
            count = count - RETRY_HELD_W'(local_pop_i[l] && (local_head_i[l].opcode == OP_RETRY)
                                          && !local_head_i[l].ordered
                                          && (local_slice[l] == SLICE_W'(s))
                                          && (peer_of(socket_id_i, local_head_i[l].dst_socket, SOCKETS)
                                              == PEER_W'(p)));
          end
          retry_held_q[p][s] <= count;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        retry_held[p][s] = (retry_held_q[p][s] != '0);
      end
    end
  end

  // retried requesters, in arrival order per home and slice

  for (genvar p = 0; p < NP; p++) begin : g_home
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_class
      acb_odp_retry #(
          .LANES  (NP),
          .DEPTH  (RETRY_DEPTH),
          .COUNT_W(RETRY_COUNT_W)
      ) u_retry (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .push_i      (record_push_i[p][s]),
          .push_agent_i(push_agent_i),
          .lane_full_o (record_lane_full_o[p][s]),
          .pop_i       (record_pop[p][s]),
          .head_valid_o(head_valid[p][s]),
          .head_agent_o(head_agent[p][s]),
          .empty_o     (record_empty_o[p][s])
      );
    end
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_grant_checks
    `ACB_ASSERT(grant_push_room, grant_send[s] |-> !grant_full[s])
    `ACB_ASSERT(one_grant_per_slice, $onehot0(grant_onehot[s]))

    for (genvar p = 0; p < NP; p++) begin : g_class_checks
      `ACB_ASSERT(retry_held_bound, 32'(retry_held_q[p][s]) <= NP * LOCAL_RSP_DEPTH)
    end
  end
`endif

endmodule
