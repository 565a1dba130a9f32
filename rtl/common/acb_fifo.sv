module acb_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic               push_i,
    input  T                   data_i,
    output logic               full_o,
    input  logic               pop_i,
    output T                   data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "acb_assert.svh"

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  T                   mem         [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;

  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign data_o  = mem[read_ptr_q];

  // storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem[write_ptr_q] <= data_i;
    end
  end

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(no_push_when_full, push_i && full_o |-> pop_i)
  `ACB_ASSERT(no_pop_when_empty, pop_i |-> !empty_o)
`endif

endmodule
