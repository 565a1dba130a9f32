module acb_qos
  import acb_pkg::*;
#(
    parameter int unsigned CLASSES  = 3,
    parameter int unsigned ENTRIES  = 192,
    parameter int unsigned FREE_W   = 2,
    // weighted rounds above the floors, else any class below its cap may take the pool
    parameter bit          WEIGHTED = 1'b1
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input acb_quota_t [CLASSES-1:0]                   quota_i,
    input logic       [CLASSES-1:0][QOS_WEIGHT_W-1:0] weight_i,

    // classes with a request waiting for an entry of this pool
    input logic [CLASSES-1:0] request_i,

    // at most one allocation per cycle, in a class whose can_alloc_o was high
    input logic                                   alloc_valid_i,
    // verilator lint_off ASCRANGE
    // a single class gives [-1:0]
    input logic [$clog2(CLASSES)-1:0]             alloc_class_i,
    // verilator lint_on ASCRANGE
    input logic [        CLASSES-1:0][FREE_W-1:0] free_count_i,

    // registered: the class may take one entry in the next cycle
    output logic [CLASSES-1:0]                can_alloc_o,
    output logic [CLASSES-1:0][QOS_CNT_W-1:0] used_o
);

  `include "acb_assert.svh"

  localparam int unsigned SUM_W = QOS_CNT_W + int'($clog2(CLASSES + 1));
  localparam logic [SUM_W-1:0] ENTRIES_SUM = SUM_W'(ENTRIES);

  logic [CLASSES-1:0][QOS_CNT_W-1:0] used_q;
  logic [CLASSES-1:0][QOS_CNT_W-1:0] used_d;
  logic [CLASSES-1:0][QOS_CNT_W-1:0] kept;
  logic [CLASSES-1:0]                can_alloc_d;
  logic [CLASSES-1:0]                can_alloc_q;
  logic [CLASSES-1:0]                alloc_hit;
  logic [CLASSES-1:0]                above_floor;
  logic [CLASSES-1:0]                below_floor_after;
  logic [CLASSES-1:0]                below_cap;
  logic [CLASSES-1:0]                below_cap_after;
  logic [  SUM_W-1:0]                held_sum;
  logic                              pool_room;
  logic                              pool_room_after;
  logic                              pool_grows;
  logic                              pool_left;
  logic [CLASSES-1:0]                floor_next;
  logic [CLASSES-1:0]                pool_next;
  logic [CLASSES-1:0]                candidate;
  logic [CLASSES-1:0]                spent;
  logic [CLASSES-1:0]                spent_now;
  logic [CLASSES-1:0]                spent_after;
  logic                              new_round;

  typedef logic [QOS_WEIGHT_W-1:0] round_count_t;

  round_count_t [CLASSES-1:0] round_q;
  round_count_t [CLASSES-1:0] round_d;
  round_count_t [CLASSES-1:0] round_after;
  round_count_t [CLASSES-1:0] weight;

  // The allocation arrives late, so every compare is made for both outcomes and the
  // allocation only selects between them.
  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      alloc_hit[c]         = alloc_valid_i && ((CLASSES == 1) || (32'(alloc_class_i) == c));
      kept[c]              = used_q[c] - QOS_CNT_W'(free_count_i[c]);
      used_d[c]            = kept[c] + QOS_CNT_W'(alloc_hit[c]);
      above_floor[c]       = (kept[c] >= quota_i[c].floor);
      below_floor_after[c] = ((kept[c] + 1'b1) < quota_i[c].floor);
      below_cap[c]         = (kept[c] < quota_i[c].cap);
      below_cap_after[c]   = ((kept[c] + 1'b1) < quota_i[c].cap);
    end
  end

  // entries held by floors or by use
  always_comb begin
    held_sum = '0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      if (above_floor[c]) begin
        held_sum = held_sum + SUM_W'(kept[c]);
      end else begin
        held_sum = held_sum + SUM_W'(quota_i[c].floor);
      end
    end
  end

  assign pool_room       = (held_sum < ENTRIES_SUM);
  assign pool_room_after = ((held_sum + 1'b1) < ENTRIES_SUM);
  assign pool_grows      = ((alloc_hit & above_floor) != '0);
  assign pool_left       = pool_grows ? pool_room_after : pool_room;

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      spent_now[c]   = (round_q[c] >= weight[c]);
      spent_after[c] = ({1'b0, round_q[c]} + 1'b1 >= {1'b0, weight[c]});
    end
  end

  // where the class would take its next entry
  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      if (alloc_hit[c]) begin
        floor_next[c] = below_floor_after[c];
        pool_next[c]  = below_cap_after[c] && pool_left;
      end else begin
        floor_next[c] = !above_floor[c];
        pool_next[c]  = below_cap[c] && pool_left;
      end
    end
  end

  // Weighted rounds over the shared pool. A class takes at most its weight in pool entries per
  // round, and a new round starts once every class asking for the pool has spent its weight.
  // As above, the late allocation only selects between two compares.
  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      weight[c] = (weight_i[c] == '0) ? round_count_t'(1) : weight_i[c];
      if (alloc_hit[c] && above_floor[c]) begin
        round_after[c] = round_q[c] + 1'b1;
        spent[c]       = spent_after[c];
      end else begin
        round_after[c] = round_q[c];
        spent[c]       = spent_now[c];
      end
      candidate[c] = request_i[c] && !floor_next[c] && pool_next[c];
    end
    new_round = (candidate != '0) && ((candidate & ~spent) == '0);
    round_d   = new_round ? '0 : round_after;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      can_alloc_d[c] = floor_next[c] || (pool_next[c] && (!WEIGHTED || new_round || !spent[c]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      can_alloc_q <= '0;
      round_q     <= '0;
    end else begin
      used_q      <= used_d;
      can_alloc_q <= can_alloc_d;
      round_q     <= round_d;
    end
  end

  assign can_alloc_o = can_alloc_q;
  assign used_o      = used_q;

`ifndef SYNTHESIS
  logic [SUM_W-1:0] used_sum;

  always_comb begin
    used_sum = '0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      used_sum = used_sum + SUM_W'(used_q[c]);
    end
  end

  `ACB_ASSERT(alloc_class_in_range, alloc_valid_i |-> (alloc_hit != '0))
  `ACB_ASSERT(alloc_only_when_allowed, (alloc_hit & ~can_alloc_q) == '0)
  `ACB_ASSERT(total_within_entries, used_sum <= ENTRIES_SUM)

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_checks
    `ACB_ASSERT(no_free_below_zero, QOS_CNT_W'(free_count_i[c]) <= used_q[c])
    `ACB_ASSERT(pool_within_weight,
                WEIGHTED && alloc_hit[c] && above_floor[c] |-> (round_q[c] < weight[c]))
  end
`endif

endmodule
