module tb_regs;
  import acb_pkg::*;

  localparam int unsigned NUM_SOCKETS = 4;
  localparam int unsigned NP = NUM_SOCKETS - 1;
  localparam int unsigned HT_DEPTH = 128;
  localparam int unsigned SNP_SRC = NUM_SLICES;
  localparam logic [SOCKET_W-1:0] OWN = 2'd2;
  localparam int unsigned TRAFFIC_CYCLES = 3000;
  localparam int unsigned TIMEOUT_WRITES = 400;

  // register offsets, as in the specification
  localparam logic [APB_ADDR_W-1:0] TIMEOUT_SNOOP = 12'h020;
  localparam logic [APB_ADDR_W-1:0] TIMEOUT_HN = 12'h024;
  localparam logic [APB_ADDR_W-1:0] TIMEOUT_HOME = 12'h028;
  localparam logic [APB_ADDR_W-1:0] TIMEOUT_MARGIN = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] FENCE = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ERROR_INFO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ERROR_ADDR_LO = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ERROR_ADDR_HI = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ERROR_TXN = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ERROR_COUNT = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ROUTE_ERRS = 12'h330;
  localparam logic [31:0] VALID = 32'h8000_0000;

  typedef enum int {
    FLITS,
    DATA_FLITS,
    REQUESTS,
    RETRIES,
    SNOOPS,
    EVICTIONS,
    BACK_INVALIDATIONS,
    TIMEOUTS,
    FENCES,
    POISONED,
    KINDS
  } kind_e;

  logic                                               clk;
  logic                                               rst_n;
  logic                                               ready;
  int unsigned                                        cycle;
  int unsigned                                        errors;

  // apb
  logic                                               psel;
  logic                                               penable;
  logic                                               pwrite;
  logic            [  APB_ADDR_W-1:0]                 paddr;
  logic            [  APB_DATA_W-1:0]                 pwdata;
  logic            [APB_DATA_W/8-1:0]                 pstrb;
  logic            [  APB_DATA_W-1:0]                 prdata;
  logic                                               pready;
  logic                                               pslverr;
  logic                                               irq;

  // event sources
  logic            [          NP-1:0]                 flit;
  logic            [          NP-1:0]                 data_flit;
  logic            [          NP-1:0][NUM_SLICES-1:0] req_valid;
  logic            [          NP-1:0][NUM_SLICES-1:0] req_ready;
  logic            [          NP-1:0][   SNP_SRC-1:0] snp_valid;
  acb_msg_t        [          NP-1:0][   SNP_SRC-1:0] snp_msg;
  logic            [          NP-1:0][   SNP_SRC-1:0] snp_ready;
  logic            [          NP-1:0]                 proto_err;
  logic            [          NP-1:0]                 snp_state;
  logic            [          NP-1:0]                 rsp_valid;
  acb_msg_t        [          NP-1:0]                 rsp_msg;
  // the bench drives slot 0 of each response lane
  logic            [          NP-1:0][DIE_RSP_SLOTS-1:0] rsp_slot_valid;
  acb_msg_t        [          NP-1:0][DIE_RSP_SLOTS-1:0] rsp_slot_msg;

  always_comb begin
    for (int l = 0; l < NP; l++) begin
      rsp_slot_valid[l][0] = rsp_valid[l];
      rsp_slot_msg[l][0]   = rsp_msg[l];
      rsp_slot_valid[l][1] = 1'b0;
      rsp_slot_msg[l][1]   = '0;
    end
  end
  logic                                               route_err;
  logic            [ ROUTE_ERR_W-1:0]                 route_err_new;
  logic            [ LINE_ADDR_W-1:0]                 route_err_addr;
  logic            [       TXN_W-1:0]                 route_err_txn;
  logic            [     AGENT_W-1:0]                 route_err_agent;

  // between the two units
  acb_stat_t       [          NP-1:0]                 stat;
  logic            [          NP-1:0]                 stat_proto_err;
  logic            [          NP-1:0]                 stat_snp_state;
  logic                                               stat_route_err;
  logic            [ ROUTE_ERR_W-1:0]                 stat_route_err_new;
  logic            [ LINE_ADDR_W-1:0]                 stat_route_err_addr;
  logic            [       TXN_W-1:0]                 stat_route_err_txn;
  logic            [     AGENT_W-1:0]                 stat_route_err_agent;
  logic            [   TIMEOUT_W-1:0]                 snoop_limit;
  logic            [   TIMEOUT_W-1:0]                 hn_limit;
  logic            [   TIMEOUT_W-1:0]                 home_limit;
  logic            [          NP-1:0]                 sw_fence;
  logic            [          NP-1:0]                 fenced;

  // containment events, as the containment unit reports them
  logic                                               timeout;
  logic            [      PEER_W-1:0]                 timeout_peer;
  logic            [ LINE_ADDR_W-1:0]                 timeout_addr;
  logic            [       TXN_W-1:0]                 timeout_txn;
  logic            [          NP-1:0]                 link_down;
  logic            [          NP-1:0]                 fence_log;
  logic                                               poison;
  logic            [      PEER_W-1:0]                 poison_peer;
  logic            [ LINE_ADDR_W-1:0]                 poison_addr;

  // expected counts
  longint unsigned                                    expected             [NP][KINDS];

  acb_regs_events #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH   (HT_DEPTH),
      .SNP_SRC    (SNP_SRC)
  ) u_events (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .socket_id_i      (OWN),
      .flit_i           (flit),
      .data_flit_i      (data_flit),
      .link_req_valid_i (req_valid),
      .link_req_ready_i (req_ready),
      .link_snp_valid_i (snp_valid),
      .link_snp_msg_i   (snp_msg),
      .link_snp_ready_i (snp_ready),
      .proto_err_i      (proto_err),
      .snp_state_i      (snp_state),
      .die_rsp_valid_i  (rsp_slot_valid),
      .die_rsp_msg_i    (rsp_slot_msg),
      .route_err_i      (route_err),
      .route_err_new_i  (route_err_new),
      .route_err_addr_i (route_err_addr),
      .route_err_txn_i  (route_err_txn),
      .route_err_agent_i(route_err_agent),
      .count_timeout_i  ('0),
      .count_fence_i    ('0),
      .count_poison_i   ('0),
      .stat_o           (stat),
      .proto_err_o      (stat_proto_err),
      .snp_state_o      (stat_snp_state),
      .route_err_o      (stat_route_err),
      .route_err_new_o  (stat_route_err_new),
      .route_err_addr_o (stat_route_err_addr),
      .route_err_txn_o  (stat_route_err_txn),
      .route_err_agent_o(stat_route_err_agent)
  );

  // verilator lint_off PINCONNECTEMPTY
  acb_regs #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH   (HT_DEPTH),
      .RT_DEPTH   (HT_DEPTH),
      .SF_ENTRIES (1024),
      .SF_WAYS    (4)
  ) u_regs (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .socket_id_i      (OWN),
      .ready_i          (ready),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (3'b000),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .route_range_o    (),
      .route_intlv_o    (),
      .route_shift_o    (),
      .ht_quota_o       (),
      .rt_quota_o       (),
      .weight_o         (),
      .recovery_done_o  (),
      .timeout_snoop_o  (snoop_limit),
      .timeout_hn_o     (hn_limit),
      .timeout_home_o   (home_limit),
      .fifo_wait_o      (),
      .round_trip_o     (),
      .sw_fence_o       (sw_fence),
      .fenced_i         (fenced),
      .stat_i           (stat),
      .proto_err_i      (stat_proto_err),
      .route_err_i      (stat_route_err),
      .route_err_new_i  (stat_route_err_new),
      .route_err_addr_i (stat_route_err_addr),
      .route_err_txn_i  (stat_route_err_txn),
      .route_err_agent_i(stat_route_err_agent),
      .timeout_i        (timeout),
      .timeout_peer_i   (timeout_peer),
      .timeout_addr_i   (timeout_addr),
      .timeout_txn_i    (timeout_txn),
      .link_down_i      (link_down),
      .fence_log_i      (fence_log),
      .poison_i         (poison),
      .poison_peer_i    (poison_peer),
      .poison_addr_i    (poison_addr),
      .snp_state_i      (stat_snp_state),
      .irq_o            (irq)
  );
  // verilator lint_on PINCONNECTEMPTY

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
  end

  // stands in for the containment unit, which keeps a fence for good
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced <= '0;
    end else begin
      fenced <= fenced | sw_fence;
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // apb master, back to back while hold_bus is set
  logic [APB_DATA_W-1:0] read_data;
  logic                  read_error;
  bit                    hold_bus;

  task automatic idle();
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic access (input logic write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] data, input logic [3:0] strb);
    int waits;
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strb : 4'h0;
    @(negedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
    end while (!pready);
    if (ready && (waits != 1)) begin
      fail($sformatf(
           "access to 0x%03x took %0d cycles to pready, expected one wait state", addr, waits));
    end
    read_data  = prdata;
    read_error = pslverr;
    if (!hold_bus) begin
      idle();
    end
  endtask

  task automatic write_expect(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                              input logic [3:0] strb, input logic expect_error);
    access (1'b1, addr, data, strb);
    if (read_error != expect_error) begin
      fail($sformatf(
           "write 0x%03x = 0x%08x strobes %b: pslverr %0b, expected %0b",
           addr,
           data,
           strb,
           read_error,
           expect_error
           ));
    end
  endtask

  task automatic check(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value);
    access (1'b0, addr, '0, 4'h0);
    if (read_error || (read_data !== value)) begin
      fail($sformatf(
           "read 0x%03x = 0x%08x (pslverr %0b), expected 0x%08x", addr, read_data, read_error, value
           ));
    end
  endtask

  task automatic check_unmapped(input logic [APB_ADDR_W-1:0] addr);
    access (1'b0, addr, '0, 4'h0);
    if (!read_error) begin
      fail($sformatf("read of unmapped 0x%03x without pslverr", addr));
    end
  endtask

  function automatic logic [APB_ADDR_W-1:0] counter_offset(int peer, kind_e kind);
    case (kind)
      FLITS: return 12'(32'h300 + 8 * peer);
      DATA_FLITS: return 12'(32'h304 + 8 * peer);
      default: return 12'(32'h400 + 16 * (int'(kind) - int'(REQUESTS)) + 4 * peer);
    endcase
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) result[8*b+:8] = data[8*b+:8];
    end
    return result;
  endfunction

  function automatic bit limits_legal(longint s, longint h, longint r, longint f, longint t);
    return (s >= 1) && (s < h) && (h < r) && (r > f + t + 4 * (s + 2 * h));
  endfunction

  function automatic int peer_of_socket(int socket);
    for (int p = 0; p < NP; p++) begin
      if ((int'(OWN) + 1 + p) % NUM_SOCKETS == socket) return p;
    end
    return -1;
  endfunction

  // reset values and the map
  task automatic check_reset_values();
    check(TIMEOUT_SNOOP, 32'd16);
    check(TIMEOUT_HN, 32'd64);
    check(TIMEOUT_HOME, 32'd1024);
    check(TIMEOUT_MARGIN, {16'd4, 16'd64});
    check(IRQ_STATUS, 32'h0);
    check(IRQ_ENABLE, 32'hFF);
    check(ERROR_INFO, 32'h0);
    check(ERROR_ADDR_LO, 32'h0);
    check(ERROR_ADDR_HI, 32'h0);
    check(ERROR_TXN, 32'h0);
    check(ERROR_COUNT, 32'h0);
    hold_bus = 1'b1;
    for (int p = 0; p < NP; p++) begin
      for (int k = 0; k < KINDS; k++) begin
        check(counter_offset(p, kind_e'(k)), 32'h0);
      end
    end
    hold_bus = 1'b0;
    check_unmapped(12'h018);
    check_unmapped(12'h03C);
    check(FENCE, 32'h0);
    check_unmapped(12'h054);
    check_unmapped(counter_offset(NP, FLITS));
    check_unmapped(counter_offset(NP, DATA_FLITS));
    check_unmapped(counter_offset(NP, REQUESTS));
    check_unmapped(counter_offset(NP, POISONED));
    check_unmapped(12'h480);
    write_expect(ERROR_COUNT, 32'h0, 4'hF, 1'b1);
    write_expect(counter_offset(0, SNOOPS), 32'h0, 4'hF, 1'b1);
    if (snoop_limit != 16'd16 || hn_limit != 16'd64 || home_limit != 16'd1024) begin
      fail("timeout limits at the ports differ from the reset values");
    end
  endtask

  // random timeout writes against the rule
  // software fence, write one to set
  task automatic check_fence();
    logic [APB_DATA_W-1:0] all_peers;
    all_peers = APB_DATA_W'((1 << NP) - 1);
    write_expect(FENCE, 32'h0, 4'hF, 1'b0);
    check(FENCE, 32'h0);
    write_expect(FENCE, 32'h1, 4'h0, 1'b0);
    check(FENCE, 32'h0);
    write_expect(FENCE, 32'h1, 4'h1, 1'b0);
    check(FENCE, 32'h1);
    write_expect(FENCE, 32'h0, 4'hF, 1'b0);
    check(FENCE, 32'h1);
    write_expect(FENCE, 32'hFFFF_FFFF, 4'hF, 1'b0);
    check(FENCE, all_peers);
  endtask

  task automatic check_timeouts();
    longint limit[5];
    logic [APB_ADDR_W-1:0] offset;
    logic [31:0] old_value;
    logic [31:0] data;
    logic [31:0] merged;
    logic [3:0] strb;
    longint trial[5];
    bit legal;
    int which;
    int refused;
    int accepted;

    limit = '{16, 64, 1024, 64, 4};
    refused = 0;
    accepted = 0;
    for (int n = 0; n < TIMEOUT_WRITES; n++) begin
      which = $urandom_range(3, 0);
      case (which)
        0: offset = TIMEOUT_SNOOP;
        1: offset = TIMEOUT_HN;
        2: offset = TIMEOUT_HOME;
        default: offset = TIMEOUT_MARGIN;
      endcase
      if (which == 3) begin
        old_value = {16'(limit[4]), 16'(limit[3])};
        data = {16'($urandom_range(40, 0)), 16'($urandom_range(200, 0))};
      end else begin
        old_value = 32'(limit[which]);
        case (which)
          0: data = $urandom_range(80, 0);
          1: data = $urandom_range(300, 0);
          default: data = $urandom_range(2000, 100);
        endcase
        if ($urandom_range(9, 0) == 0) data = $urandom;
      end
      strb   = ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF;
      merged = merge(old_value, data, strb);
      trial  = limit;
      if (which == 3) begin
        trial[3] = merged[15:0];
        trial[4] = merged[31:16];
      end else begin
        trial[which] = merged[15:0];
      end
      legal = limits_legal(trial[0], trial[1], trial[2], trial[3], trial[4]);
      write_expect(offset, data, strb, !legal);
      if (legal) begin
        limit = trial;
        accepted++;
      end else begin
        refused++;
        check(ERROR_ADDR_LO, 32'(offset));
        check(ERROR_INFO, VALID | 32'(ERR_REFUSED));
        write_expect(ERROR_INFO, VALID, 4'h8, 1'b0);
      end
      check(offset, (which == 3) ? {16'(limit[4]), 16'(limit[3])} : 32'(limit[which]));
      if (snoop_limit != 16'(limit[0]) || hn_limit != 16'(limit[1]) || home_limit != 16'(limit[2]))
      begin
        fail("timeout limits at the ports differ from the registers");
      end
    end
    if (refused < 20 || accepted < 20) begin
      fail($sformatf("timeout writes: %0d refused, %0d accepted", refused, accepted));
    end
    write_expect(IRQ_STATUS, 32'hFF, 4'hF, 1'b0);
    check(IRQ_STATUS, 32'h0);
  endtask

  // error log, error count and interrupts
  task automatic pulse_route_error(input logic [LINE_ADDR_W-1:0] addr, input logic [TXN_W-1:0] txn,
                                   input logic [AGENT_W-1:0] agent);
    @(negedge clk);
    route_err       <= 1'b1;
    route_err_new   <= ROUTE_ERR_W'(1);
    route_err_addr  <= addr;
    route_err_txn   <= txn;
    route_err_agent <= agent;
    @(negedge clk);
    route_err       <= 1'b0;
    route_err_new   <= '0;
    route_err_addr  <= '0;
    route_err_txn   <= '0;
    route_err_agent <= '0;
  endtask

  task automatic check_error_log();
    acb_msg_t passed_on;

    // a completion passed on from a home is not a routing error
    passed_on        = '0;
    passed_on.opcode = OP_COMP;
    passed_on.resp   = RESP_ERR;
    passed_on.rtxn   = {UNIT_RT, 1'b0, 9'd5};
    passed_on.addr   = 40'h12_3456_789A;
    @(negedge clk);
    rsp_valid[0] <= 1'b1;
    rsp_msg[0]   <= passed_on;
    @(negedge clk);
    rsp_valid[0] <= 1'b0;
    repeat (3) @(negedge clk);
    check(ERROR_INFO, 32'h0);
    if (irq) fail("irq without an error");

    // first routing error kept with its request, back to back with the second
    pulse_route_error(40'hAB_CDEF_0123, 12'h345, 6'h2A);
    pulse_route_error(40'h11_1111_1111, 12'h111, 6'h11);
    repeat (3) @(negedge clk);
    check(ERROR_INFO, VALID | 32'(ERR_ROUTE));
    check(ERROR_ADDR_LO, 32'hCDEF_0123);
    check(ERROR_ADDR_HI, 32'hAB);
    check(ERROR_TXN, {10'd0, 6'h2A, 4'd0, 12'h345});
    check(ERROR_COUNT, 32'd2);
    check(ROUTE_ERRS, 32'd2);
    check(IRQ_STATUS, 32'h1);
    if (!irq) fail("irq low with a routing error");

    // masked and cleared
    write_expect(IRQ_ENABLE, 32'hFE, 4'hF, 1'b0);
    @(negedge clk);
    if (irq) fail("irq high with its source disabled");
    write_expect(IRQ_ENABLE, 32'hFF, 4'hF, 1'b0);
    write_expect(IRQ_STATUS, 32'h1, 4'h2, 1'b0);
    check(IRQ_STATUS, 32'h1);
    write_expect(IRQ_STATUS, 32'h1, 4'h1, 1'b0);
    check(IRQ_STATUS, 32'h0);
    @(negedge clk);
    if (irq) fail("irq high after the status was cleared");

    // the clear needs its strobe
    write_expect(ERROR_INFO, VALID, 4'h7, 1'b0);
    check(ERROR_INFO, VALID | 32'(ERR_ROUTE));
    write_expect(ERROR_INFO, VALID, 4'h8, 1'b0);
    check(ERROR_INFO, 32'h0);
    check(ERROR_ADDR_LO, 32'h0);
    check(ERROR_COUNT, 32'h0);

    // a log cleared after two routing errors takes the next one
    write_expect(ERROR_INFO, VALID, 4'hF, 1'b0);
    pulse_route_error(40'h00_0000_0001, 12'h001, 6'h01);
    pulse_route_error(40'h00_0000_0002, 12'h002, 6'h02);
    write_expect(ERROR_INFO, VALID, 4'hF, 1'b0);
    pulse_route_error(40'h00_0000_0003, 12'h003, 6'h03);
    repeat (3) @(negedge clk);
    check(ERROR_ADDR_LO, 32'h3);
    check(ERROR_TXN, {10'd0, 6'h03, 4'd0, 12'h003});
    check(ERROR_COUNT, 32'd1);

    // protocol errors of one cycle: lowest peer logged, each counted
    write_expect(ERROR_INFO, VALID, 4'hF, 1'b0);
    @(negedge clk);
    proto_err <= 3'b110;
    @(negedge clk);
    proto_err <= 3'b000;
    repeat (3) @(negedge clk);
    check(ERROR_INFO, VALID | 32'h100 | 32'(ERR_PROTOCOL));
    check(ERROR_ADDR_LO, 32'h0);
    check(ERROR_COUNT, 32'd2);
    check(IRQ_STATUS, 32'h3);

    // a routing error in the same cycle wins
    write_expect(ERROR_INFO, VALID, 4'hF, 1'b0);
    @(negedge clk);
    proto_err       <= 3'b001;
    route_err       <= 1'b1;
    route_err_new   <= ROUTE_ERR_W'(1);
    route_err_addr  <= 40'h00_0000_0042;
    route_err_txn   <= 12'h042;
    route_err_agent <= 6'h04;
    @(negedge clk);
    proto_err     <= 3'b000;
    route_err     <= 1'b0;
    route_err_new <= '0;
    repeat (3) @(negedge clk);
    check(ERROR_INFO, VALID | 32'(ERR_ROUTE));
    check(ERROR_ADDR_LO, 32'h42);
    check(ERROR_COUNT, 32'd2);

    check_route_backlog();

    // refused and unlogged writes
    write_expect(ERROR_INFO, VALID, 4'hF, 1'b0);
    write_expect(12'h010, 32'd37, 4'hF, 1'b1);
    write_expect(12'h000, 32'd0, 4'hF, 1'b1);
    write_expect(12'h7F0, 32'd0, 4'hF, 1'b1);
    check(ERROR_INFO, VALID | 32'(ERR_REFUSED));
    check(ERROR_ADDR_LO, 32'h010);
    check(ERROR_COUNT, 32'd1);
    write_expect(IRQ_STATUS, 32'hFF, 4'hF, 1'b0);
    write_expect(ERROR_INFO, VALID, 4'hF, 1'b0);
    check(IRQ_STATUS, 32'h0);
  endtask

  // containment events of one cycle, then each kind alone
  task automatic pulse_containment(input logic with_timeout, input logic [NP-1:0] down,
                                   input logic [NP-1:0] fenced_by_write, input logic with_poison);
    @(negedge clk);
    timeout      <= with_timeout;
    timeout_peer <= PEER_W'(3);
    timeout_addr <= 40'h5A_0000_1234;
    timeout_txn  <= 12'h9C1;
    link_down    <= down;
    fence_log    <= fenced_by_write;
    poison       <= with_poison;
    poison_peer  <= PEER_W'(2);
    poison_addr  <= 40'h07_8765_4321;
    @(negedge clk);
    timeout      <= 1'b0;
    timeout_peer <= '0;
    timeout_addr <= '0;
    timeout_txn  <= '0;
    link_down    <= '0;
    fence_log    <= '0;
    poison       <= 1'b0;
    poison_peer  <= '0;
    poison_addr  <= '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic clear_log();
    write_expect(ERROR_INFO, VALID, 4'hF, 1'b0);
    write_expect(IRQ_STATUS, 32'hFF, 4'hF, 1'b0);
  endtask

  // refused snoop answers, code 8, last among the codes of one cycle
  task automatic pulse_snp_state(input logic [NP-1:0] peers, input logic [NP-1:0] protocol,
                                 input logic with_poison);
    @(negedge clk);
    snp_state   <= peers;
    proto_err   <= protocol;
    poison      <= with_poison;
    poison_peer <= PEER_W'(1);
    poison_addr <= 40'h00_0000_0077;
    @(negedge clk);
    snp_state   <= '0;
    proto_err   <= '0;
    poison      <= 1'b0;
    poison_peer <= '0;
    poison_addr <= '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic check_snp_state_log();
    clear_log();
    pulse_snp_state(3'b110, 3'b000, 1'b0);
    check(ERROR_INFO, VALID | 32'h100 | 32'(ERR_SNP_STATE));
    check(ERROR_ADDR_LO, 32'h0);
    check(ERROR_TXN, 32'h0);
    check(ERROR_COUNT, 32'd2);
    check(IRQ_STATUS, 32'h80);
    if (!irq) fail("irq low with a refused snoop answer");

    clear_log();
    pulse_snp_state(3'b001, 3'b000, 1'b1);
    check(ERROR_INFO, VALID | 32'h100 | 32'(ERR_POISON));
    check(ERROR_ADDR_LO, 32'h77);
    check(ERROR_COUNT, 32'd2);
    check(IRQ_STATUS, 32'hC0);

    clear_log();
    pulse_snp_state(3'b010, 3'b100, 1'b0);
    check(ERROR_INFO, VALID | 32'h200 | 32'(ERR_PROTOCOL));
    check(ERROR_COUNT, 32'd2);
    check(IRQ_STATUS, 32'h82);

    write_expect(IRQ_STATUS, 32'h02, 4'hF, 1'b0);
    @(negedge clk);
    if (!irq) fail("irq low with only the code 8 bit set");
    write_expect(IRQ_ENABLE, 32'h7F, 4'hF, 1'b0);
    @(negedge clk);
    if (irq) fail("irq high with only the disabled code 8 bit set");
    write_expect(IRQ_ENABLE, 32'hFF, 4'hF, 1'b0);
    @(negedge clk);
    if (!irq) fail("irq low with the code 8 bit set and enabled");
    clear_log();
  endtask

  task automatic check_containment_log();
    clear_log();
    pulse_containment(1'b1, 3'b100, 3'b010, 1'b1);
    check(ERROR_INFO, VALID | 32'h300 | 32'(ERR_TIMEOUT));
    check(ERROR_ADDR_LO, 32'h0000_1234);
    check(ERROR_ADDR_HI, 32'h5A);
    check(ERROR_TXN, {10'd0, 6'h00, 4'd0, 12'h9C1});
    check(ERROR_COUNT, 32'd4);
    check(IRQ_STATUS, 32'h78);

    clear_log();
    pulse_containment(1'b0, 3'b110, 3'b000, 1'b0);
    check(ERROR_INFO, VALID | 32'h100 | 32'(ERR_LINK_DOWN));
    check(ERROR_ADDR_LO, 32'h0);
    check(ERROR_TXN, 32'h0);
    check(ERROR_COUNT, 32'd2);
    check(IRQ_STATUS, 32'h10);

    clear_log();
    pulse_containment(1'b0, 3'b000, 3'b100, 1'b1);
    check(ERROR_INFO, VALID | 32'h200 | 32'(ERR_FENCE));
    check(ERROR_ADDR_LO, 32'h0);
    check(ERROR_COUNT, 32'd2);
    check(IRQ_STATUS, 32'h60);

    clear_log();
    pulse_containment(1'b0, 3'b000, 3'b000, 1'b1);
    check(ERROR_INFO, VALID | 32'h200 | 32'(ERR_POISON));
    check(ERROR_ADDR_LO, 32'h8765_4321);
    check(ERROR_ADDR_HI, 32'h07);
    check(ERROR_TXN, 32'h0);
    check(ERROR_COUNT, 32'd1);
    check(IRQ_STATUS, 32'h40);
    if (!irq) fail("irq low with a poisoned line");
    clear_log();
  endtask

  // Routing errors of every lane arrive in one cycle and count at once, while their COMPs are taken
  // one per cycle. A clear between the COMPs leaves the log empty and the count at zero.
  task automatic check_route_backlog();
    logic [31:0] route_before;
    access (1'b0, ROUTE_ERRS, '0, 4'h0);
    route_before = read_data;
    write_expect(ERROR_INFO, VALID, 4'hF, 1'b0);
    @(negedge clk);
    route_err       <= 1'b1;
    route_err_new   <= ROUTE_ERR_W'(NP);
    route_err_addr  <= 40'h00_0000_0050;
    route_err_txn   <= 12'h050;
    route_err_agent <= 6'h05;
    @(negedge clk);
    route_err_new   <= '0;
    route_err_addr  <= '0;
    route_err_txn   <= '0;
    route_err_agent <= '0;
    repeat (NP - 1) @(negedge clk);
    route_err <= 1'b0;
    repeat (3) @(negedge clk);
    check(ERROR_INFO, VALID | 32'(ERR_ROUTE));
    check(ERROR_ADDR_LO, 32'h50);
    check(ERROR_TXN, {10'd0, 6'h05, 4'd0, 12'h050});
    check(ERROR_COUNT, 32'(NP));
    check(ROUTE_ERRS, route_before + 32'(NP));

    // COMPs of errors counted before the clear
    write_expect(ERROR_INFO, VALID, 4'hF, 1'b0);
    @(negedge clk);
    route_err <= 1'b1;
    repeat (NP) @(negedge clk);
    route_err <= 1'b0;
    repeat (3) @(negedge clk);
    check(ERROR_INFO, 32'h0);
    check(ERROR_COUNT, 32'h0);
    check(ROUTE_ERRS, route_before + 32'(2 * NP));

    // the next arrival is logged, and its COMPs add nothing to the count
    @(negedge clk);
    route_err       <= 1'b1;
    route_err_new   <= ROUTE_ERR_W'(2);
    route_err_addr  <= 40'h00_0000_0061;
    route_err_txn   <= 12'h061;
    route_err_agent <= 6'h06;
    @(negedge clk);
    route_err_new   <= '0;
    route_err_addr  <= '0;
    route_err_txn   <= '0;
    route_err_agent <= '0;
    @(negedge clk);
    route_err <= 1'b0;
    repeat (3) @(negedge clk);
    check(ERROR_INFO, VALID | 32'(ERR_ROUTE));
    check(ERROR_ADDR_LO, 32'h61);
    check(ERROR_TXN, {10'd0, 6'h06, 4'd0, 12'h061});
    check(ERROR_COUNT, 32'd2);
    check(ROUTE_ERRS, route_before + 32'(2 * NP + 2));
    write_expect(IRQ_STATUS, 32'h1, 4'hF, 1'b0);
  endtask

  // random events against the counter definitions
  task automatic drive_traffic();
    for (int c = 0; c < TRAFFIC_CYCLES; c++) begin
      @(negedge clk);
      for (int p = 0; p < NP; p++) begin
        flit[p]      <= 1'b0;
        data_flit[p] <= 1'b0;
        if ($urandom_range(2, 0) != 0) begin
          flit[p] <= 1'b1;
          expected[p][FLITS]++;
          if ($urandom_range(1, 0) == 1) begin
            data_flit[p] <= 1'b1;
            expected[p][DATA_FLITS]++;
          end
        end

        req_valid[p] <= '0;
        req_ready[p] <= NUM_SLICES'($urandom);
        if ($urandom_range(1, 0) == 1) begin
          int slice;
          slice = $urandom_range(NUM_SLICES - 1, 0);
          req_valid[p] <= NUM_SLICES'(1) << slice;
        end

        for (int k = 0; k < SNP_SRC; k++) begin
          acb_msg_t msg;
          logic     valid;
          logic     take;
          msg        = '0;
          msg.opcode = acb_opcode_e'(6'h10 + 6'($urandom_range(2, 0)));
          msg.txn    = {2'($urandom), SLICE_W'($urandom), 9'($urandom_range(HT_DEPTH, 0))};
          valid      = 1'($urandom);
          take       = 1'($urandom);
          snp_valid[p][k] <= valid;
          snp_ready[p][k] <= take;
          snp_msg[p][k]   <= msg;
          if (valid && take) begin
            expected[p][SNOOPS]++;
            if (msg.opcode == OP_SNP_INV) expected[p][EVICTIONS]++;
            if ((msg.opcode == OP_SNP_UNIQUE) && (txn_unpack(msg.txn).unit == UNIT_SNP)
                && (txn_unpack(msg.txn).index >= HT_DEPTH / NUM_SLICES)) begin
              expected[p][BACK_INVALIDATIONS]++;
            end
          end
        end
      end

      for (int l = 0; l < NP; l++) begin
        acb_msg_t msg;
        msg            = '0;
        msg.opcode     = ($urandom_range(1, 0) == 1) ? OP_RETRY : OP_GRANT;
        msg.dst_socket = 2'($urandom);
        msg.rtxn       = TXN_W'({UNIT_RT, SLICE_W'(0), TXN_INDEX_W'(0)});
        rsp_valid[l] <= 1'($urandom);
        rsp_msg[l]   <= msg;
      end
    end
    @(negedge clk);
    flit      <= '0;
    data_flit <= '0;
    req_valid <= '0;
    snp_valid <= '0;
    rsp_valid <= '0;
  endtask

  // requests and retries are counted from the sampled handshakes
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NP; p++) begin
        if ((req_valid[p] & req_ready[p]) != '0) expected[p][REQUESTS]++;
      end
      for (int l = 0; l < NP; l++) begin
        if (rsp_valid[l] && (rsp_msg[l].opcode == OP_RETRY)) begin
          int peer;
          peer = peer_of_socket(int'(rsp_msg[l].dst_socket));
          if (peer >= 0) expected[peer][RETRIES]++;
        end
      end
    end
  end

  task automatic check_counters();
    repeat (4) @(negedge clk);
    hold_bus = 1'b1;
    for (int p = 0; p < NP; p++) begin
      for (int k = 0; k < KINDS; k++) begin
        check(counter_offset(p, kind_e'(k)), 32'(expected[p][k]));
      end
    end
    hold_bus = 1'b0;
    idle();
  endtask

  initial begin
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    ready           = 1'b0;
    rst_n           = 1'b0;
    flit            = '0;
    data_flit       = '0;
    req_valid       = '0;
    req_ready       = '0;
    snp_valid       = '0;
    snp_ready       = '0;
    snp_msg         = '0;
    proto_err       = '0;
    snp_state       = '0;
    rsp_valid       = '0;
    rsp_msg         = '0;
    route_err       = 1'b0;
    route_err_new   = '0;
    route_err_addr  = '0;
    route_err_txn   = '0;
    route_err_agent = '0;
    timeout         = 1'b0;
    timeout_peer    = '0;
    timeout_addr    = '0;
    timeout_txn     = '0;
    link_down       = '0;
    fence_log       = '0;
    poison          = 1'b0;
    poison_peer     = '0;
    poison_addr     = '0;
    cycle           = 0;
    errors          = 0;
    for (int p = 0; p < NP; p++) begin
      for (int k = 0; k < KINDS; k++) begin
        expected[p][k] = 0;
      end
    end
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    repeat (3) @(negedge clk);
    ready <= 1'b1;

    hold_bus = 1'b0;
    check_reset_values();
    check_timeouts();
    check_error_log();
    check_containment_log();
    check_snp_state_log();
    drive_traffic();
    check_counters();
    check_fence();

    if (errors == 0) begin
      $display("PASS regs");
    end else begin
      $error("regs: %0d errors", errors);
    end
    $finish;
  end

endmodule
