module acb_credit_return #(
    parameter int unsigned INIT = 16,
    parameter int unsigned RET_W = 1,
    parameter int unsigned MAX_PER_CYCLE = (1 << RET_W) - 1,
    parameter int unsigned FREE_W = 1,
    localparam int unsigned PENDING_W = $clog2(INIT + 1)
) (
    input  logic                 clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                 start_i,
    input  logic [   FREE_W-1:0] free_i,
    output logic [    RET_W-1:0] return_o,
    output logic [PENDING_W-1:0] pending_o
);

  `include "acb_assert.svh"

  localparam int unsigned SUM_W = PENDING_W + FREE_W + 1;

  logic                 started_q;
  logic [PENDING_W-1:0] pending_q;
  logic [    SUM_W-1:0] pending_sum;

  // return from the registered count only
  always_comb begin
    if (pending_q > PENDING_W'(MAX_PER_CYCLE)) begin
      return_o = RET_W'(MAX_PER_CYCLE);
    end else begin
      return_o = RET_W'(pending_q);
    end
  end

  always_comb begin
    pending_sum = SUM_W'(pending_q) + SUM_W'(free_i) - SUM_W'(return_o);
    if (start_i && !started_q) begin
      pending_sum = pending_sum + SUM_W'(INIT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      pending_q <= '0;
    end else begin
      started_q <= started_q || start_i;
      pending_q <= PENDING_W'(pending_sum);
    end
  end

  assign pending_o = pending_q;

`ifndef SYNTHESIS
  `ACB_ASSERT(no_free_before_start, !started_q |-> free_i == '0)
  `ACB_ASSERT(pending_in_range, pending_sum <= SUM_W'(INIT))
`endif

endmodule
