module fv_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WAIT_BOUND = N - 1;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  logic               reset_q = 1'b1;
  logic               rst_ni;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;

  always_ff @(posedge clk_i) reset_q <= 1'b0;
  assign rst_ni = !reset_q;

  acb_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .advance_i    (advance_i)
  );

  // grants to others while a requester keeps asking
  logic [N-1:0][WAIT_W-1:0] waits_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      if (!rst_ni || !req_i[entry] || (advance_i && grant[entry])) begin
        waits_q[entry] <= '0;
      end else if (advance_i && (waits_q[entry] <= WAIT_W'(WAIT_BOUND))) begin
        waits_q[entry] <= waits_q[entry] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        assert (waits_q[entry] <= WAIT_W'(WAIT_BOUND));
      end
      assert ((grant & ~req_i) == '0);
      assert ((req_i == '0) || ((grant != '0) && ((grant & (grant - 1'b1)) == '0)));
      assert ((req_i == '0) || grant[grant_index]);
    end
  end

endmodule
