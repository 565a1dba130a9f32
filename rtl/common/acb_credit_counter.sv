module acb_credit_counter #(
    parameter int unsigned MAX = 32,
    parameter int unsigned RET_W = 1,
    localparam int unsigned COUNT_W = $clog2(MAX + 1)
) (
    input  logic               clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [  RET_W-1:0] return_i,
    input  logic               take_i,
    output logic               available_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "acb_assert.svh"

  localparam int unsigned SUM_W = ((COUNT_W > RET_W) ? COUNT_W : RET_W) + 1;

  logic [COUNT_W-1:0] count_q;
  logic [  SUM_W-1:0] count_sum;

  assign count_sum   = SUM_W'(count_q) + SUM_W'(return_i) - SUM_W'(take_i);
  assign available_o = (count_q != '0);
  assign count_o     = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= COUNT_W'(count_sum);
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(no_take_at_zero, take_i |-> available_o)
  `ACB_ASSERT(no_overflow, count_sum <= SUM_W'(MAX))
`endif

endmodule
