module tb_top_reset;
  import acb_pkg::*;

  localparam int unsigned NUM_SOCKETS = 2;
  localparam int unsigned NP = NUM_SOCKETS - 1;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SWEEP_LIMIT = 8192;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk;
  logic rst_n;

  logic [NP-1:0] die_req_credit;
  logic [NP-1:0] die_snp_credit;
  logic [NP-1:0][DIE_RSP_CREDIT_W-1:0] die_rsp_credit;
  logic [NP-1:0] die_dat_credit;
  logic [NP-1:0] die_req_valid;
  acb_msg_t [NP-1:0] die_req_msg;
  logic [NP-1:0] die_snp_valid;
  acb_msg_t [NP-1:0] die_snp_msg;
  logic [NP-1:0][DIE_RSP_SLOTS-1:0] die_rsp_valid;
  acb_msg_t [NP-1:0][DIE_RSP_SLOTS-1:0] die_rsp_msg;
  logic [NP-1:0] die_dat_valid;
  acb_beat_t [NP-1:0] die_dat_beat;
  logic [NP-1:0] link_tx_valid;
  acb_flit_t [NP-1:0] link_tx_flit;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic rst_status;

  acb_top #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH   (64),
      .RT_DEPTH   (64),
      .SF_ENTRIES (1024),
      .SF_WAYS    (4)
  ) u_bridge (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .socket_id_i     (SOCKET_W'(1)),
      .die_req_valid_i ('0),
      .die_req_msg_i   ('0),
      .die_req_credit_o(die_req_credit),
      .die_snp_valid_i ('0),
      .die_snp_msg_i   ('0),
      .die_snp_credit_o(die_snp_credit),
      .die_rsp_valid_i ('0),
      .die_rsp_msg_i   ('0),
      .die_rsp_credit_o(die_rsp_credit),
      .die_dat_valid_i ('0),
      .die_dat_beat_i  ('0),
      .die_dat_credit_o(die_dat_credit),
      .die_req_valid_o (die_req_valid),
      .die_req_msg_o   (die_req_msg),
      .die_req_credit_i('0),
      .die_snp_valid_o (die_snp_valid),
      .die_snp_msg_o   (die_snp_msg),
      .die_snp_credit_i('0),
      .die_rsp_valid_o (die_rsp_valid),
      .die_rsp_msg_o   (die_rsp_msg),
      .die_rsp_credit_i('0),
      .die_dat_valid_o (die_dat_valid),
      .die_dat_beat_o  (die_dat_beat),
      .die_dat_credit_i('0),
      .link_tx_valid_o (link_tx_valid),
      .link_tx_flit_o  (link_tx_flit),
      .link_tx_ready_i ('1),
      .link_rx_valid_i ('0),
      .link_rx_flit_i  ('0),
      .link_up_i       ('1),
      .psel_i          (1'b0),
      .penable_i       (1'b0),
      .pwrite_i        (1'b0),
      .paddr_i         ('0),
      .pwdata_i        ('0),
      .pstrb_i         ('0),
      .pprot_i         (3'b000),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .irq_o           (irq),
      .rst_status_o    (rst_status)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // message, flit, beat and read data payloads are only defined beside their valids
  task automatic check_known(input string phase);
    if ($isunknown({die_req_credit, die_snp_credit, die_rsp_credit, die_dat_credit})) begin
      $error("%s: die credit unknown: req %b snp %b rsp %b dat %b", phase, die_req_credit, die_snp_credit,
             die_rsp_credit, die_dat_credit);
    end
    if ($isunknown({die_req_valid, die_snp_valid, die_rsp_valid, die_dat_valid, link_tx_valid})) begin
      $error("%s: valid unknown: req %b snp %b rsp %b dat %b link %b", phase, die_req_valid, die_snp_valid,
             die_rsp_valid, die_dat_valid, link_tx_valid);
    end
    if ($isunknown({pready, pslverr, irq, rst_status})) begin
      $error("%s: pready %b pslverr %b irq %b rst_status %b", phase, pready, pslverr, irq, rst_status);
    end
  endtask

  // start from unknown state with reset asserted, release it and wait out the sweep
  initial begin
    int unsigned cycles;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    check_known("in reset");
    if (rst_status !== 1'b1) $error("rst_status %b in reset", rst_status);
    rst_n = 1'b1;
    cycles = 0;
    do begin
      @(negedge clk);
      check_known("in sweep");
      cycles++;
    end while (rst_status !== 1'b0 && cycles < SWEEP_LIMIT);
    if (rst_status !== 1'b0) $fatal(1, "rst_status still %b after %0d cycles", rst_status, cycles);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end
    $display("PASS top_reset after a sweep of %0d cycles", cycles);
    $finish;
  end

endmodule
