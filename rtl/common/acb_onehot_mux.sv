module acb_onehot_mux #(
    parameter type T = logic [7:0],
    parameter int unsigned N = 4,
    localparam int unsigned WIDTH = $bits(T)
) (
    input  logic         clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [N-1:0] select_i,
    input  T     [N-1:0] data_i,
    output T             data_o
);

  `include "acb_assert.svh"

  always_comb begin
    logic [WIDTH-1:0] bits;
    bits = '0;
    for (int unsigned index = 0; index < N; index++) begin
      bits = bits | (data_i[index] & {WIDTH{select_i[index]}});
    end
    data_o = T'(bits);
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(select_onehot, $onehot0(select_i))
`endif

endmodule
