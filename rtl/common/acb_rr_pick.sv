module acb_rr_pick #(
    parameter int unsigned N = 192,
    parameter int unsigned GROUP = 64,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [      N-1:0] want_i,
    input  logic               take_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o,
    output logic [      N-1:0] onehot_o
);

  // verilator lint_off PINCONNECTEMPTY
  acb_rr_pick_staged #(
      .N    (N),
      .GROUP(GROUP)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_i),
      .take_i  (take_i),
      .valid_o (valid_o),
      .index_o (index_o),
      .onehot_o(onehot_o),
      .held_o  (),
      .group_o ()
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
