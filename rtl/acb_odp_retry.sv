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

    // retried requesters of this home and slice, earlier lanes first
    input  logic [LANES-1:0]              push_i,
    input  logic [LANES-1:0][AGENT_W-1:0] push_agent_i,
    output logic [LANES-1:0]              lane_full_o,

    // oldest requester, taken by a credit grant
    input  logic               pop_i,
    output logic               head_valid_o,
    output logic [AGENT_W-1:0] head_agent_o,
    output logic               empty_o
);

  `include "acb_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + LANES + 1);
  localparam int unsigned RANK_W = $clog2(LANES + 1);
  localparam int unsigned AGENTS = 1 << AGENT_W;
  // The full flag lags the count by a cycle and the count lags the push, so it rises three
  // cycles of pushes early.
  localparam logic [COUNT_W-1:0] COUNT_LIMIT = COUNT_W'((1 << COUNT_W) - 3 * LANES);

  logic [  LANES-1:0]              push_q;
  logic [  LANES-1:0][AGENT_W-1:0] push_agent_q;
  logic [AGENT_W-1:0]              queue_q      [DEPTH];
  logic [  PTR_W-1:0]              write_ptr_q;
  logic [  PTR_W-1:0]              read_ptr_q;
  logic [ FILL_W-1:0]              fill_q;
  logic [  LANES-1:0][ RANK_W-1:0] rank;
  logic [  LANES-1:0]              to_queue;
  logic [  LANES-1:0]              to_spill;
  logic [ RANK_W-1:0]              queued;
  logic                            queue_empty;
  logic                            queue_pop;

  logic [ AGENTS-1:0][COUNT_W-1:0] count_q;
  logic [ AGENTS-1:0]              waiting;
  logic [ AGENTS-1:0]              near_full_q;
  logic                            spilled;
  logic                            spill_pop;
  logic [ AGENTS-1:0]              mask_q;
  logic                            masked_found;
  logic [AGENT_W-1:0]              masked_index;
  logic [AGENT_W-1:0]              plain_index;
  logic                            spill_head_valid_q;
  logic [AGENT_W-1:0]              spill_head_q;

  // Pushes are registered here and recorded in the next cycle, and the record does not show
  // empty while one is in that register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= '0;
    end else begin
      push_q <= push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    push_agent_q <= push_agent_i;
  end

  // place of each push among this cycle's pushes
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      rank[l] = '0;
      for (int unsigned k = 0; k < l; k++) begin
        rank[l] = rank[l] + RANK_W'(push_q[k]);
      end
    end
  end

  // Once any requester of this class is spilled, every later one is spilled too, so queued
  // requesters stay older than spilled ones.
  always_comb begin
    queued = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      to_queue[l] = push_q[l] && !spilled && ((fill_q + FILL_W'(rank[l])) < FILL_W'(DEPTH));
      to_spill[l] = push_q[l] && !to_queue[l];
      queued      = queued + RANK_W'(to_queue[l]);
    end
  end

  // record queue
  assign queue_empty = (fill_q == '0);
  assign queue_pop   = pop_i && !queue_empty;

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (to_queue[l]) begin
        queue_q[PTR_W'(write_ptr_q+PTR_W'(rank[l]))] <= push_agent_q[l];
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

  // spilled requesters, counted per agent
  assign spill_pop = pop_i && queue_empty;

  always_comb begin
    for (int unsigned a = 0; a < AGENTS; a++) begin
      waiting[a] = (count_q[a] != '0);
    end
  end

  assign spilled = (waiting != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      near_full_q <= '0;
    end else begin
      for (int unsigned a = 0; a < AGENTS; a++) begin
        logic [COUNT_W-1:0] count;
        count = count_q[a];
        for (int unsigned l = 0; l < LANES; l++) begin
          count = count + COUNT_W'(to_spill[l] && (32'(push_agent_q[l]) == a));
        end
        count = count - COUNT_W'(spill_pop && (32'(spill_head_q) == a));
        count_q[a]     <= count;
        near_full_q[a] <= (count_q[a] >= COUNT_LIMIT);
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_full_o[l] = near_full_q[push_agent_i[l]];
    end
  end

  // spilled agents in turn
  // verilator lint_off PINCONNECTEMPTY
  acb_find_first #(
      .N(AGENTS)
  ) u_masked (
      .req_i   (waiting & mask_q),
      .found_o (masked_found),
      .index_o (masked_index),
      .onehot_o()
  );

  acb_find_first #(
      .N(AGENTS)
  ) u_plain (
      .req_i   (waiting),
      .found_o (),
      .index_o (plain_index),
      .onehot_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (spill_pop) begin
      mask_q <= ~AGENTS'((AGENTS'(2) << spill_head_q) - 1'b1);
    end
  end

  // The head is registered and dropped for the cycle after a pop, because its count
  // is updated only then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_head_valid_q <= 1'b0;
    end else begin
      spill_head_valid_q <= spilled && !spill_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    spill_head_q <= masked_found ? masked_index : plain_index;
  end

  // oldest record first, then the spilled ones
  assign head_valid_o = !queue_empty || spill_head_valid_q;
  assign head_agent_o = queue_empty ? spill_head_q : queue_q[read_ptr_q];
  assign empty_o      = queue_empty && !spilled && (push_q == '0);

`ifndef SYNTHESIS
  // pops of this class since each counted agent last became waiting or was served
  logic [AGENTS-1:0][15:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned a = 0; a < AGENTS; a++) begin
        if (!waiting[a] || (spill_pop && (32'(spill_head_q) == a))) begin
          passed_q[a] <= '0;
        end else if (pop_i) begin
          passed_q[a] <= passed_q[a] + 1'b1;
        end
      end
    end
  end

  // The records queued ahead, then at most one turn of every other agent per own turn, so a
  // counted agent is served before DEPTH + AGENTS pops.
  for (genvar a = 0; a < AGENTS; a++) begin : g_agent_checks
    `ACB_ASSERT(counted_served_in_bound, 32'(passed_q[a]) < DEPTH + AGENTS)
  end

  `ACB_ASSERT(pop_only_head, pop_i |-> head_valid_o)
  `ACB_ASSERT(fill_within_depth, 32'(fill_q) <= DEPTH)
  `ACB_ASSERT(spilled_head_waits, spill_pop |-> count_q[spill_head_q] != '0)
  `ACB_ASSERT(no_spill_while_room, to_spill != '0 |-> spilled || (32'(fill_q) + LANES > DEPTH))

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    `ACB_ASSERT(no_push_when_near_full, push_i[l] |-> !lane_full_o[l])
  end
`endif

endmodule
