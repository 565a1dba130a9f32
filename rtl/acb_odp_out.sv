module acb_odp_out #(
    parameter type T = logic [7:0],
    parameter int unsigned SOURCES = 4,
    parameter int unsigned LANES = 3,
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

    input  logic [LANES-1:0] lane_credit_i,
    output logic [LANES-1:0] lane_valid_o,
    output T     [LANES-1:0] lane_data_o
);

  `include "acb_assert.svh"

  localparam int unsigned COUNT_W = $clog2(CREDIT_MAX + 1);
  localparam int unsigned DATA_W = $bits(T);

  logic [ LANE_W-1:0]              lane_start_q;
  logic [  LANES-1:0]              lane_available;
  logic [  LANES-1:0][COUNT_W-1:0] lane_count;
  logic [  LANES-1:0][  LANES-1:0] slot_lane;
  logic [    LANES:0][SOURCES-1:0] taken;
  logic [  LANES-1:0][SOURCES-1:0] slot_request;
  logic [  LANES-1:0][SOURCES-1:0] slot_grant;
  logic [SOURCES-1:0]              mask_q;
  logic [SOURCES-1:0]              last_grant;
  logic [  LANES-1:0][ DATA_W-1:0] slot_data;
  logic [  LANES-1:0]              send;
  T     [  LANES-1:0]              send_data;
  logic [  LANES-1:0]              lane_valid_q;
  T     [  LANES-1:0]              lane_data_q;

  // credits per lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane_credit
    acb_credit_counter #(
        .MAX  (CREDIT_MAX),
        .RET_W(1)
    ) u_credit (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .return_i   (lane_credit_i[l]),
        .take_i     (send[l]),
        .available_o(lane_available[l]),
        .count_o    (lane_count[l])
    );
  end

  // lane visited by each slot, from a rotating start
  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      logic [LANE_W:0] lane;
      lane = (LANE_W + 1)'(lane_start_q) + (LANE_W + 1)'(i);
      if (32'(lane) >= LANES) begin
        lane = lane - (LANE_W + 1)'(LANES);
      end
      slot_lane[i] = LANES'(1) << lane;
    end
  end

  // Every slot picks from one rotating pointer, so the slots of a cycle take the first valid
  // sources in turn and a waiting source is passed by each other source at most once.
  assign taken[0] = '0;

  for (genvar i = 0; i < LANES; i++) begin : g_slot
    logic               masked_found;
    logic [SOURCES-1:0] masked_grant;
    logic [SOURCES-1:0] plain_grant;

    assign slot_request[i] = src_valid_i & ~taken[i] & {SOURCES{(lane_available & slot_lane[i]) != '0}};

    // verilator lint_off PINCONNECTEMPTY
    acb_find_first #(
        .N(SOURCES)
    ) u_masked (
        .req_i   (slot_request[i] & mask_q),
        .found_o (masked_found),
        .index_o (),
        .onehot_o(masked_grant)
    );

    acb_find_first #(
        .N(SOURCES)
    ) u_plain (
        .req_i   (slot_request[i]),
        .found_o (),
        .index_o (),
        .onehot_o(plain_grant)
    );
    // verilator lint_on PINCONNECTEMPTY

    assign slot_grant[i] = masked_found ? masked_grant : plain_grant;
    assign taken[i+1] = taken[i] | slot_grant[i];

    always_comb begin
      slot_data[i] = '0;
      for (int unsigned j = 0; j < SOURCES; j++) begin
        slot_data[i] = slot_data[i] | ({DATA_W{slot_grant[i][j]}} & DATA_W'(src_data_i[j]));
      end
    end
  end

  // pointer just past the last source taken
  always_comb begin
    last_grant = '0;
    for (int unsigned i = 0; i < LANES; i++) begin
      if (slot_grant[i] != '0) begin
        last_grant = slot_grant[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (last_grant != '0) begin
      mask_q <= ~SOURCES'({last_grant, 1'b0} - 1'b1);
    end
  end

  assign src_ready_o = taken[LANES];

  always_comb begin
    send      = '0;
    send_data = lane_data_q;
    for (int unsigned i = 0; i < LANES; i++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (slot_lane[i][l] && (slot_grant[i] != '0)) begin
          send[l]      = 1'b1;
          send_data[l] = T'(slot_data[i]);
        end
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
    lane_data_q <= send_data;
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
        end else if (lane_available != '0) begin
          wait_q[j] <= wait_q[j] + 1'b1;
        end
      end
    end
  end

  `ACB_ASSERT(ready_only_when_valid, (src_ready_o & ~src_valid_i) == '0)

  for (genvar j = 0; j < SOURCES; j++) begin : g_source_checks
    `ACB_ASSERT(source_wait_bound, 32'(wait_q[j]) < SOURCES)
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    `ACB_ASSERT(send_with_credit, send[l] |-> lane_count[l] != '0)
  end
`endif

endmodule
