module acb_group_pick #(
    parameter int unsigned N = 192,
    parameter int unsigned PASS_LIMIT = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned GROUP = 64,
    localparam int unsigned SIZE = (N < GROUP) ? N : GROUP,
    localparam int unsigned GROUPS = (N + SIZE - 1) / SIZE
) (
    input  logic                           clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [      N-1:0]             want_i,
    // entries of the first group, picked ahead of the others
    input  logic [      N-1:0]             first_i,
    input  logic                           take_i,
    output logic                           valid_o,
    output logic [INDEX_W-1:0]             index_o,
    output logic [      N-1:0]             onehot_o,
    // held picks of the first and second group's pickers and the group offered in each
    output logic [        1:0][     N-1:0] held_o,
    output logic [        1:0][GROUPS-1:0] group_o
);

  `include "acb_assert.svh"

  localparam int unsigned PASS_W = $clog2(PASS_LIMIT + 1);

  logic [      N-1:0] waiting_q;
  logic [      N-1:0] group_q;
  logic [      N-1:0] first;
  logic               first_valid;
  logic [INDEX_W-1:0] first_index;
  logic [      N-1:0] first_onehot;
  logic               second_valid;
  logic [INDEX_W-1:0] second_index;
  logic [      N-1:0] second_onehot;
  logic               second_turn;
  logic [ PASS_W-1:0] passed_q;
  logic [ GROUPS-1:0] first_group;
  logic [ GROUPS-1:0] second_group;

  // An entry keeps the group it had when it began to wait. Each group's picker keeps its own
  // pointer, so an entry whose group moved while it waited could be passed in both pickers.
  assign first = (waiting_q & group_q) | (~waiting_q & first_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      group_q   <= '0;
    end else begin
      waiting_q <= want_i & ~(take_i ? onehot_o : '0);
      group_q   <= first;
    end
  end

  acb_rr_pick_staged #(
      .N    (N),
      .GROUP(GROUP)
  ) u_first (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_i & first),
      .take_i  (take_i && !second_turn),
      .valid_o (first_valid),
      .index_o (first_index),
      .onehot_o(first_onehot),
      .held_o  (held_o[0]),
      .group_o (first_group)
  );

  acb_rr_pick_staged #(
      .N    (N),
      .GROUP(GROUP)
  ) u_second (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_i & ~first),
      .take_i  (take_i && second_turn),
      .valid_o (second_valid),
      .index_o (second_index),
      .onehot_o(second_onehot),
      .held_o  (held_o[1]),
      .group_o (second_group)
  );

  // the second group gets a turn after PASS_LIMIT picks of the first in a row
  assign second_turn = second_valid && (!first_valid || (32'(passed_q) >= PASS_LIMIT));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (!second_valid || (take_i && second_turn)) begin
      passed_q <= '0;
    end else if (take_i) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  assign valid_o = first_valid || second_valid;
  assign index_o = second_turn ? second_index : first_index;
  assign onehot_o = second_turn ? second_onehot : first_onehot;
  assign group_o[0] = second_turn ? '0 : first_group;
  assign group_o[1] = second_turn ? second_group : '0;

`ifndef SYNTHESIS
  // each group's own picker bounds its wait in picks of the group, and the second group's picks
  // come at least once in PASS_LIMIT + 1
  localparam int unsigned WAIT_BOUND = ((GROUPS + 1) * SIZE + 1) * (PASS_LIMIT + 1);
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  logic [N-1:0][WAIT_W-1:0] waits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waits_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        if (!want_i[entry] || (take_i && onehot_o[entry])) begin
          waits_q[entry] <= '0;
        end else if (take_i && (waits_q[entry] <= WAIT_W'(WAIT_BOUND))) begin
          waits_q[entry] <= waits_q[entry] + 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < N; entry++) begin : g_wait_check
    `ACB_ASSERT(wait_bounded, waits_q[entry] <= WAIT_W'(WAIT_BOUND))
  end

  `ACB_ASSERT(passed_bounded, 32'(passed_q) <= PASS_LIMIT)
  `ACB_ASSERT(take_when_valid, take_i |-> valid_o)
  `ACB_ASSERT(pick_onehot, valid_o |-> $onehot(onehot_o))
  `ACB_ASSERT(pick_is_wanted, valid_o |-> want_i[index_o] && onehot_o[index_o])
`endif

endmodule
