module acb_odp_out #(
    parameter type T = logic [7:0],
    parameter int unsigned SOURCES = 4,
    parameter int unsigned LANES = 3,
    parameter int unsigned SLOTS = 1,
    parameter int unsigned RET_W = 1,
    parameter int unsigned CREDIT_MAX = 63,
    localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic [SOURCES-1:0] src_valid_i,
    input  T     [SOURCES-1:0] src_data_i,
    output logic [SOURCES-1:0] src_ready_o,

    input  logic [LANES-1:0][RET_W-1:0] lane_credit_i,
    output logic [LANES-1:0][SLOTS-1:0] lane_valid_o,
    output T     [LANES-1:0][SLOTS-1:0] lane_data_o
);

  `include "acb_assert.svh"

  localparam int unsigned COUNT_W = $clog2(CREDIT_MAX + 1);
  localparam int unsigned SUM_W = ((COUNT_W > RET_W) ? COUNT_W : RET_W) + 1;
  localparam int unsigned DATA_W = $bits(T);
  localparam int unsigned RANK_W = $clog2(SOURCES + 1);
  localparam int unsigned ROOM_W = $clog2(LANES * SLOTS + 1);
  localparam int unsigned TAKE_W = $clog2(SLOTS + 1);

  logic [  LANE_W-1:0]                         lane_start_q;
  logic [   LANES-1:0][COUNT_W-1:0]            count_q;
  logic [   LANES-1:0][ TAKE_W-1:0]            room;
  logic [   LANES-1:0][ TAKE_W-1:0]            taken;
  logic [   LANES-1:0][ ROOM_W-1:0]            offset;
  logic [  ROOM_W-1:0]                         total;
  logic [SOURCES-1:0]                          mask_q;
  logic [SOURCES-1:0]                          upper;
  logic [SOURCES-1:0]                          lower;
  logic [SOURCES-1:0][ RANK_W-1:0]             rank;
  logic [  RANK_W-1:0]                         upper_count;
  logic [  RANK_W-1:0]                         request_count;
  logic [  RANK_W-1:0]                         served;
  logic [SOURCES-1:0]                          grant;
  logic [SOURCES-1:0]                          last_grant;
  logic [   LANES-1:0][  SLOTS-1:0]            send;
  logic [   LANES-1:0][  SLOTS-1:0][DATA_W-1:0] send_data;
  logic [   LANES-1:0][  SLOTS-1:0]            lane_valid_q;
  T     [   LANES-1:0][  SLOTS-1:0]            lane_data_q;

  // credits per lane, and the slots they open this cycle
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      room[l] = (32'(count_q[l]) < SLOTS) ? TAKE_W'(count_q[l]) : TAKE_W'(SLOTS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        count_q[l] <= COUNT_W'(SUM_W'(count_q[l]) + SUM_W'(lane_credit_i[l]) - SUM_W'(taken[l]));
      end
    end
  end

  // first open slot of each lane, the lanes visited from a rotating start
  always_comb begin
    logic [ROOM_W-1:0] sum;
    logic [LANE_W:0]   lane;
    sum    = '0;
    offset = '0;
    for (int unsigned step = 0; step < LANES; step++) begin
      lane = (LANE_W + 1)'(lane_start_q) + (LANE_W + 1)'(step);
      if (32'(lane) >= LANES) begin
        lane = lane - (LANE_W + 1)'(LANES);
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        if (32'(lane) == l) begin
          offset[l] = sum;
          sum       = sum + ROOM_W'(room[l]);
        end
      end
    end
    total = sum;
  end

  // Sources are ranked from one rotating pointer, so the open slots of a cycle take the first
  // valid sources in turn and a waiting source is passed by each other source at most once.
  assign upper = src_valid_i & mask_q;
  assign lower = src_valid_i & ~mask_q;

  always_comb begin
    logic [RANK_W-1:0] upper_before;
    logic [RANK_W-1:0] lower_before;
    upper_before = '0;
    lower_before = '0;
    for (int unsigned j = 0; j < SOURCES; j++) begin
      rank[j]      = upper_before;
      upper_before = upper_before + RANK_W'(upper[j]);
    end
    upper_count = upper_before;
    for (int unsigned j = 0; j < SOURCES; j++) begin
      if (!mask_q[j]) begin
        rank[j] = upper_count + lower_before;
      end
      lower_before = lower_before + RANK_W'(lower[j]);
    end
    request_count = upper_count + lower_before;
  end

  assign served = (32'(request_count) < 32'(total)) ? request_count : RANK_W'(total);

  always_comb begin
    for (int unsigned j = 0; j < SOURCES; j++) begin
      grant[j]      = src_valid_i[j] && (32'(rank[j]) < 32'(total));
      last_grant[j] = src_valid_i[j] && (32'(rank[j]) + 1 == 32'(served));
    end
  end

  assign src_ready_o = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (last_grant != '0) begin
      mask_q <= ~SOURCES'({last_grant, 1'b0} - 1'b1);
    end
  end

  // each open slot takes the source of its rank
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      taken[l] = '0;
      for (int unsigned k = 0; k < SLOTS; k++) begin
        send[l][k]      = 1'b0;
        send_data[l][k] = '0;
        for (int unsigned j = 0; j < SOURCES; j++) begin
          if (grant[j] && (k < 32'(room[l])) && (32'(rank[j]) == 32'(offset[l]) + k)) begin
            send[l][k]      = 1'b1;
            send_data[l][k] = send_data[l][k] | DATA_W'(src_data_i[j]);
          end
        end
        taken[l] = taken[l] + TAKE_W'(send[l][k]);
      end
    end
  end

  // lane registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_start_q <= '0;
    end else begin
      lane_valid_q <= send;
      if (send != '0) begin
        lane_start_q <= (32'(lane_start_q) == LANES - 1) ? '0 : lane_start_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (send[l][k]) begin
          lane_data_q[l][k] <= T'(send_data[l][k]);
        end
      end
    end
  end

  assign lane_valid_o = lane_valid_q;
  assign lane_data_o  = lane_data_q;

`ifndef SYNTHESIS
  localparam int unsigned WAIT_W = $clog2(SOURCES + 1);

  // cycles a source has waited while some lane had a credit
  logic [SOURCES-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned j = 0; j < SOURCES; j++) begin
        if (!src_valid_i[j] || src_ready_o[j]) begin
          wait_q[j] <= '0;
        end else if (total != '0) begin
          wait_q[j] <= wait_q[j] + 1'b1;
        end
      end
    end
  end

  `ACB_ASSERT(ready_only_when_valid, (src_ready_o & ~src_valid_i) == '0)
  `ACB_ASSERT(served_all_or_full, 32'(served) == $countones(grant))

  for (genvar j = 0; j < SOURCES; j++) begin : g_source_checks
    `ACB_ASSERT(source_wait_bound, 32'(wait_q[j]) < SOURCES)
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    `ACB_ASSERT(send_within_credit, 32'(taken[l]) <= 32'(count_q[l]))
    `ACB_ASSERT(credit_within_max,
                32'(count_q[l]) + 32'(lane_credit_i[l]) - 32'(taken[l]) <= CREDIT_MAX)
    for (genvar k = 1; k < SLOTS; k++) begin : g_slot_checks
      `ACB_ASSERT(slot_after_first, send[l][k] |-> send[l][k-1])
    end
  end
`endif

endmodule
