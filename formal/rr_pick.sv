module fv_rr_pick #(
    parameter int unsigned N = 4,
    parameter int unsigned GROUP = 2
) (
    input logic         clk_i,
    input logic [N-1:0] want_i,
    input logic         take_i
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned SIZE = (N < GROUP) ? N : GROUP;
  localparam int unsigned GROUPS = (N + SIZE - 1) / SIZE;
  localparam int unsigned WAIT_BOUND = (GROUPS + 1) * SIZE;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  logic               reset_q = 1'b1;
  logic               rst_ni;
  logic               valid;
  logic [INDEX_W-1:0] index;
  logic [      N-1:0] onehot;
  logic [      N-1:0] held;
  logic [ GROUPS-1:0] group;
  logic [      N-1:0] staged;

  always_ff @(posedge clk_i) reset_q <= 1'b0;
  assign rst_ni = !reset_q;

  acb_rr_pick_staged #(
      .N    (N),
      .GROUP(GROUP)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_i),
      .take_i  (take_i),
      .valid_o (valid),
      .index_o (index),
      .onehot_o(onehot),
      .held_o  (held),
      .group_o (group)
  );

  // the entry that the two select stages reach
  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      staged[entry] = held[entry] && group[entry/SIZE];
    end
  end

  // takes of others while an entry keeps wanting
  logic [N-1:0][WAIT_W-1:0] waits_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      if (!rst_ni || !want_i[entry] || (take_i && onehot[entry])) begin
        waits_q[entry] <= '0;
      end else if (take_i && (waits_q[entry] <= WAIT_W'(WAIT_BOUND))) begin
        waits_q[entry] <= waits_q[entry] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!take_i || valid);
      for (int unsigned entry = 0; entry < N; entry++) begin
        assert (waits_q[entry] <= WAIT_W'(WAIT_BOUND));
      end
      assert (!valid || ((onehot != '0) && ((onehot & (onehot - 1'b1)) == '0)));
      assert (!valid || (want_i[index] && onehot[index]));
      assert (!valid || (staged == onehot));
    end
  end

endmodule
