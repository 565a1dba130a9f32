module acb_odp_retry
  import acb_pkg::*;
#(
    parameter int unsigned LANES   = 3,
    parameter int unsigned DEPTH   = 64,
    parameter int unsigned COUNT_W = 8
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // retried requesters of this home, earlier lanes first
    input  logic [LANES-1:0]              push_i,
    input  logic [LANES-1:0][AGENT_W-1:0] push_agent_i,
    input  logic [LANES-1:0][SLICE_W-1:0] push_slice_i,
    output logic [LANES-1:0]              lane_full_o,

    // oldest requester, taken by a credit grant
    input  logic               pop_i,
    output logic               head_valid_o,
    output logic [AGENT_W-1:0] head_agent_o,
    output logic [SLICE_W-1:0] head_slice_o,
    output logic               empty_o
);

  `include "acb_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + LANES + 1);
  localparam int unsigned RANK_W = $clog2(LANES + 1);
  localparam int unsigned KEYS = NUM_SLICES << AGENT_W;
  localparam int unsigned AGENTS = 1 << AGENT_W;
  // The full flag lags the count by a cycle, so it rises two cycles of pushes early.
  localparam logic [COUNT_W-1:0] COUNT_LIMIT = COUNT_W'((1 << COUNT_W) - 2 * LANES);

  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    logic [AGENT_W-1:0] agent;
  } record_t;

  record_t                               queue_q            [DEPTH];
  logic    [     PTR_W-1:0]              write_ptr_q;
  logic    [     PTR_W-1:0]              read_ptr_q;
  logic    [    FILL_W-1:0]              fill_q;
  logic    [     LANES-1:0][ RANK_W-1:0] rank;
  logic    [     LANES-1:0]              to_queue;
  logic    [     LANES-1:0]              to_spill;
  logic    [    RANK_W-1:0]              queued;
  record_t [     LANES-1:0]              record;
  logic                                  queue_empty;
  logic                                  queue_pop;

  logic    [      KEYS-1:0][COUNT_W-1:0] count_q;
  logic    [      KEYS-1:0]              waiting;
  logic    [      KEYS-1:0]              near_full_q;
  logic                                  spilled;
  logic                                  spill_pop;
  logic    [NUM_SLICES-1:0][ AGENTS-1:0] half_mask_q;
  logic    [NUM_SLICES-1:0]              half_found;
  logic    [NUM_SLICES-1:0][AGENT_W-1:0] half_index;
  logic    [NUM_SLICES-1:0]              masked_found;
  logic    [NUM_SLICES-1:0][AGENT_W-1:0] masked_index;
  logic    [NUM_SLICES-1:0][AGENT_W-1:0] plain_index;
  logic    [   SLICE_W-1:0]              next_slice;
  logic    [   SLICE_W-1:0]              last_slice_q;
  logic                                  spill_head_valid_q;
  record_t                               spill_head_q;

  for (genvar l = 0; l < LANES; l++) begin : g_record
    assign record[l].slice = push_slice_i[l];
    assign record[l].agent = push_agent_i[l];
  end

  // place of each push among this cycle's pushes
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      rank[l] = '0;
      for (int unsigned k = 0; k < l; k++) begin
        rank[l] = rank[l] + RANK_W'(push_i[k]);
      end
    end
  end

  // Once any requester of this home is spilled, every later one is spilled too, so queued
  // requesters stay older than spilled ones.
  always_comb begin
    queued = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      to_queue[l] = push_i[l] && !spilled && ((fill_q + FILL_W'(rank[l])) < FILL_W'(DEPTH));
      to_spill[l] = push_i[l] && !to_queue[l];
      queued      = queued + RANK_W'(to_queue[l]);
    end
  end

  // record queue
  assign queue_empty = (fill_q == '0);
  assign queue_pop   = pop_i && !queue_empty;

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (to_queue[l]) begin
        queue_q[PTR_W'(write_ptr_q+PTR_W'(rank[l]))] <= record[l];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      fill_q      <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(queued);
      read_ptr_q  <= read_ptr_q + PTR_W'(queue_pop);
      fill_q      <= fill_q + FILL_W'(queued) - FILL_W'(queue_pop);
    end
  end

  // spilled requesters, counted per agent and slice
  assign spill_pop = pop_i && queue_empty;

  always_comb begin
    for (int unsigned k = 0; k < KEYS; k++) begin
      waiting[k] = (count_q[k] != '0);
    end
  end

  assign spilled = (waiting != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      near_full_q <= '0;
    end else begin
      for (int unsigned k = 0; k < KEYS; k++) begin
        logic [COUNT_W-1:0] count;
        count = count_q[k];
        for (int unsigned l = 0; l < LANES; l++) begin
          count = count + COUNT_W'(to_spill[l] && (32'(record[l]) == k));
        end
        count = count - COUNT_W'(spill_pop && (32'(spill_head_q) == k));
        count_q[k]     <= count;
        near_full_q[k] <= (count_q[k] >= COUNT_LIMIT);
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_full_o[l] = near_full_q[32'(record[l])];
    end
  end

  // spilled requesters in turn, one part per slice, the slices in turn
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_half
    logic [AGENTS-1:0] half_waiting;

    assign half_waiting = waiting[s*AGENTS+:AGENTS];

    // verilator lint_off PINCONNECTEMPTY
    acb_find_first #(
        .N(AGENTS)
    ) u_masked (
        .req_i   (half_waiting & half_mask_q[s]),
        .found_o (masked_found[s]),
        .index_o (masked_index[s]),
        .onehot_o()
    );

    acb_find_first #(
        .N(AGENTS)
    ) u_plain (
        .req_i   (half_waiting),
        .found_o (half_found[s]),
        .index_o (plain_index[s]),
        .onehot_o()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign half_index[s] = masked_found[s] ? masked_index[s] : plain_index[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_mask_q[s] <= '1;
      end else if (spill_pop && (spill_head_q.slice == SLICE_W'(s))) begin
        half_mask_q[s] <= ~AGENTS'((AGENTS'(2) << spill_head_q.agent) - 1'b1);
      end
    end
  end

  // the next slice after the last served one that has a waiting requester
  always_comb begin
    next_slice = last_slice_q;
    for (int unsigned step = NUM_SLICES - 1; step >= 1; step--) begin
      if (half_found[SLICE_W'(last_slice_q+SLICE_W'(step))]) begin
        next_slice = SLICE_W'(last_slice_q + SLICE_W'(step));
      end
    end
  end

  // The head is registered and dropped for the cycle after a pop, because its count
  // is updated only then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_head_valid_q <= 1'b0;
      last_slice_q       <= '0;
    end else begin
      spill_head_valid_q <= spilled && !spill_pop;
      if (spill_pop) begin
        last_slice_q <= spill_head_q.slice;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    spill_head_q.slice <= next_slice;
    spill_head_q.agent <= half_index[next_slice];
  end

  // oldest record first, then the spilled ones
  assign head_valid_o = !queue_empty || spill_head_valid_q;
  assign head_agent_o = queue_empty ? spill_head_q.agent : queue_q[read_ptr_q].agent;
  assign head_slice_o = queue_empty ? spill_head_q.slice : queue_q[read_ptr_q].slice;
  assign empty_o      = queue_empty && !spilled;

`ifndef SYNTHESIS
  // pops of this home since each counted key last became waiting or was served
  logic [KEYS-1:0][15:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned k = 0; k < KEYS; k++) begin
        if (!waiting[k] || (spill_pop && (32'(spill_head_q) == k))) begin
          passed_q[k] <= '0;
        end else if (pop_i) begin
          passed_q[k] <= passed_q[k] + 1'b1;
        end
      end
    end
  end

  // The records queued ahead, then at most one turn of every other key of the own slice and
  // one of each other slice per own turn, so a counted key is served before DEPTH + KEYS pops.
  for (genvar k = 0; k < KEYS; k++) begin : g_key_checks
    `ACB_ASSERT(counted_served_in_bound, 32'(passed_q[k]) < DEPTH + KEYS)
  end

  `ACB_ASSERT(pop_only_head, pop_i |-> head_valid_o)
  `ACB_ASSERT(fill_within_depth, 32'(fill_q) <= DEPTH)
  `ACB_ASSERT(spilled_head_waits, spill_pop |-> count_q[32'(spill_head_q)] != '0)
  `ACB_ASSERT(no_spill_while_room, to_spill != '0 |-> spilled || (32'(fill_q) + LANES > DEPTH))

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    `ACB_ASSERT(no_push_when_near_full, push_i[l] |-> !lane_full_o[l])
  end
`endif

endmodule
