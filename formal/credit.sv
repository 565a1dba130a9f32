module fv_credit #(
    parameter int unsigned INIT = 4,
    parameter int unsigned RET_W = 1,
    parameter int unsigned FREE_W = 1,
    parameter int unsigned DELAY = 3,
    localparam int unsigned LAG_W = (DELAY > 1) ? $clog2(DELAY) : 1
) (
    input logic              clk_i,
    input logic              start_i,
    input logic              send_i,
    input logic [LAG_W-1:0]  send_lag_i,
    input logic [FREE_W-1:0] free_i,
    input logic [LAG_W-1:0]  return_lag_i
);

  localparam int unsigned COUNT_W = $clog2(INIT + 1);
  localparam int unsigned SUM_W = COUNT_W + $clog2(2 * DELAY + 4) + 1;

  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) reset_q <= 1'b0;
  assign rst_ni = !reset_q;

  // sender
  logic [  RET_W-1:0] returned;
  logic               available;
  logic [COUNT_W-1:0] held_credits;
  logic               take;

  assign take = send_i && available;

  acb_credit_counter #(
      .MAX  (INIT),
      .RET_W(RET_W)
  ) u_sender (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .return_i   (returned),
      .take_i     (take),
      .available_o(available),
      .count_o    (held_credits)
  );

  // Both channels deliver after one to DELAY cycles. Each stage holds a count, so messages
  // that land in the same stage arrive together. The return wires carry RET_W bits, so a
  // return only lands where the stage still fits them.
  logic [DELAY-1:0][SUM_W-1:0] send_stage_q;
  logic [DELAY-1:0][SUM_W-1:0] return_stage_q;
  logic [DELAY-1:0][SUM_W-1:0] send_stage;
  logic [DELAY-1:0][SUM_W-1:0] return_stage;
  logic [RET_W-1:0]            return_credits;
  logic [SUM_W-1:0]            buffered_q;
  logic                        started_q;

  always_comb begin
    for (int unsigned stage = 0; stage < DELAY; stage++) begin
      send_stage[stage]   = (stage + 1 < DELAY) ? send_stage_q[stage+1] : '0;
      return_stage[stage] = (stage + 1 < DELAY) ? return_stage_q[stage+1] : '0;
      if (take && (32'(send_lag_i) == stage)) begin
        send_stage[stage] = send_stage[stage] + 1'b1;
      end
      if (32'(return_lag_i) == stage) begin
        return_stage[stage] = return_stage[stage] + SUM_W'(return_credits);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      send_stage_q   <= '0;
      return_stage_q <= '0;
      buffered_q     <= '0;
      started_q      <= 1'b0;
    end else begin
      send_stage_q   <= send_stage;
      return_stage_q <= return_stage;
      buffered_q     <= buffered_q + send_stage_q[0] - SUM_W'(free_i);
      started_q      <= started_q || start_i;
    end
  end

  assign returned = RET_W'(return_stage_q[0]);

  // receiver
  logic [COUNT_W-1:0] owed;

  acb_credit_return #(
      .INIT  (INIT),
      .RET_W (RET_W),
      .FREE_W(FREE_W)
  ) u_receiver (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .free_i   (free_i),
      .return_o (return_credits),
      .pending_o(owed)
  );

  logic [SUM_W-1:0] in_flight;
  logic [SUM_W-1:0] total;

  always_comb begin
    in_flight = '0;
    for (int unsigned stage = 0; stage < DELAY; stage++) begin
      in_flight = in_flight + send_stage_q[stage] + return_stage_q[stage];
    end
    total = SUM_W'(held_credits) + in_flight + buffered_q + SUM_W'(owed);
  end

  always_comb begin
    if (rst_ni) begin
      assume (SUM_W'(free_i) <= buffered_q);
      assume (32'(send_lag_i) < DELAY);
      assume (32'(return_lag_i) < DELAY);
      for (int unsigned stage = 0; stage < DELAY; stage++) begin
        assume (32'(return_stage[stage]) < (1 << RET_W));
      end

      // credits at the sender, messages and returns on the way and credits owed add up
      assert (total == (started_q ? SUM_W'(INIT) : '0));
      assert (u_sender.count_sum <= INIT);
      assert (u_receiver.pending_sum <= INIT);
    end
  end

endmodule
