module tb_regs_reset;
  import acb_pkg::*;

  localparam int unsigned NUM_SOCKETS = 4;
  localparam int unsigned NP = NUM_SOCKETS - 1;
  localparam int unsigned HT_DEPTH = 128;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk;
  logic rst_n;
  logic ready;

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  acb_route_range_t [ROUTE_RANGES-1:0] route_range;
  logic [ROUTE_INTLV-1:0][SOCKET_W-1:0] route_intlv;
  logic [5:0] route_shift;
  acb_quota_t [NP-1:0] ht_quota;
  acb_quota_t [NP-1:0] rt_quota;
  logic [NP-1:0][QOS_WEIGHT_W-1:0] weight;
  logic recovery_done;
  logic [TIMEOUT_W-1:0] timeout_snoop;
  logic [TIMEOUT_W-1:0] timeout_hn;
  logic [TIMEOUT_W-1:0] timeout_home;
  logic [TIMEOUT_W-1:0] fifo_wait;
  logic [TIMEOUT_W-1:0] round_trip;
  logic [NP-1:0] sw_fence;
  logic irq;

  acb_regs #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH   (HT_DEPTH),
      .RT_DEPTH   (HT_DEPTH),
      .SF_ENTRIES (1024),
      .SF_WAYS    (4)
  ) u_regs (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .socket_id_i      (SOCKET_W'(2)),
      .ready_i          (ready),
      .psel_i           (1'b0),
      .penable_i        (1'b0),
      .pwrite_i         (1'b0),
      .paddr_i          ('0),
      .pwdata_i         ('0),
      .pstrb_i          ('0),
      .pprot_i          (3'b000),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .route_range_o    (route_range),
      .route_intlv_o    (route_intlv),
      .route_shift_o    (route_shift),
      .ht_quota_o       (ht_quota),
      .rt_quota_o       (rt_quota),
      .weight_o         (weight),
      .recovery_done_o  (recovery_done),
      .timeout_snoop_o  (timeout_snoop),
      .timeout_hn_o     (timeout_hn),
      .timeout_home_o   (timeout_home),
      .fifo_wait_o      (fifo_wait),
      .round_trip_o     (round_trip),
      .sw_fence_o       (sw_fence),
      .fenced_i         ('0),
      .stat_i           ('0),
      .proto_err_i      ('0),
      .route_err_i      (1'b0),
      .route_err_new_i  ('0),
      .route_err_addr_i ('0),
      .route_err_txn_i  ('0),
      .route_err_agent_i('0),
      .timeout_i        (1'b0),
      .timeout_peer_i   ('0),
      .timeout_addr_i   ('0),
      .timeout_txn_i    ('0),
      .link_down_i      ('0),
      .fence_log_i      ('0),
      .poison_i         (1'b0),
      .poison_peer_i    ('0),
      .poison_addr_i    ('0),
      .snp_state_i      ('0),
      .irq_o            (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // every output but the read data, which is only defined in a read's access phase
  task automatic check_known(input string phase);
    if ($isunknown({pready, pslverr, irq, recovery_done, sw_fence})) begin
      $error("%s: control output unknown: pready %b pslverr %b irq %b recovery_done %b sw_fence %b", phase,
             pready, pslverr, irq, recovery_done, sw_fence);
    end
    if ($isunknown({route_range, route_intlv, route_shift, ht_quota, rt_quota, weight})) begin
      $error("%s: routing, quota or weight output unknown", phase);
    end
    if ($isunknown({timeout_snoop, timeout_hn, timeout_home, fifo_wait, round_trip})) begin
      $error("%s: timeout output unknown", phase);
    end
  endtask

  // start from unknown state with reset asserted, release it and stay idle
  initial begin
    rst_n = 1'b0;
    ready = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    check_known("in reset");
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    ready = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end
    $display("PASS regs_reset");
    $finish;
  end

endmodule
