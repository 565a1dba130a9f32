module acb_find_first #(
    parameter int unsigned N = 64,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] req_i,
    output logic               found_o,
    output logic [INDEX_W-1:0] index_o,
    output logic [      N-1:0] onehot_o
);

  logic [N-1:0] below;

  // or of every request below each position, in log2(N) levels
  always_comb begin
    below = N'({req_i, 1'b0});
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      below = below | (below << shift);
    end
  end

  assign onehot_o = req_i & ~below;
  assign found_o  = |req_i;

  always_comb begin
    index_o = '0;
    for (int unsigned position = 0; position < N; position++) begin
      index_o = index_o | ({INDEX_W{onehot_o[position]}} & INDEX_W'(position));
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (N <= 64)
    else $error("%m: N above 64, use acb_find_first_pipe");
  end
`endif

endmodule
