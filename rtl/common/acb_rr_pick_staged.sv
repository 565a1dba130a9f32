module acb_rr_pick_staged #(
    parameter int unsigned N = 192,
    parameter int unsigned GROUP = 64,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned SIZE = (N < GROUP) ? N : GROUP,
    localparam int unsigned GROUPS = (N + SIZE - 1) / SIZE
) (
    input  logic               clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [      N-1:0] want_i,
    input  logic               take_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o,
    output logic [      N-1:0] onehot_o,
    // the held pick of every group and the group offered, for a select in two stages
    output logic [      N-1:0] held_o,
    output logic [ GROUPS-1:0] group_o
);

  `include "acb_assert.svh"

  localparam int unsigned SIZE_W = (SIZE > 1) ? $clog2(SIZE) : 1;
  localparam int unsigned PAD_N = GROUPS * SIZE;

  logic [ PAD_N-1:0]             want_pad;
  // verilator lint_off UNUSEDSIGNAL
  // padding past N is never wanted
  logic [ PAD_N-1:0]             onehot_pad;
  logic [ PAD_N-1:0]             held_pad;
  // verilator lint_on UNUSEDSIGNAL
  logic [GROUPS-1:0]             live;
  logic [GROUPS-1:0]             grant;
  logic [GROUPS-1:0][SIZE_W-1:0] held_index;

  always_comb begin
    want_pad        = '0;
    want_pad[N-1:0] = want_i;
  end

  // one held pick per group, searched round robin from just past the last pick
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [  SIZE-1:0] want;
    logic [  SIZE-1:0] held_q;
    logic [  SIZE-1:0] above_q;
    logic [SIZE_W-1:0] index_q;
    logic              valid_q;
    logic [  SIZE-1:0] candidate;
    logic [  SIZE-1:0] upper;
    logic [  SIZE-1:0] upper_below;
    logic [  SIZE-1:0] plain_below;
    logic              upper_found;
    logic              found;
    logic [  SIZE-1:0] first;
    logic [  SIZE-1:0] above;
    logic [SIZE_W-1:0] index;
    logic              load;

    assign want      = want_pad[group*SIZE+:SIZE];
    assign candidate = want & ~held_q;
    assign upper     = candidate & above_q;

    always_comb begin
      upper_below = SIZE'({upper, 1'b0});
      plain_below = SIZE'({candidate, 1'b0});
      for (int unsigned shift = 1; shift < SIZE; shift = shift * 2) begin
        upper_below = upper_below | (upper_below << shift);
        plain_below = plain_below | (plain_below << shift);
      end
      upper_found = |upper;
      found       = |candidate;
      first       = upper_found ? (upper & ~upper_below) : (candidate & ~plain_below);
      above       = upper_found ? upper_below : plain_below;
      index       = '0;
      for (int unsigned position = 0; position < SIZE; position++) begin
        index = index | ({SIZE_W{first[position]}} & SIZE_W'(position));
      end
    end

    // A held pick whose want dropped is no longer offered and is replaced.
    assign live[group] = valid_q && ((want & held_q) != '0);
    assign load        = !live[group] || (take_i && grant[group]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        held_q  <= '0;
        index_q <= '0;
        above_q <= '1;
      end else if (load) begin
        valid_q <= found;
        held_q  <= first;
        index_q <= index;
        if (found) begin
          above_q <= above;
        end
      end
    end

    assign held_index[group]            = index_q;
    assign onehot_pad[group*SIZE+:SIZE] = held_q & {SIZE{grant[group]}};
    assign held_pad[group*SIZE+:SIZE]   = held_q;
  end

  if (GROUPS > 1) begin : g_select
    localparam int unsigned SELECT_W = $clog2(GROUPS);

    logic [SELECT_W-1:0] select;
    logic [  SIZE_W-1:0] index;

    // verilator lint_off PINCONNECTEMPTY
    acb_rr_arb #(
        .N(GROUPS)
    ) u_group_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (live),
        .grant_o      (grant),
        .grant_index_o(select),
        .advance_i    (take_i)
    );
    // verilator lint_on PINCONNECTEMPTY

    always_comb begin
      index = '0;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        index = index | ({SIZE_W{grant[group]}} & held_index[group]);
      end
    end

    assign index_o = INDEX_W'({select, index});
  end else begin : g_single
    assign grant   = live;
    assign index_o = INDEX_W'(held_index[0]);
  end

  assign valid_o  = |live;
  assign onehot_o = onehot_pad[N-1:0];
  assign held_o   = held_pad[N-1:0];
  assign group_o  = grant;

`ifndef SYNTHESIS
  // Every entry that keeps its want is taken before the others have been taken this often.
  localparam int unsigned WAIT_BOUND = (GROUPS + 1) * SIZE;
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

  `ACB_ASSERT(take_when_valid, take_i |-> valid_o)
  `ACB_ASSERT(pick_onehot, valid_o |-> $onehot(onehot_o))
  `ACB_ASSERT(pick_is_wanted, valid_o |-> want_i[index_o] && onehot_o[index_o])
  `ACB_ASSERT(group_onehot, $onehot0(group_o))

  // the two stages select the same entry as the one-hot pick
  for (genvar group = 0; group < GROUPS; group++) begin : g_stage_check
    localparam int unsigned LAST = ((group + 1) * SIZE < N) ? (group + 1) * SIZE : N;

    `ACB_ASSERT(held_onehot, $onehot0(held_o[LAST-1:group*SIZE]))
    `ACB_ASSERT(stages_match,
                valid_o |-> onehot_o[LAST-1:group*SIZE]
                == (held_o[LAST-1:group*SIZE] & {(LAST - group * SIZE) {group_o[group]}}))
  end
`endif

endmodule
