module acb_count_add #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned INC_W = 1,
    parameter int unsigned SEGMENT_W = 8,
    parameter bit SATURATE = 1'b0,
    localparam int unsigned SEGMENTS = WIDTH / SEGMENT_W
) (
    input  logic [WIDTH-1:0] count_i,
    input  logic [INC_W-1:0] inc_i,
    output logic [WIDTH-1:0] count_o
);

  // The increment is added to the lowest segment only. Every higher segment is incremented from
  // the register alone and chosen by the carry, so one segment's ripple is on the path, not all.
  logic [SEGMENT_W:0] low;
  logic               carry;
  logic [  WIDTH-1:0] sum;

  always_comb begin
    low                = {1'b0, count_i[SEGMENT_W-1:0]} + (SEGMENT_W + 1)'(inc_i);
    sum[SEGMENT_W-1:0] = low[SEGMENT_W-1:0];
    carry              = low[SEGMENT_W];
    for (int unsigned k = 1; k < SEGMENTS; k++) begin
      sum[k*SEGMENT_W+:SEGMENT_W] = carry ? (count_i[k*SEGMENT_W+:SEGMENT_W] + 1'b1)
                                          : count_i[k*SEGMENT_W+:SEGMENT_W];
      carry = carry && (count_i[k*SEGMENT_W+:SEGMENT_W] == '1);
    end
    count_o = (SATURATE && carry) ? '1 : sum;
  end

`ifndef SYNTHESIS
  initial begin
    assert ((WIDTH % SEGMENT_W == 0) && (SEGMENTS > 1) && (INC_W <= SEGMENT_W))
    else $error("%m: WIDTH must be two or more whole segments, each wider than the increment");
  end
`endif

endmodule
