module acb_regs_checks
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_LIMIT = DEF_HT_DEPTH / NUM_SLICES,
    parameter int unsigned RT_LIMIT = DEF_RT_DEPTH / NUM_SLICES,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned INDEX_W = 3
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // access, with the registered decode of its index
    input logic                  respond_i,
    input logic [   INDEX_W-1:0] index_i,
    input logic                  rt_target_i,
    input logic [APB_DATA_W-1:0] byte_mask_i,
    input logic [APB_DATA_W-1:0] pwdata_i,

    // write data and strobes registered in the setup phase
    input logic [APB_DATA_W-1:0] write_mask_i,
    input logic [APB_DATA_W-1:0] write_data_i,
    input logic                  write_low_i,

    // current register values
    input acb_quota_t [         NP-1:0]               ht_quota_i,
    input acb_quota_t [         NP-1:0]               rt_quota_i,
    input logic       [ROUTE_INTLV-1:0][SOCKET_W-1:0] intlv_i,
    input logic       [            5:0]               shift_i,
    input logic       [  TIMEOUT_W-1:0]               snoop_limit_i,
    input logic       [  TIMEOUT_W-1:0]               hn_limit_i,
    input logic       [  TIMEOUT_W-1:0]               home_limit_i,
    input logic       [  TIMEOUT_W-1:0]               fifo_wait_i,
    input logic       [  TIMEOUT_W-1:0]               round_trip_i,

    output logic quota_bad_o,
    output logic intlv_bad_o,
    output logic shift_bad_o,
    output logic snoop_ok_o,
    output logic hn_ok_o,
    output logic home_ok_o,
    output logic margin_ok_o
);

  `include "acb_assert.svh"

  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned BOUND_W = TIMEOUT_W + 4;
  localparam int unsigned FLOOR_SUM_W = QOS_CNT_W + 2;
  localparam int unsigned MAX_SHIFT = 36;

  typedef enum logic [1:0] {
    CHECK_SNOOP,
    CHECK_HN,
    CHECK_HOME,
    CHECK_MARGIN
  } timeout_check_e;

  logic [3:0] timeout_ok_d;
  logic [3:0] timeout_ok_q;

  function automatic logic timeout_legal(logic [TIMEOUT_W-1:0] snoop, logic [TIMEOUT_W-1:0] hn,
                                         logic [TIMEOUT_W-1:0] home, logic [TIMEOUT_W-1:0] fifo,
                                         logic [TIMEOUT_W-1:0] trip);
    logic [BOUND_W-1:0] bound;
    bound = BOUND_W'(fifo) + BOUND_W'(trip) + (BOUND_W'(snoop) << 2) + (BOUND_W'(hn) << 3);
    return (snoop != '0) && (snoop < hn) && (hn < home) && (BOUND_W'(home) > bound);
  endfunction

  // The checks merge with the register itself rather than with the read mux, which would put
  // the whole read side in front of every write enable.
  always_comb begin
    logic [     DATA_W-1:0] merged_intlv;
    logic [  QOS_CNT_W-1:0] old_floor;
    logic [  QOS_CNT_W-1:0] old_cap;
    logic [  QOS_CNT_W-1:0] new_floor;
    logic [  QOS_CNT_W-1:0] new_cap;
    logic [FLOOR_SUM_W-1:0] floor_sum;
    logic [  QOS_CNT_W-1:0] limit;

    old_floor = '0;
    old_cap   = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (index_i == INDEX_W'(p)) begin
        old_floor = rt_target_i ? rt_quota_i[p].floor : ht_quota_i[p].floor;
        old_cap   = rt_target_i ? rt_quota_i[p].cap : ht_quota_i[p].cap;
      end
    end
    new_floor = (old_floor & ~write_mask_i[8:0]) | (write_data_i[8:0] & write_mask_i[8:0]);
    new_cap   = (old_cap & ~write_mask_i[24:16]) | (write_data_i[24:16] & write_mask_i[24:16]);
    limit     = rt_target_i ? QOS_CNT_W'(RT_LIMIT) : QOS_CNT_W'(HT_LIMIT);
    floor_sum = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (index_i == INDEX_W'(p)) begin
        floor_sum = floor_sum + FLOOR_SUM_W'(new_floor);
      end else if (rt_target_i) begin
        floor_sum = floor_sum + FLOOR_SUM_W'(rt_quota_i[p].floor);
      end else begin
        floor_sum = floor_sum + FLOOR_SUM_W'(ht_quota_i[p].floor);
      end
    end
    quota_bad_o = (new_cap == '0) || (new_cap < new_floor) || (new_cap > limit)
                  || (floor_sum > FLOOR_SUM_W'(limit));

    merged_intlv = (DATA_W'(intlv_i) & ~write_mask_i) | (write_data_i & write_mask_i);
    intlv_bad_o = 1'b0;
    for (int unsigned i = 0; i < ROUTE_INTLV; i++) begin
      if (32'(merged_intlv[2*i+:2]) >= NUM_SOCKETS) begin
        intlv_bad_o = 1'b1;
      end
    end

    shift_bad_o = (32'(write_low_i ? write_data_i[5:0] : shift_i) > MAX_SHIFT);
  end

  // Each timeout register is checked as if the current write data went to it. The four results
  // are registered in the setup phase, because the adder chain does not fit behind the decode.
  always_comb begin
    logic [TIMEOUT_W-1:0] mask;
    logic [TIMEOUT_W-1:0] data;
    logic [TIMEOUT_W-1:0] merged_snoop;
    logic [TIMEOUT_W-1:0] merged_hn;
    logic [TIMEOUT_W-1:0] merged_home;
    logic [   DATA_W-1:0] merged_margin;

    mask = byte_mask_i[TIMEOUT_W-1:0];
    data = pwdata_i[TIMEOUT_W-1:0];
    merged_snoop = (snoop_limit_i & ~mask) | (data & mask);
    merged_hn = (hn_limit_i & ~mask) | (data & mask);
    merged_home = (home_limit_i & ~mask) | (data & mask);
    merged_margin = ({round_trip_i, fifo_wait_i} & ~byte_mask_i) | (pwdata_i & byte_mask_i);

    timeout_ok_d[CHECK_SNOOP] =
        timeout_legal(merged_snoop, hn_limit_i, home_limit_i, fifo_wait_i, round_trip_i);
    timeout_ok_d[CHECK_HN] =
        timeout_legal(snoop_limit_i, merged_hn, home_limit_i, fifo_wait_i, round_trip_i);
    timeout_ok_d[CHECK_HOME] =
        timeout_legal(snoop_limit_i, hn_limit_i, merged_home, fifo_wait_i, round_trip_i);
    timeout_ok_d[CHECK_MARGIN] = timeout_legal(
      snoop_limit_i,
      hn_limit_i,
      home_limit_i,
      merged_margin[TIMEOUT_W-1:0],
      merged_margin[DATA_W-1:TIMEOUT_W]
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_ok_q <= '0;
    end else begin
      timeout_ok_q <= timeout_ok_d;
    end
  end

  assign snoop_ok_o  = timeout_ok_q[CHECK_SNOOP];
  assign hn_ok_o     = timeout_ok_q[CHECK_HN];
  assign home_ok_o   = timeout_ok_q[CHECK_HOME];
  assign margin_ok_o = timeout_ok_q[CHECK_MARGIN];

`ifndef SYNTHESIS
  `ACB_ASSERT(timeout_check_current, respond_i |-> timeout_ok_q == timeout_ok_d)
  `ACB_ASSERT(shift_in_range, 32'(shift_i) <= MAX_SHIFT)
  `ACB_ASSERT(timeouts_legal, timeout_legal(snoop_limit_i, hn_limit_i, home_limit_i, fifo_wait_i,
                                            round_trip_i))
`endif

endmodule
