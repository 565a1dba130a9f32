module fv_group_pick #(
    parameter int unsigned N = 3,
    parameter int unsigned PASS_LIMIT = 2,
    // 1: an entry keeps its group while it wants, 0: one peer whose floor state moves freely
    parameter bit STABLE = 1
) (
    input logic         clk_i,
    input logic [N-1:0] want_i,
    input logic [N-1:0] first_i,
    input logic         take_i
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned GROUP = 64;
  localparam int unsigned SIZE = (N < GROUP) ? N : GROUP;
  localparam int unsigned GROUPS = (N + SIZE - 1) / SIZE;
  localparam int unsigned WAIT_BOUND = ((GROUPS + 1) * SIZE + 1) * (PASS_LIMIT + 1);
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  logic               reset_q = 1'b1;
  logic               rst_ni;
  logic               valid;
  logic [INDEX_W-1:0] index;
  logic [      N-1:0] onehot;
  logic [1:0][     N-1:0] held;
  logic [1:0][GROUPS-1:0] group;
  logic [      N-1:0] staged;

  always_ff @(posedge clk_i) reset_q <= 1'b0;
  assign rst_ni = !reset_q;

  acb_group_pick #(
      .N         (N),
      .PASS_LIMIT(PASS_LIMIT)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_i),
      .first_i (first_i),
      .take_i  (take_i),
      .valid_o (valid),
      .index_o (index),
      .onehot_o(onehot),
      .held_o  (held),
      .group_o (group)
  );

  // the entry that the two select stages reach
  always_comb begin
    staged = '0;
    for (int unsigned set = 0; set < 2; set++) begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        staged[entry] = staged[entry] | (held[set][entry] && group[set][entry/SIZE]);
      end
    end
  end

  // takes of others while an entry keeps wanting, whatever its group does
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

  logic [N-1:0] want_q;
  logic [N-1:0] first_q;

  always_ff @(posedge clk_i) begin
    want_q  <= rst_ni ? want_i : '0;
    first_q <= first_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (!take_i || valid);
      if (STABLE) begin
        assume (((want_q & want_i) & (first_q ^ first_i)) == '0);
      end else begin
        assume ((first_i == '0) || (first_i == '1));
      end
      for (int unsigned entry = 0; entry < N; entry++) begin
        assert (waits_q[entry] <= WAIT_W'(WAIT_BOUND));
      end
      assert (!valid || ((onehot != '0) && ((onehot & (onehot - 1'b1)) == '0)));
      assert (!valid || (want_i[index] && onehot[index]));
      assert (!valid || (staged == onehot));
    end
  end

endmodule
