module fv_icb_home
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 2,
    parameter int unsigned PORTS = NUM_SLICES,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic                                clk_i,
    input logic [PORTS-1:0]                    check_valid_i,
    input logic [PORTS-1:0][     PEER_W-1:0]   check_peer_i,
    input logic [PORTS-1:0][  ORD_SRC_W-1:0]   check_src_i,
    input logic [PORTS-1:0][  ORD_SEQ_W-1:0]   check_seq_i,
    input logic [PORTS-1:0]                    issue_i,
    // the home and source watched, fixed after reset
    input logic [     PEER_W-1:0]              watch_peer_i,
    input logic [  ORD_SRC_W-1:0]              watch_src_i
);

  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) reset_q <= 1'b0;
  assign rst_ni = !reset_q;

  logic [PORTS-1:0] turn;

  acb_icb_home #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .PORTS      (PORTS)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .check_valid_i(check_valid_i),
      .check_peer_i (check_peer_i),
      .check_src_i  (check_src_i),
      .check_seq_i  (check_seq_i),
      .check_turn_o (turn),
      .issue_i      (issue_i)
  );

  // numbers issued so far for the watched pair
  logic [PEER_W-1:0]    peer_q;
  logic [ORD_SRC_W-1:0] src_q;
  logic [ORD_SEQ_W-1:0] issued_q;
  logic [PORTS-1:0]     watched;

  always_comb begin
    for (int unsigned k = 0; k < PORTS; k++) begin
      watched[k] = check_valid_i[k] && (check_peer_i[k] == watch_peer_i)
                && (check_src_i[k] == watch_src_i);
    end
  end

  always_ff @(posedge clk_i) begin
    peer_q <= watch_peer_i;
    src_q  <= watch_src_i;
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      for (int unsigned k = 0; k < PORTS; k++) begin
        if (issue_i[k] && watched[k]) begin
          issued_q <= issued_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (watch_peer_i == peer_q);
      assume (watch_src_i == src_q);
      assume (32'(watch_peer_i) < NP);
      for (int unsigned k = 0; k < PORTS; k++) begin
        assume (!check_valid_i[k] || (32'(check_peer_i[k]) < NP));
        assume (!issue_i[k] || turn[k]);
        for (int unsigned j = k + 1; j < PORTS; j++) begin
          assume (!(issue_i[k] && issue_i[j] && (check_peer_i[k] == check_peer_i[j])
                    && (check_src_i[k] == check_src_i[j])));
        end

        // only the next number of the pair may go
        assert (!(turn[k] && watched[k]) || (check_seq_i[k] == issued_q));
        assert (!turn[k] || check_valid_i[k]);
      end

      // strengthening for induction
      assert (u_dut.expect_q[watch_peer_i][watch_src_i] == issued_q);
    end
  end

endmodule
