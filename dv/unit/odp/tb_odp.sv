module tb_odp;
  import acb_pkg::*;

  localparam int unsigned NUM_SOCKETS = 4;
  localparam int unsigned NP = NUM_SOCKETS - 1;
  localparam int unsigned HT_DEPTH = 128;
  localparam int unsigned RT_DEPTH = 64;
  localparam int unsigned SF_ENTRIES = 1024;
  localparam int unsigned SF_WAYS = 4;
  localparam int unsigned REQ_SRC = 4;
  localparam int unsigned SNP_SRC = 2;
  localparam int unsigned RSP_SRC = 6;
  localparam int unsigned DAT_SRC = 6;
  localparam logic [SOCKET_W-1:0] OWN = 2'd1;
  localparam int unsigned RT_LIMIT = RT_DEPTH / NUM_SLICES;
  localparam int unsigned HT_LIMIT = HT_DEPTH / NUM_SLICES;
  localparam int unsigned RT_FLOOR = RT_LIMIT / (2 * NP);
  localparam int unsigned RT_CAP = RT_LIMIT - (NP - 1) * RT_FLOOR;
  localparam int unsigned HT_FLOOR = HT_LIMIT / (2 * NP);
  localparam int unsigned HT_CAP = HT_LIMIT - (NP - 1) * HT_FLOOR;
  localparam int unsigned DIE_ADVERTISED = 4;
  localparam int unsigned WATCHDOG_CYCLES = 4000;
  // a run that keeps moving but never ends is a failure too
  localparam int unsigned RUN_CYCLES = 100000;
  localparam int unsigned REQUESTS = 600;
  localparam int unsigned SIDE_MESSAGES = 300;
  localparam int unsigned CD_OUTSTANDING = 60;
  localparam int unsigned RATE_FILL = 30;
  localparam int unsigned RATE_BURST = 40;
  localparam int unsigned RATE_SLACK = 8;
  localparam int unsigned RATE_GRANTS = 48;
  localparam real GRANT_RATE = 3.0;
  localparam int unsigned RETRY_RECORDS = 64;
  localparam int unsigned SPILL_PER_LANE = 34;
  // the response lanes carry 5.2 messages per cycle at the target, with a margin of 1.1
  localparam real RSP_RATE = 5.72;
  localparam int unsigned RSP_WINDOW = 400;
  localparam int unsigned ORD_STREAM = 300;
  localparam int unsigned STREAM_ERRORS = 8;
  // cycles from a routing error's arrival until its COMP enters the response queue
  localparam int unsigned ROUTE_ERR_WAIT = 2 * NP - 1;
  // cycles a write behind a pending predecessor may keep its lane
  localparam int unsigned SEND_WAIT = 16;
  localparam int unsigned HOLD_TRIALS = 4;
  localparam int unsigned HOLD_STREAM = 40;
  // cycles until an ordered write at a full class is answered, and until the reads behind it leave
  localparam int unsigned FULL_CLASS_WAIT = 32;
  localparam int unsigned FULL_CLASS_READS = 3;
  localparam int unsigned AGENT_COUNT_LIMIT = 247;
  localparam int unsigned COUNTED_READS = 175;
  localparam int unsigned FENCE_WAIT = 64;

  typedef enum int {
    CH_REQ = 0,
    CH_SNP = 1,
    CH_RSP = 2,
    CH_DAT = 3
  } channel_e;

  logic                                                       clk;
  logic                                                       rst_n;
  logic                                                       ready;

  // apb
  logic                                                       psel;
  logic                                                       penable;
  logic                                                       pwrite;
  logic             [  APB_ADDR_W-1:0]                        paddr;
  logic             [  APB_DATA_W-1:0]                        pwdata;
  logic             [APB_DATA_W/8-1:0]                        pstrb;
  logic             [  APB_DATA_W-1:0]                        prdata;
  logic                                                       pready;
  logic                                                       pslverr;

  // configuration
  acb_route_range_t [ROUTE_RANGES-1:0]                        route_range;
  logic             [ ROUTE_INTLV-1:0][    SOCKET_W-1:0]      route_intlv;
  logic             [             5:0]                        route_shift;
  acb_quota_t       [          NP-1:0]                        ht_quota;
  acb_quota_t       [          NP-1:0]                        rt_quota;
  logic             [          NP-1:0][QOS_WEIGHT_W-1:0]      weight;
  logic                                                       recovery_done;
  logic             [          NP-1:0]                        stat_flit;
  logic             [          NP-1:0]                        stat_data_flit;
  logic                                                       route_err;
  logic             [ ROUTE_ERR_W-1:0]                        route_err_new;
  logic             [ LINE_ADDR_W-1:0]                        route_err_addr;
  logic             [       TXN_W-1:0]                        route_err_txn;
  logic             [     AGENT_W-1:0]                        route_err_agent;
  acb_stat_t        [          NP-1:0]                        stat;
  logic                                                       irq;

  // die lanes
  logic             [          NP-1:0]                        die_req_valid_in;
  acb_msg_t         [          NP-1:0]                        die_req_msg_in;
  logic             [          NP-1:0]                        die_req_credit_out;
  logic             [          NP-1:0]                        die_snp_valid_in;
  acb_msg_t         [          NP-1:0]                        die_snp_msg_in;
  logic             [          NP-1:0]                        die_snp_credit_out;
  logic             [          NP-1:0][   DIE_RSP_SLOTS-1:0] die_rsp_valid_in;
  acb_msg_t         [          NP-1:0][   DIE_RSP_SLOTS-1:0] die_rsp_msg_in;
  logic             [          NP-1:0][DIE_RSP_CREDIT_W-1:0] die_rsp_credit_out;
  logic             [          NP-1:0]                        die_dat_valid_in;
  acb_beat_t        [          NP-1:0]                        die_dat_beat_in;
  logic             [          NP-1:0]                        die_dat_credit_out;
  logic             [          NP-1:0]                        die_req_valid_out;
  acb_msg_t         [          NP-1:0]                        die_req_msg_out;
  logic             [          NP-1:0]                        die_req_credit_in;
  logic             [          NP-1:0]                        die_snp_valid_out;
  acb_msg_t         [          NP-1:0]                        die_snp_msg_out;
  logic             [          NP-1:0]                        die_snp_credit_in;
  logic             [          NP-1:0][   DIE_RSP_SLOTS-1:0] die_rsp_valid_out;
  acb_msg_t         [          NP-1:0][   DIE_RSP_SLOTS-1:0] die_rsp_msg_out;
  logic             [          NP-1:0][DIE_RSP_CREDIT_W-1:0] die_rsp_credit_in;
  logic             [          NP-1:0]                        die_dat_valid_out;
  acb_beat_t        [          NP-1:0]                        die_dat_beat_out;
  logic             [          NP-1:0]                        die_dat_credit_in;

  // slices
  logic             [  NUM_SLICES-1:0]                        req_valid;
  acb_msg_t         [  NUM_SLICES-1:0]                        req_msg;
  logic             [  NUM_SLICES-1:0][      PEER_W-1:0]      req_peer;
  logic             [  NUM_SLICES-1:0][          NP-1:0][1:0] rt_free_count;
  logic             [  NUM_SLICES-1:0]                        snp_valid;
  acb_msg_t         [  NUM_SLICES-1:0]                        snp_msg;
  logic             [  NUM_SLICES-1:0]                        snp_ready;
  logic             [  NUM_SLICES-1:0][          NP-1:0]      rsp_valid;
  acb_msg_t         [  NUM_SLICES-1:0][          NP-1:0]      rsp_msg;
  logic             [  NUM_SLICES-1:0][          NP-1:0]      dat_valid;
  acb_beat_t        [          NP-1:0]                        dat_beat;

  // outbound sources
  logic             [     REQ_SRC-1:0]                        out_req_valid;
  acb_msg_t         [     REQ_SRC-1:0]                        out_req_msg;
  logic             [     REQ_SRC-1:0]                        out_req_ready;
  logic             [     SNP_SRC-1:0]                        out_snp_valid;
  acb_msg_t         [     SNP_SRC-1:0]                        out_snp_msg;
  logic             [     SNP_SRC-1:0]                        out_snp_ready;
  logic             [     RSP_SRC-1:0]                        out_rsp_valid;
  acb_msg_t         [     RSP_SRC-1:0]                        out_rsp_msg;
  logic             [     RSP_SRC-1:0]                        out_rsp_ready;
  logic             [     DAT_SRC-1:0]                        out_dat_valid;
  acb_beat_t        [     DAT_SRC-1:0]                        out_dat_beat;
  logic             [     DAT_SRC-1:0]                        out_dat_ready;

  acb_regs #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH   (HT_DEPTH),
      .RT_DEPTH   (RT_DEPTH),
      .SF_ENTRIES (SF_ENTRIES),
      .SF_WAYS    (SF_WAYS)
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
      .pprot_i          (3'b010),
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
      .timeout_snoop_o  (),
      .timeout_hn_o     (),
      .timeout_home_o   (),
      .fifo_wait_o      (),
      .round_trip_o     (),
      .sw_fence_o       (),
      .fenced_i         ('0),
      .stat_i           (stat),
      .proto_err_i      ('0),
      .route_err_i      (route_err),
      .route_err_new_i  (route_err_new),
      .route_err_addr_i (route_err_addr),
      .route_err_txn_i  (route_err_txn),
      .route_err_agent_i(route_err_agent),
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

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      stat[p]           = '0;
      stat[p].flit      = stat_flit[p];
      stat[p].data_flit = stat_data_flit[p];
    end
  end

  acb_odp #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .RT_DEPTH   (RT_DEPTH),
      .REQ_SRC    (REQ_SRC),
      .SNP_SRC    (SNP_SRC),
      .RSP_SRC    (RSP_SRC),
      .DAT_SRC    (DAT_SRC)
  ) u_odp (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .socket_id_i      (OWN),
      .start_i          (ready),
      .die_req_valid_i  (die_req_valid_in),
      .die_req_msg_i    (die_req_msg_in),
      .die_req_credit_o (die_req_credit_out),
      .die_snp_valid_i  (die_snp_valid_in),
      .die_snp_msg_i    (die_snp_msg_in),
      .die_snp_credit_o (die_snp_credit_out),
      .die_rsp_valid_i  (die_rsp_valid_in),
      .die_rsp_msg_i    (die_rsp_msg_in),
      .die_rsp_credit_o (die_rsp_credit_out),
      .die_dat_valid_i  (die_dat_valid_in),
      .die_dat_beat_i   (die_dat_beat_in),
      .die_dat_credit_o (die_dat_credit_out),
      .die_req_valid_o  (die_req_valid_out),
      .die_req_msg_o    (die_req_msg_out),
      .die_req_credit_i (die_req_credit_in),
      .die_snp_valid_o  (die_snp_valid_out),
      .die_snp_msg_o    (die_snp_msg_out),
      .die_snp_credit_i (die_snp_credit_in),
      .die_rsp_valid_o  (die_rsp_valid_out),
      .die_rsp_msg_o    (die_rsp_msg_out),
      .die_rsp_credit_i (die_rsp_credit_in),
      .die_dat_valid_o  (die_dat_valid_out),
      .die_dat_beat_o   (die_dat_beat_out),
      .die_dat_credit_i (die_dat_credit_in),
      .route_range_i    (route_range),
      .route_intlv_i    (route_intlv),
      .route_shift_i    (route_shift),
      .rt_quota_i       (rt_quota),
      .fenced_i         (fenced),
      .weight_i         (weight),
      .req_valid_o      (req_valid),
      .req_msg_o        (req_msg),
      .req_peer_o       (req_peer),
      .rt_free_count_i  (rt_free_count),
      .ord_sent_valid_i ('0),
      .ord_sent_src_i   ('0),
      .snp_valid_o      (snp_valid),
      .snp_msg_o        (snp_msg),
      .snp_ready_i      (snp_ready),
      .rsp_valid_o      (rsp_valid),
      .rsp_msg_o        (rsp_msg),
      .dat_valid_o      (dat_valid),
      .dat_beat_o       (dat_beat),
      .out_req_valid_i  (out_req_valid),
      .out_req_msg_i    (out_req_msg),
      .out_req_ready_o  (out_req_ready),
      .out_snp_valid_i  (out_snp_valid),
      .out_snp_msg_i    (out_snp_msg),
      .out_snp_ready_o  (out_snp_ready),
      .out_rsp_valid_i  (out_rsp_valid),
      .out_rsp_msg_i    (out_rsp_msg),
      .out_rsp_ready_o  (out_rsp_ready),
      .out_dat_valid_i  (out_dat_valid),
      .out_dat_beat_i   (out_dat_beat),
      .out_dat_ready_o  (out_dat_ready),
      .route_err_o      (route_err),
      .route_err_new_o  (route_err_new),
      .route_err_addr_o (route_err_addr),
      .route_err_txn_o  (route_err_txn),
      .route_err_agent_o(route_err_agent),
      .dat_written_i   (dat_written)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // watchdog
  int unsigned idle_cycles;
  int unsigned cycle;
  int unsigned errors;

  always @(negedge clk) begin
    cycle++;
    if (idle_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
    end
    if (cycle > RUN_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", RUN_CYCLES);
    end
    idle_cycles++;
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // apb master
  logic [APB_DATA_W-1:0] read_data;
  logic                  read_error;

  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] data, input logic [3:0] strb);
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strb : 4'h0;
    @(negedge clk);
    penable <= 1'b1;
    do begin
      @(negedge clk);
    end while (!pready);
    read_data  = prdata;
    read_error = pslverr;
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    idle_cycles = 0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input logic expect_error);
    apb_access(1'b1, addr, data, 4'hF);
    if (read_error != expect_error) begin
      fail($sformatf(
           "write 0x%03x = 0x%08x: pslverr %0b, expected %0b", addr, data, read_error, expect_error
           ));
    end
  endtask

  task automatic apb_check(input logic [APB_ADDR_W-1:0] addr,
                           input logic [APB_DATA_W-1:0] expected);
    apb_access(1'b0, addr, '0, 4'h0);
    if (read_error || (read_data !== expected)) begin
      fail($sformatf(
           "read 0x%03x = 0x%08x (err %0b), expected 0x%08x", addr, read_data, read_error, expected
           ));
    end
  endtask

  // ordered writes run by hand instead of ending at once
  logic ord_on;

  // fenced homes
  logic [NP-1:0] fenced;

  // reference routing
  logic        [  PAGE_W-1:0] ref_base  [ROUTE_RANGES];
  logic        [  PAGE_W-1:0] ref_limit [ROUTE_RANGES];
  logic                       ref_valid [ROUTE_RANGES];
  logic                       ref_device[ROUTE_RANGES];
  logic        [SOCKET_W-1:0] ref_home  [ROUTE_RANGES];
  logic        [SOCKET_W-1:0] ref_intlv [ ROUTE_INTLV];
  int unsigned                ref_shift;

  function automatic void expect_route(input acb_msg_t msg, output logic [SOCKET_W-1:0] home,
                                       output logic error);
    logic [PAGE_W-1:0] page;
    logic              device;
    logic              found;
    page   = msg.addr[LINE_ADDR_W-1:6];
    found  = 1'b0;
    home   = '0;
    device = 1'b0;
    for (int r = 0; r < ROUTE_RANGES; r++) begin
      if (!found && ref_valid[r] && page >= ref_base[r] && page <= ref_limit[r]) begin
        found  = 1'b1;
        home   = ref_home[r];
        device = ref_device[r];
      end
    end
    if (!found) begin
      home = ref_intlv[4'(msg.addr>>ref_shift)];
    end
    // ordered requests carry a stamp 128 away from the expected one, so they end at once
    error = (home == OWN) || ((msg.ordered || (msg.opcode == OP_FENCE)) && !ord_on);
    if (msg.ordered && !(msg.opcode inside {OP_WR_DEVICE, OP_FENCE})) begin
      error = 1'b1;
    end
    // a request to a fenced home fails the routing check, unless it resends with a reservation
    if ((home != OWN) && fenced[peer_index(home)] && !msg.granted) begin
      error = 1'b1;
    end
    if ((msg.opcode == OP_RD_DEVICE) || (msg.opcode == OP_WR_DEVICE)) begin
      error = error || !device;
    end else begin
      error = error || device;
    end
  endfunction

  function automatic int peer_index(logic [SOCKET_W-1:0] home);
    return (int'(home) - int'(OWN) - 1 + NUM_SOCKETS) % NUM_SOCKETS;
  endfunction

  function automatic logic [SOCKET_W-1:0] peer_socket(int p);
    return SOCKET_W'((int'(OWN) + 1 + p) % NUM_SOCKETS);
  endfunction

  function automatic logic is_ordered(acb_msg_t req);
    return (req.opcode == OP_FENCE) || ((req.opcode == OP_WR_DEVICE) && req.ordered);
  endfunction

  // messages the port makes itself
  function automatic acb_msg_t expect_retry(acb_msg_t req, logic [SOCKET_W-1:0] home, logic ordered);
    acb_msg_t msg;
    msg            = '0;
    msg.opcode     = OP_RETRY;
    msg.ordered    = ordered;
    msg.dst_socket = home;
    msg.agent      = req.agent;
    msg.txn        = req.txn;
    msg.addr       = req.addr;
    if (is_ordered(req)) begin
      msg.ord_src = req.ord_src;
      msg.ord_seq = req.ord_seq;
    end
    return msg;
  endfunction

  function automatic acb_msg_t expect_error_comp(acb_msg_t req);
    acb_msg_t msg;
    msg        = '0;
    msg.opcode = OP_COMP;
    msg.resp   = RESP_ERR;
    msg.agent  = req.agent;
    msg.txn    = req.txn;
    if (is_ordered(req)) begin
      msg.ordered = 1'b1;
      msg.ord_src = req.ord_src;
      msg.ord_seq = req.ord_seq;
    end
    return msg;
  endfunction

  function automatic acb_msg_t expect_credit_grant(int p, int s, logic [AGENT_W-1:0] agent);
    acb_msg_t msg;
    msg            = '0;
    msg.opcode     = OP_CREDIT_GRANT;
    msg.agent      = agent;
    msg.dst_socket = peer_socket(p);
    msg.txn        = TXN_W'({UNIT_HT, SLICE_W'(s), TXN_INDEX_W'(0)});
    return msg;
  endfunction

  // An order grant or a released COMP is checked for its form here, its values by the cases.
  function automatic acb_msg_t order_form(acb_msg_t seen);
    acb_msg_t msg;
    msg            = '0;
    msg.opcode     = seen.opcode;
    msg.ordered    = 1'b1;
    msg.agent      = seen.agent;
    msg.txn        = seen.txn;
    msg.ord_src    = seen.ord_src;
    msg.ord_seq    = seen.ord_seq;
    if (seen.opcode == OP_COMP) begin
      msg.resp = seen.resp;
      msg.rtxn = seen.rtxn;
    end else begin
      msg.dst_socket = seen.dst_socket;
    end
    return msg;
  endfunction

  int unsigned answers_checked;
  int unsigned answers_wrong;
  int unsigned device_answers;
  int unsigned granted_answers;

  function automatic void check_answer(acb_msg_t seen, acb_msg_t expected, acb_msg_t req);
    answers_checked++;
    if (req.device) device_answers++;
    if (req.granted) granted_answers++;
    if (seen !== expected) begin
      answers_wrong++;
      if (answers_wrong <= 4 || req.device || req.granted) begin
        fail($sformatf("%s for txn %0d: %h, expected %h (device %0b granted %0b src %0d dst %0d addr %h)",
                       seen.opcode.name(), seen.txn, seen, expected, seen.device, seen.granted,
                       seen.src_socket, seen.dst_socket, seen.addr));
      end else begin
        errors++;
      end
    end
  endfunction

  // request scoreboard, keyed by txn
  acb_msg_t                     pending_req       [int];
  logic        [  SOCKET_W-1:0] pending_home      [int];
  logic                         pending_error     [int];
  int unsigned                  pending_lane      [int];
  acb_msg_t                     retried           [        NP] [NUM_SLICES] [NP] [$];
  acb_msg_t                     resend            [         $];
  acb_msg_t                     lane_queue        [        NP] [ $];
  int unsigned                  next_txn;
  int unsigned                  requests_sent;
  int unsigned                  forwarded;
  int unsigned                  retries;
  int unsigned                  grants;
  int unsigned                  route_errors;
  int unsigned                  route_arrivals;
  int unsigned                  granted_forwarded;
  int unsigned                  lane_request_count[        NP];

  // rt model
  int                           rt_held           [NUM_SLICES] [NP];
  int                           rt_free_at        [NUM_SLICES] [NP]  [$];
  int                           rt_peak           [NUM_SLICES] [NP];
  logic                         rt_hold_long;
  logic                         rt_hold_all;
  logic                         rt_release;

  // retry and grant rate
  logic                         fast_credit;
  logic                         rate_on;
  int unsigned                  rate_retries;
  int unsigned                  rate_first_retry;
  int unsigned                  rate_last_retry;
  int unsigned                  rate_grants;
  int unsigned                  rate_first_grant;
  int unsigned                  rate_last_grant;

  // retries past the record queue
  logic                         spill_seen        [NP] [NUM_SLICES];
  int unsigned                  spilled_grants;

  // Records are kept in the order the admission checks answered them, lane 0 first in a cycle.
  int unsigned                  retry_order       [int];
  int unsigned                  retry_count;

  always @(posedge clk) begin
    for (int l = 0; l < NP; l++) begin
      if (rst_n && (u_odp.retry[l] || u_odp.ord_entry_retry_lane[l])) begin
        retry_order[int'(u_odp.check_msg[l].txn)] = retry_count++;
      end
    end
  end

  // lane routing errors among a stream of ordered ones
  logic                         stream_on;
  int unsigned                  stream_arrival    [int];
  int unsigned                  stream_entry      [int];
  int unsigned                  stream_ord_errors;
  int unsigned                  stream_ord_last;

  always @(negedge clk) begin
    if (rst_n && stream_on) begin
      if (u_odp.ord_err_now) begin
        stream_ord_errors++;
        stream_ord_last = cycle;
      end
      for (int l = 0; l < NP; l++) begin
        int txn;
        txn = int'(u_odp.check_msg[l].txn);
        if (u_odp.check_valid[l] && !u_odp.check_ordered[l] && !stream_arrival.exists(txn)) begin
          stream_arrival[txn] = cycle;
        end
        if (u_odp.local_push[l] && !u_odp.check_ordered[l]
            && (u_odp.local_msg[l].opcode == OP_COMP)) begin
          stream_entry[txn] = cycle;
        end
      end
    end
  end

  // lane 0 held by an ordered write behind a pending predecessor
  logic                         hold_on;
  logic        [ORD_SRC_W-1:0]  hold_src;
  logic                         hold_seen;
  logic                         hold_left;
  int unsigned                  hold_arrival;
  int unsigned                  hold_cycles;
  // resends after an order grant, which are not counted with the credit grants
  int unsigned                  ord_regrants;

  always @(negedge clk) begin
    if (rst_n && hold_on && !hold_left && u_odp.check_valid[0] && u_odp.check_ordered[0]
        && (u_odp.check_msg[0].ord_src == hold_src) && (u_odp.check_msg[0].ord_seq == 8'd1)) begin
      if (!hold_seen) begin
        hold_seen    = 1'b1;
        hold_arrival = cycle;
      end
      if (u_odp.advance[0]) begin
        hold_left   = 1'b1;
        hold_cycles = cycle - hold_arrival;
      end
    end
  end

  // retries and grants per home and slice
  int unsigned                  retried_class     [NP] [NUM_SLICES];
  int unsigned                  granted_class     [NP] [NUM_SLICES];

  // ordered writes of one source, run by hand
  acb_msg_t                     ord_waiting       [int];
  int unsigned                  ord_slots         [         $];
  acb_msg_t                     ord_comps         [         $];
  acb_msg_t                     ord_wr_gos        [         $];
  int unsigned                  ord_cd_txns       [         $];
  acb_msg_t                     ord_comp_out      [         $];
  acb_msg_t                     ord_grants        [         $];
  int unsigned                  ord_entry_retries;

  // die side credits
  int                           die_credit        [         4] [NP];
  int                           odp_credit        [         4] [NP];
  int                           odp_return_wait   [         4] [NP]  [$];
  int unsigned                  advertise_left    [         4] [NP];
  int unsigned                  lane_out_count    [         4] [NP];

  // snoops, responses and beats into the odp
  int unsigned                  rsp_in_lane       [int];
  logic                         rsp_in_done       [int];
  int                           rsp_in_open       [NP] [$];
  int unsigned                  rsp_in_sent;
  int unsigned                  rsp_in_seen;
  logic                         rsp_in_burst;
  int unsigned                  rsp_out_total;
  logic                         rsp_out_burst;
  acb_msg_t                     snp_expected      [int];
  int unsigned                  snp_sent;
  logic        [NUM_SLICES-1:0] snp_ready_next;
  int unsigned                  snp_seen;
  int unsigned                  side_sent;

  // outbound sources
  int unsigned                  out_expected      [         4] [int];
  int unsigned                  out_next_id;
  int unsigned                  out_sent;
  int unsigned                  out_seen;
  logic                         traffic_on;
  int unsigned                  request_limit;
  logic                         side_on;

  function automatic acb_msg_t make_request();
    acb_msg_t                 msg;
    int unsigned              kind;
    logic        [PAGE_W-1:0] page;
    int unsigned              pick;
    msg  = '0;
    kind = $urandom % 100;
    pick = $urandom % 8;
    unique case (pick)
      0: msg.opcode = OP_RD_SHARED;
      1: msg.opcode = OP_RD_UNIQUE;
      2: msg.opcode = OP_CLEAN_UNIQUE;
      3: msg.opcode = OP_RD_DEVICE;
      4: msg.opcode = OP_WR_DEVICE;
      5: msg.opcode = OP_WB_DIRTY;
      6: msg.opcode = OP_WB_CLEAN;
      default: msg.opcode = OP_RD_SHARED;
    endcase
    if (kind < 3) begin
      msg.opcode  = OP_FENCE;
      msg.ord_seq = 8'd128;
    end else if (kind < 6) begin
      msg.opcode  = OP_WR_DEVICE;
      msg.ordered = 1'b1;
      msg.ord_seq = 8'd128;
    end else if (kind < 8 && msg.opcode != OP_WR_DEVICE) begin
      msg.ordered = 1'b1;
    end
    pick = $urandom % 5;
    unique case (pick)
      0: page = PAGE_W'(34'h1000 + 34'($urandom % 4096));
      1: page = PAGE_W'(34'h2000 + 34'($urandom % 512));
      2: page = PAGE_W'(34'h0800 + 34'($urandom % 256));
      3: page = {2'b11, 32'($urandom)};
      default: page = PAGE_W'({$urandom, $urandom});
    endcase
    if (msg.opcode inside {OP_RD_DEVICE, OP_WR_DEVICE} && ($urandom % 3 != 0)) begin
      page = PAGE_W'(34'h2000 + 34'($urandom % 256));
    end
    msg.addr  = {page, 6'($urandom)};
    msg.agent = AGENT_W'($urandom);
    return msg;
  endfunction

  // a read homed at socket 3, 0 or 2 (peer 1, 2 or 0)
  function automatic acb_msg_t make_read(int p, int slice = -1);
    acb_msg_t              msg;
    logic     [PAGE_W-1:0] page;
    msg = '0;
    msg.opcode = OP_RD_SHARED;
    unique case (p)
      0: page = PAGE_W'(34'h3_0000_0000 + 34'($urandom % 4096));
      1: page = PAGE_W'(34'h3000 + 34'($urandom % 4096));
      default: page = PAGE_W'(34'h1000 + 34'($urandom % 4096));
    endcase
    msg.addr  = {page, 6'($urandom)};
    msg.agent = AGENT_W'($urandom);
    if (slice >= 0) begin
      msg.addr[SLICE_W-1:0] = msg.addr[SLICE_W-1:0] ^ slice_of(msg.addr) ^ SLICE_W'(slice);
    end
    return msg;
  endfunction

  task automatic queue_reads(int per_lane, int home = -1, int slice = -1);
    for (int k = 0; k < per_lane; k++) begin
      for (int l = 0; l < NP; l++) begin
        lane_queue[l].push_back(make_read((home < 0) ? (k + l) % NP : home, slice));
        requests_sent++;
      end
    end
  endtask

  function automatic int unsigned class_records(int p, int s);
    int unsigned count;
    count = 0;
    for (int l = 0; l < NP; l++) begin
      count += retried[p][s][l].size();
    end
    return count;
  endfunction

  function automatic int unsigned waiting_records(int p);
    int unsigned count;
    count = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      count += class_records(p, s);
    end
    return count;
  endfunction

  // the caching domain keeps a bounded number of requests open
  function automatic int unsigned outstanding();
    int unsigned count;
    count = pending_req.size() + resend.size();
    for (int l = 0; l < NP; l++) begin
      count += lane_queue[l].size();
      for (int p = 0; p < NP; p++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          count += retried[p][s][l].size();
        end
      end
    end
    return count;
  endfunction

  // resends kept off lanes that hold reads at admission
  logic resend_lane_zero;

  // die request driver
  always @(negedge clk) begin
    if (!rst_n) begin
      die_req_valid_in <= '0;
    end else begin
      // resends first, at most one per lane
      for (int l = 0; l < NP; l++) begin
        if (resend.size() != 0 && $urandom % 2 == 0 && (l == 0 || !resend_lane_zero)) begin
          lane_queue[l].push_back(resend.pop_front());
        end
      end
      for (int l = 0; l < NP; l++) begin
        if (traffic_on && requests_sent < request_limit && lane_queue[l].size() == 0
            && outstanding() < CD_OUTSTANDING
            && ($urandom % 4 != 0)) begin
          lane_queue[l].push_back(make_request());
          requests_sent++;
        end
      end
      die_req_valid_in <= '0;
      for (int l = 0; l < NP; l++) begin
        if (lane_queue[l].size() != 0 && die_credit[CH_REQ][l] > 0) begin
          acb_msg_t msg;
          logic [SOCKET_W-1:0] home;
          logic error;
          msg = lane_queue[l].pop_front();
          next_txn++;
          msg.txn = TXN_W'(next_txn);
          expect_route(msg, home, error);
          pending_req[int'(msg.txn)]   = msg;
          pending_home[int'(msg.txn)]  = home;
          pending_lane[int'(msg.txn)]  = l;
          pending_error[int'(msg.txn)] = error;
          die_credit[CH_REQ][l]--;
          die_req_valid_in[l] <= 1'b1;
          die_req_msg_in[l]   <= msg;
          lane_request_count[l]++;
        end
      end

      // a returned credit is usable from the next cycle
      for (int l = 0; l < NP; l++) begin
        if (die_req_credit_out[l]) begin
          die_credit[CH_REQ][l]++;
        end
      end
    end
  end

  // requester tracker model
  always @(negedge clk) begin
    if (!rst_n) begin
      rt_free_count <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (req_valid[s]) begin
          acb_msg_t msg;
          int       txn;
          int       p;
          msg = req_msg[s];
          txn = int'(msg.txn);
          idle_cycles = 0;
          if (ord_on && msg.ordered) begin
            ord_slots.push_back(int'(msg.txn));
            foreach (pending_req[t]) begin
              if (pending_req[t].ordered && pending_req[t].addr == msg.addr) begin
                txn = t;
              end
            end
            ord_cd_txns.push_back(txn);
          end
          if (!pending_req.exists(txn)) begin
            fail($sformatf("rt %0d: unknown txn %0d", s, txn));
          end else begin
            p = peer_index(pending_home[txn]);
            if (pending_error[txn]) begin
              fail($sformatf("rt %0d: txn %0d should have ended with an error", s, txn));
            end
            if (slice_of(msg.addr) != SLICE_W'(s)) begin
              fail($sformatf("rt %0d: txn %0d belongs to slice %0d", s, txn, slice_of(msg.addr)));
            end
            if (msg.dst_socket != pending_home[txn] || msg.src_socket != OWN
                || int'(req_peer[s]) != p) begin
              fail($sformatf(
                   "rt %0d: txn %0d routed to %0d peer %0d, expected %0d",
                   s,
                   txn,
                   msg.dst_socket,
                   req_peer[s],
                   pending_home[txn]
                   ));
            end
            if (msg.addr != pending_req[txn].addr || msg.opcode != pending_req[txn].opcode
                || msg.agent != pending_req[txn].agent) begin
              fail($sformatf("rt %0d: txn %0d altered", s, txn));
            end
            if (msg.granted && ord_on && msg.ordered && ord_regrants != 0) begin
              ord_regrants--;
            end else if (msg.granted) begin
              granted_forwarded++;
            end
            pending_req.delete(txn);
            pending_home.delete(txn);
            pending_error.delete(txn);
            forwarded++;
            rt_held[s][p]++;
            if (rt_held[s][p] > rt_peak[s][p]) begin
              rt_peak[s][p] = rt_held[s][p];
            end
            if (rt_held[s][p] > int'(rt_quota[p].cap)) begin
              fail($sformatf(
                   "rt %0d: peer %0d holds %0d entries, cap %0d",
                   s,
                   p,
                   rt_held[s][p],
                   rt_quota[p].cap
                   ));
            end
            if (rt_hold_all) begin
              rt_free_at[s][p].push_back(32'h7fff_ffff);
            end else begin
              rt_free_at[s][p].push_back(
                  cycle + (rt_hold_long ? 40 + $urandom % 80 : 2 + $urandom % 10));
            end
          end
        end
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int p = 0; p < NP; p++) begin
          int count;
          int kept  [$];
          count = 0;
          kept.delete();
          for (int i = 0; i < rt_free_at[s][p].size(); i++) begin
            if ((rt_release || rt_free_at[s][p][i] <= int'(cycle)) && count < 3) begin
              count++;
            end else begin
              kept.push_back(rt_free_at[s][p][i]);
            end
          end
          rt_free_at[s][p] = kept;
          rt_held[s][p] -= count;
          rt_free_count[s][p] <= 2'(count);
        end
      end
    end
  end

  // die receiver: credits out, responses back
  always @(negedge clk) begin
    if (!rst_n) begin
      die_req_credit_in <= '0;
      die_snp_credit_in <= '0;
      die_rsp_credit_in <= '0;
      die_dat_credit_in <= '0;
      for (int c = 0; c < 4; c++) begin
        for (int l = 0; l < NP; l++) begin
          advertise_left[c][l] = DIE_ADVERTISED;
        end
      end
    end else begin
      int unsigned sent [4][NP];
      int unsigned credit [4][NP];
      logic [NP-1:0][DIE_RSP_CREDIT_W-1:0] rsp_credit;
      for (int l = 0; l < NP; l++) begin
        sent[CH_REQ][l] = die_req_valid_out[l];
        sent[CH_SNP][l] = die_snp_valid_out[l];
        sent[CH_RSP][l] = die_rsp_valid_out[l][0] + die_rsp_valid_out[l][1];
        sent[CH_DAT][l] = die_dat_valid_out[l];
        rsp_out_total += sent[CH_RSP][l];
        if (die_rsp_valid_out[l][1] && !die_rsp_valid_out[l][0]) begin
          fail($sformatf("lane %0d: response slot 1 used without slot 0", l));
        end
      end
      for (int c = 0; c < 4; c++) begin
        // a response lane carries and returns up to two credits per cycle
        int unsigned most;
        most = (c == CH_RSP) ? DIE_RSP_SLOTS : 1;
        for (int l = 0; l < NP; l++) begin
          credit[c][l] = 0;
          if (sent[c][l] > odp_credit[c][l]) begin
            fail($sformatf("channel %0d lane %0d: %0d sent with %0d credits", c, l, sent[c][l],
                           odp_credit[c][l]));
          end
          odp_credit[c][l] -= sent[c][l];
          lane_out_count[c][l] += sent[c][l];
          for (int k = 0; k < sent[c][l]; k++) begin
            odp_return_wait[c][l].push_back(cycle + (fast_credit ? 0 : $urandom % 6));
          end
          while (credit[c][l] < most) begin
            if (ready && advertise_left[c][l] != 0) begin
              advertise_left[c][l]--;
            end else if (odp_return_wait[c][l].size() != 0 && odp_return_wait[c][l][0] <= cycle) begin
              void'(odp_return_wait[c][l].pop_front());
            end else begin
              break;
            end
            credit[c][l]++;
          end
          odp_credit[c][l] += credit[c][l];
        end
      end
      for (int l = 0; l < NP; l++) begin
        die_req_credit_in[l] <= credit[CH_REQ][l][0];
        die_snp_credit_in[l] <= credit[CH_SNP][l][0];
        die_dat_credit_in[l] <= credit[CH_DAT][l][0];
        rsp_credit[l]        = DIE_RSP_CREDIT_W'(credit[CH_RSP][l]);
      end
      die_rsp_credit_in <= rsp_credit;
    end
  end

  // each routing error counts once and names the first request that failed the check in its cycle
  always @(negedge clk) begin
    if (rst_n) begin
      route_arrivals += int'(route_err_new);
    end
    if (rst_n && route_err_new != '0) begin
      int txn;
      txn = int'(route_err_txn);
      if (!pending_req.exists(txn) || !pending_error[txn]) begin
        fail($sformatf("routing error names txn %0d, which did not fail the check", txn));
      end else if (route_err_addr != pending_req[txn].addr || route_err_agent != pending_req[txn].agent) begin
        fail($sformatf("routing error of txn %0d names address %h agent %0d", txn, route_err_addr,
                       route_err_agent));
      end
    end
  end

  // outbound checks
  always @(negedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < NP; l++) begin
        if (die_req_valid_out[l]) begin
          check_out(CH_REQ, int'(die_req_msg_out[l].rsvd));
        end
        if (die_snp_valid_out[l]) begin
          check_out(CH_SNP, int'(die_snp_msg_out[l].rsvd));
        end
        if (die_dat_valid_out[l]) begin
          check_out(CH_DAT, int'(die_dat_beat_out[l].data[31:0]));
        end
        for (int k = 0; k < DIE_RSP_SLOTS; k++) begin
        if (die_rsp_valid_out[l][k]) begin
          acb_msg_t msg;
          msg = die_rsp_msg_out[l][k];
          if (msg.opcode != OP_ACK) begin
            idle_cycles = 0;
          end
          unique case (msg.opcode)
            OP_ACK:  check_out(CH_RSP, int'(msg.rsvd));
            OP_COMP: begin
              int txn;
              txn = int'(msg.txn);
              if (ord_on && msg.ordered && !(pending_req.exists(txn) && pending_error[txn])) begin
                ord_comps.push_back(msg);
                check_answer(msg, order_form(msg), '0);
              end else if (msg.resp != RESP_ERR || !pending_req.exists(txn) || !pending_error[txn]) begin
                fail($sformatf("unexpected COMP for txn %0d", txn));
              end else if (msg.agent != pending_req[txn].agent) begin
                fail($sformatf("COMP for txn %0d: agent not echoed", txn));
              end else begin
                check_answer(msg, expect_error_comp(pending_req[txn]), pending_req[txn]);
                pending_req.delete(txn);
                pending_home.delete(txn);
                pending_error.delete(txn);
                route_errors++;
              end
            end
            OP_RETRY: begin
              int txn;
              txn = int'(msg.txn);
              if (!pending_req.exists(txn) || pending_error[txn]) begin
                fail($sformatf("unexpected RETRY for txn %0d", txn));
              end else if (ord_on && msg.ordered) begin
                if ((pending_req[txn].opcode == OP_WR_DEVICE) && (msg.dst_socket != pending_home[txn])) begin
                  fail($sformatf("order retry of write txn %0d names socket %0d, expected its home %0d",
                                 txn, msg.dst_socket, pending_home[txn]));
                end
                if ((pending_req[txn].opcode == OP_FENCE) && (msg.dst_socket != OWN)) begin
                  fail($sformatf("order retry of FENCE txn %0d names socket %0d", txn, msg.dst_socket));
                end
                check_answer(msg, expect_retry(pending_req[txn], (pending_req[txn].opcode == OP_FENCE) ? OWN
                                               : pending_home[txn], 1'b1), pending_req[txn]);
                ord_waiting[int'(msg.ord_seq)] = pending_req[txn];
                pending_req.delete(txn);
                pending_home.delete(txn);
                pending_error.delete(txn);
              end else if (pending_req[txn].granted && !(ord_on && pending_req[txn].ordered)) begin
                fail($sformatf("granted txn %0d was retried", txn));
              end else if (msg.agent != pending_req[txn].agent) begin
                fail($sformatf("RETRY for txn %0d: agent not echoed", txn));
              end else begin
                check_answer(msg, expect_retry(pending_req[txn], pending_home[txn], 1'b0), pending_req[txn]);
                if (pending_req[txn].ordered) begin
                  ord_entry_retries++;
                end
                begin
                  int p;
                  int s;
                  p = peer_index(pending_home[txn]);
                  s = int'(slice_of(pending_req[txn].addr));
                  retried[p][s][pending_lane[txn]].push_back(pending_req[txn]);
                  retried_class[p][s]++;
                  if (class_records(p, s) > RETRY_RECORDS) begin
                    spill_seen[p][s] = 1'b1;
                  end
                end
                pending_req.delete(txn);
                pending_home.delete(txn);
                pending_error.delete(txn);
                retries++;
                if (rate_on) begin
                  if (rate_retries == 0) begin
                    rate_first_retry = cycle;
                  end
                  rate_retries++;
                  rate_last_retry = cycle;
                end
              end
            end
            OP_CREDIT_GRANT: begin
              int p;
              int s;
              int taken;
              int position;
              int oldest;
              if (ord_on && msg.ordered) begin
                ord_grants.push_back(msg);
                check_answer(msg, order_form(msg), '0);
              end else begin
                p = peer_index(msg.dst_socket);
                s = int'(txn_unpack(msg.txn).slice);
                // the oldest record of the class: lanes keep their order, lanes of one cycle merge
                taken  = -1;
                oldest = -1;
                for (int r = 0; r < NP; r++) begin
                  if (retried[p][s][r].size() != 0
                      && (oldest < 0 || retry_order[int'(retried[p][s][r][0].txn)]
                                        < retry_order[int'(retried[p][s][oldest][0].txn)])) begin
                    oldest = r;
                  end
                end
                if (oldest >= 0 && retried[p][s][oldest][0].agent == msg.agent) begin
                  taken = oldest;
                end
                // past the record queue, requesters are served in turn by agent
                position = 0;
                if (taken < 0 && spill_seen[p][s]) begin
                  for (int r = 0; r < NP; r++) begin
                    for (int i = 0; i < retried[p][s][r].size(); i++) begin
                      if (taken < 0 && retried[p][s][r][i].agent == msg.agent) begin
                        taken    = r;
                        position = i;
                      end
                    end
                  end
                  if (taken >= 0) begin
                    spilled_grants++;
                  end
                end
                if (msg.dst_socket == OWN || taken < 0) begin
                  fail($sformatf(
                       "CREDIT_GRANT toward %0d for agent %0d slice %0d matches no oldest record",
                       msg.dst_socket,
                       msg.agent,
                       txn_unpack(msg.txn).slice
                       ));
                end else begin
                  acb_msg_t again;
                  again = retried[p][s][taken][position];
                  check_answer(msg, expect_credit_grant(p, s, again.agent), again);
                  retried[p][s][taken].delete(position);
                  granted_class[p][s]++;
                  again.granted = 1'b1;
                  resend.push_back(again);
                  grants++;
                  if (rate_on) begin
                    if (rate_grants == 0) begin
                      rate_first_grant = cycle;
                    end
                    rate_grants++;
                    rate_last_grant = cycle;
                  end
                end
              end
            end
            OP_WR_GO: begin
              if (ord_on && msg.ordered) begin
                ord_wr_gos.push_back(msg);
              end else begin
                fail($sformatf("unexpected WR_GO for txn %0d", msg.txn));
              end
            end
            default: fail($sformatf("unexpected response opcode %0d", msg.opcode));
          endcase
        end
        end
      end
    end
  end

  function automatic void check_out(channel_e channel, int id);
    if (!out_expected[channel].exists(id)) begin
      fail($sformatf("channel %0d: unexpected or repeated id %0d", channel, id));
    end else begin
      out_expected[channel].delete(id);
      out_seen++;
    end
  endfunction

  // Ready depends on the valids driven at the falling edge, so the handshake is
  // sampled shortly before the rising edge.
  logic [REQ_SRC-1:0] out_req_fire;
  logic [SNP_SRC-1:0] out_snp_fire;
  logic [RSP_SRC-1:0] out_rsp_fire;
  logic [DAT_SRC-1:0] out_dat_fire;

  always @(negedge clk) begin
    #2;
    out_req_fire = out_req_valid & out_req_ready;
    out_snp_fire = out_snp_valid & out_snp_ready;
    out_rsp_fire = out_rsp_valid & out_rsp_ready;
    out_dat_fire = out_dat_valid & out_dat_ready;
  end

  // outbound sources
  always @(negedge clk) begin
    if (!rst_n) begin
      out_req_valid <= '0;
      out_snp_valid <= '0;
      out_rsp_valid <= '0;
      out_dat_valid <= '0;
    end else begin
      logic [REQ_SRC-1:0] req_valid_next;
      logic [SNP_SRC-1:0] snp_valid_next;
      logic [RSP_SRC-1:0] rsp_valid_next;
      logic [DAT_SRC-1:0] dat_valid_next;
      req_valid_next = out_req_valid & ~out_req_fire;
      snp_valid_next = out_snp_valid & ~out_snp_fire;
      rsp_valid_next = out_rsp_valid & ~out_rsp_fire;
      dat_valid_next = out_dat_valid & ~out_dat_fire;
      for (int i = 0; i < REQ_SRC; i++) begin
        if (side_on && !req_valid_next[i] && $urandom % 2 == 0) begin
          acb_msg_t msg;
          msg = '0;
          msg.opcode = OP_RD_SHARED;
          msg.rsvd = MSG_RSVD_W'(++out_next_id);
          out_expected[CH_REQ][int'(msg.rsvd)] = 1;
          req_valid_next[i] = 1'b1;
          out_req_msg[i] <= msg;
        end
      end
      for (int i = 0; i < SNP_SRC; i++) begin
        if (side_on && !snp_valid_next[i] && $urandom % 2 == 0) begin
          acb_msg_t msg;
          msg = '0;
          msg.opcode = OP_SNP_SHARED;
          msg.rsvd = MSG_RSVD_W'(++out_next_id);
          out_expected[CH_SNP][int'(msg.rsvd)] = 1;
          snp_valid_next[i] = 1'b1;
          out_snp_msg[i] <= msg;
        end
      end
      if (!rsp_valid_next[0] && ord_comp_out.size() != 0) begin
        rsp_valid_next[0] = 1'b1;
        out_rsp_msg[0] <= ord_comp_out.pop_front();
      end
      for (int i = 0; i < RSP_SRC; i++) begin
        if (!rsp_valid_next[i] && (rsp_out_burst || (side_on && $urandom % 2 == 0))) begin
          acb_msg_t msg;
          msg = '0;
          msg.opcode = OP_ACK;
          msg.rsvd = MSG_RSVD_W'(++out_next_id);
          out_expected[CH_RSP][int'(msg.rsvd)] = 1;
          rsp_valid_next[i] = 1'b1;
          out_rsp_msg[i] <= msg;
        end
      end
      for (int i = 0; i < DAT_SRC; i++) begin
        if (side_on && !dat_valid_next[i] && $urandom % 2 == 0) begin
          acb_beat_t beat;
          beat = '0;
          beat.data[31:0] = ++out_next_id;
          out_expected[CH_DAT][int'(beat.data[31:0])] = 1;
          dat_valid_next[i] = 1'b1;
          out_dat_beat[i] <= beat;
        end
      end
      out_req_valid <= req_valid_next;
      out_snp_valid <= snp_valid_next;
      out_rsp_valid <= rsp_valid_next;
      out_dat_valid <= dat_valid_next;
    end
  end

  // Line-buffer banks of the slices, slow in alternate phases as under bank contention. A lane's
  // head beat is offered to the slice and side its txn names and is written when that bank is free.
  logic      [NUM_SLICES-1:0][NP-1:0][1:0] dat_written;
  acb_beat_t                               dat_sent         [NP][$];
  int                                      staged_max;
  int unsigned                             bank_phase;
  int unsigned                             dat_seen;

  function automatic int side_of(logic [TXN_W-1:0] txn);
    acb_unit_e unit;
    unit = txn_unpack(txn).unit;
    return ((unit == UNIT_HT) || (unit == UNIT_SNP)) ? 0 : 1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      dat_written <= '0;
      staged_max  = 0;
      bank_phase  = 0;
      dat_seen    = 0;
    end else begin
      logic [NUM_SLICES-1:0][NP-1:0][1:0] written;
      bank_phase++;
      written = '0;
      for (int l = 0; l < NP; l++) begin
        logic [NUM_SLICES-1:0] dat_at;
        for (int s = 0; s < NUM_SLICES; s++) begin
          dat_at[s] = dat_valid[s][l];
        end
        if (dat_sent[l].size() > staged_max) begin
          staged_max = dat_sent[l].size();
        end
        if (dat_sent[l].size() > ODP_CREDITS_DAT) begin
          fail($sformatf("lane %0d: %0d beats staged", l, dat_sent[l].size()));
        end
        if (dat_at == '0) begin
          continue;
        end
        if (dat_sent[l].size() == 0) begin
          fail($sformatf("lane %0d: beat out of nowhere", l));
        end else if (dat_at != (NUM_SLICES'(1) << txn_unpack(dat_sent[l][0].tag.txn).slice)
                     || dat_beat[l] != dat_sent[l][0]) begin
          fail($sformatf("lane %0d: head beat not offered to the slice of its txn", l));
        end else if (((bank_phase / 300) % 2 == 0) ? ($urandom % 3 == 0) : ($urandom % 40 == 0)) begin
          written[txn_unpack(dat_sent[l][0].tag.txn).slice][l][side_of(dat_sent[l][0].tag.txn)] = 1'b1;
          void'(dat_sent[l].pop_front());
          dat_seen++;
        end
      end
      dat_written <= written;
    end
  end

  // snoops, responses and beats from the die
  always @(negedge clk) begin
    if (!rst_n) begin
      die_snp_valid_in <= '0;
      die_rsp_valid_in <= '0;
      die_dat_valid_in <= '0;
      snp_ready        <= '0;
    end else begin

      // engine side
      snp_ready_next = NUM_SLICES'($urandom);
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (snp_valid[s] && snp_ready_next[s]) begin
          int txn;
          txn = int'(snp_msg[s].txn);
          if (!snp_expected.exists(txn)) begin
            fail($sformatf("snoop %0d unexpected at slice %0d", txn, s));
          end else if (slice_of(snp_msg[s].addr) != SLICE_W'(s)) begin
            fail($sformatf("snoop %0d at the wrong slice", txn));
          end else begin
            snp_expected.delete(txn);
            snp_seen++;
          end
        end
      end
      snp_ready <= snp_ready_next;

      // every response reaches the slice of its txn once, and a lane's responses keep their order
      begin
        int unsigned arrived[NP];
        for (int l = 0; l < NP; l++) begin
          arrived[l] = 0;
        end
        for (int s = 0; s < NUM_SLICES; s++) begin
          for (int port = 0; port < NP; port++) begin
            if (rsp_valid[s][port]) begin
              int id;
              id = int'(rsp_msg[s][port].rsvd);
              if (!rsp_in_lane.exists(id)) begin
                fail($sformatf("slice %0d port %0d: response %0d out of nowhere or repeated", s, port, id));
              end else begin
                if (txn_unpack(rsp_msg[s][port].txn).slice != SLICE_W'(s)) begin
                  fail($sformatf("response %0d reached slice %0d, not the slice of its txn", id, s));
                end
                rsp_in_done[id] = 1'b1;
                arrived[rsp_in_lane[id]]++;
                rsp_in_lane.delete(id);
                rsp_in_seen++;
              end
            end
          end
        end
        for (int l = 0; l < NP; l++) begin
          for (int k = 0; k < arrived[l]; k++) begin
            if (rsp_in_open[l].size() == 0 || !rsp_in_done.exists(rsp_in_open[l][0])) begin
              fail($sformatf("lane %0d: a response overtook an older one of its lane", l));
              break;
            end
            rsp_in_done.delete(rsp_in_open[l].pop_front());
          end
        end
      end

      die_snp_valid_in <= '0;
      die_rsp_valid_in <= '0;
      die_dat_valid_in <= '0;
      for (int l = 0; l < NP; l++) begin
        if (side_on && side_sent < SIDE_MESSAGES && die_credit[CH_SNP][l] > 0 && $urandom % 2 == 0) begin
          acb_msg_t msg;
          msg = '0;
          msg.opcode = OP_SNP_UNIQUE;
          msg.addr   = 40'($urandom) ^ (40'($urandom) << 20);
          msg.txn    = TXN_W'(++snp_sent);
          snp_expected[int'(msg.txn)] = msg;
          die_credit[CH_SNP][l]--;
          die_snp_valid_in[l] <= 1'b1;
          die_snp_msg_in[l]   <= msg;
          side_sent++;
        end
        // the slots are used in any combination
        for (int k = 0; k < DIE_RSP_SLOTS; k++) begin
          if ((side_on || rsp_in_burst) && die_credit[CH_RSP][l] > 0
              && (rsp_in_burst || $urandom % 4 != 0)) begin
            acb_msg_t msg;
            msg = '0;
            msg.opcode = OP_ACK;
            msg.txn    = TXN_W'($urandom);
            msg.rsvd   = MSG_RSVD_W'(++rsp_in_sent);
            rsp_in_lane[int'(msg.rsvd)] = l;
            rsp_in_open[l].push_back(int'(msg.rsvd));
            die_credit[CH_RSP][l]--;
            die_rsp_valid_in[l][k] <= 1'b1;
            die_rsp_msg_in[l][k]   <= msg;
          end
        end
        if (side_on && die_credit[CH_DAT][l] > 0 && $urandom % 4 != 0) begin
          acb_beat_t beat;
          beat = '0;
          beat.tag.txn = TXN_W'($urandom);
          beat.data[31:0] = $urandom;
          die_credit[CH_DAT][l]--;
          die_dat_valid_in[l] <= 1'b1;
          die_dat_beat_in[l]  <= beat;
          dat_sent[l].push_back(beat);
        end
      end

      for (int l = 0; l < NP; l++) begin
        if (die_snp_credit_out[l]) die_credit[CH_SNP][l]++;
        if (die_rsp_credit_out[l] > DIE_RSP_SLOTS) begin
          fail($sformatf("lane %0d: %0d response credits returned in one cycle", l, die_rsp_credit_out[l]));
        end
        die_credit[CH_RSP][l] += int'(die_rsp_credit_out[l]);
        if (die_dat_credit_out[l]) die_credit[CH_DAT][l]++;
      end
    end
  end

  // reset values
  task automatic check_reset_values();
    logic [31:0] config_value;
    config_value = {
      3'($clog2(SF_WAYS) - 2),
      5'($clog2(SF_ENTRIES)),
      2'b0,
      6'(RT_DEPTH / 32),
      2'b0,
      6'(HT_DEPTH / 32),
      2'b0,
      OWN,
      1'b0,
      3'(NUM_SOCKETS)
    };
    apb_check(12'h000, 32'h0ACB_0001);
    apb_check(12'h004, config_value);
    apb_check(12'h008, 32'h1);
    apb_check(12'h00C, 32'h0);
    apb_check(12'h010, 32'h0);
    begin
      logic [31:0] intlv;
      for (int i = 0; i < ROUTE_INTLV; i++) begin
        intlv[2*i+:2] = 2'(i % NUM_SOCKETS);
      end
      apb_check(12'h014, intlv);
    end
    for (int i = 0; i < ROUTE_RANGES; i++) begin
      for (int w = 0; w < 4; w++) begin
        apb_check(12'(32'h100 + 16 * i + 4 * w), 32'h0);
      end
    end
    for (int p = 0; p < NP; p++) begin
      apb_check(12'(32'h200 + 8 * p), {7'b0, 9'(HT_CAP), 7'b0, 9'(HT_FLOOR)});
      apb_check(12'(32'h204 + 8 * p), {7'b0, 9'(RT_CAP), 7'b0, 9'(RT_FLOOR)});
      apb_check(12'(32'h240 + 4 * p), 32'h1);
      apb_check(12'(32'h300 + 8 * p), 32'h0);
      apb_check(12'(32'h304 + 8 * p), 32'h0);
    end
    apb_check(12'h330, 32'h0);
  endtask

  // refused and partial writes
  task automatic check_write_rules();
    logic [31:0] quota_value;
    quota_value = {7'b0, 9'(RT_CAP), 7'b0, 9'(RT_FLOOR)};
    apb_write(12'h204, {7'b0, 9'(RT_LIMIT + 1), 7'b0, 9'd1}, 1'b1);
    apb_write(12'h204, {7'b0, 9'd2, 7'b0, 9'd3}, 1'b1);
    apb_write(12'h204, {7'b0, 9'(RT_LIMIT), 7'b0, 9'(RT_LIMIT - 2 * RT_FLOOR + 1)}, 1'b1);
    apb_check(12'h204, quota_value);
    apb_write(12'h200, {7'b0, 9'(HT_LIMIT + 1), 7'b0, 9'd1}, 1'b1);
    apb_check(12'h200, {7'b0, 9'(HT_CAP), 7'b0, 9'(HT_FLOOR)});
    apb_write(12'h208, {7'b0, 9'(HT_LIMIT), 7'b0, 9'd0}, 1'b0);
    apb_check(12'h208, {7'b0, 9'(HT_LIMIT), 7'b0, 9'd0});
    apb_write(12'h208, {7'b0, 9'(HT_CAP), 7'b0, 9'(HT_FLOOR)}, 1'b0);
    apb_write(12'h204, {7'b0, 9'(RT_LIMIT), 7'b0, 9'(RT_LIMIT - 2 * RT_FLOOR)}, 1'b0);
    apb_check(12'h204, {7'b0, 9'(RT_LIMIT), 7'b0, 9'(RT_LIMIT - 2 * RT_FLOOR)});
    apb_write(12'h204, quota_value, 1'b0);
    apb_write(12'h010, 32'd37, 1'b1);
    apb_check(12'h010, 32'h0);
    apb_write(12'h014, 32'h0000_0030, 1'b0);
    apb_write(12'h000, 32'h0, 1'b1);
    apb_write(12'h330, 32'h0, 1'b1);
    apb_write(12'h0F0, 32'h0, 1'b1);
    apb_write(12'h018, 32'h0, 1'b1);
    apb_write(12'h218, 32'h0, 1'b1);
    apb_write(12'h24C, 32'h0, 1'b1);
    apb_write(12'h102, 32'h0, 1'b1);
    apb_access(1'b0, 12'h800, '0, 4'h0);
    if (!read_error) begin
      fail("read of an unmapped offset without pslverr");
    end
    apb_access(1'b1, 12'h100, 32'hA5A5_A5A5, 4'b0101);
    apb_check(12'h100, 32'h00A5_00A5);
    apb_access(1'b1, 12'h100, 32'h0000_0000, 4'b1111);
    apb_write(12'h00C, 32'h1, 1'b0);
    apb_check(12'h008, 32'h3);
    apb_write(12'h248, 32'h7, 1'b0);
    apb_check(12'h248, 32'h7);
  endtask

  task automatic program_range(int index, logic [PAGE_W-1:0] base, logic [PAGE_W-1:0] limit,
                               logic [SOCKET_W-1:0] home, logic device);
    apb_write(12'(32'h100 + 16 * index), base[31:0], 1'b0);
    apb_write(12'(32'h104 + 16 * index), limit[31:0], 1'b0);
    apb_write(12'(32'h108 + 16 * index), {22'b0, limit[33:32], 6'b0, base[33:32]}, 1'b0);
    apb_write(12'(32'h10C + 16 * index), {26'b0, home, 2'b0, device, 1'b1}, 1'b0);
    ref_base[index]   = base;
    ref_limit[index]  = limit;
    ref_home[index]   = home;
    ref_device[index] = device;
    ref_valid[index]  = 1'b1;
  endtask

  task automatic program_routes();
    logic [31:0] intlv;
    program_range(0, 34'h1000, 34'h1FFF, 2'd2, 1'b0);
    program_range(1, 34'h2000, 34'h20FF, 2'd3, 1'b1);
    program_range(2, 34'h0800, 34'h08FF, OWN, 1'b0);
    program_range(3, 34'h0000, 34'h3FFF, 2'd0, 1'b0);
    program_range(5, 34'h3_0000_0000, 34'h3_FFFF_FFFF, 2'd3, 1'b0);
    for (int i = 0; i < ROUTE_INTLV; i++) begin
      ref_intlv[i]  = 2'((i * 7 + 2) % NUM_SOCKETS);
      intlv[2*i+:2] = ref_intlv[i];
    end
    apb_write(12'h014, intlv, 1'b0);
    apb_write(12'h010, 32'd5, 1'b0);
    ref_shift = 5;
    apb_check(12'h010, 32'd5);
    apb_check(12'h014, intlv);
  endtask

  // an ordered write of source 5 to the device range of socket 3 (peer 1)
  function automatic acb_msg_t make_ordered(int stamp, logic granted = 1'b0, int source = 5);
    acb_msg_t msg;
    msg         = '0;
    msg.opcode  = OP_WR_DEVICE;
    msg.ordered = 1'b1;
    msg.granted = granted;
    msg.ord_src = ORD_SRC_W'(source);
    msg.ord_seq = ORD_SEQ_W'(stamp);
    msg.addr    = {PAGE_W'(34'h2000 + 34'(stamp)), 6'd0};
    msg.agent   = AGENT_W'(7);
    return msg;
  endfunction

  task automatic wait_for(ref acb_msg_t queue[$], input int count, input string what);
    for (int k = 0; k < 200 && queue.size() < count; k++) begin
      @(negedge clk);
    end
    if (queue.size() < count) begin
      fail($sformatf("ordered writes: %s never came", what));
    end
  endtask

  // ordered write behind a predecessor that never leaves, at a home whose records never drain
  task automatic run_ordered();
    acb_msg_t grant;
    acb_msg_t comp;
    acb_msg_t wr_go;
    ord_on = 1'b1;
    lane_queue[0].push_back(make_ordered(1));
    lane_queue[0].push_back(make_ordered(0));
    requests_sent += 2;
    for (int k = 0; k < 200 && (ord_slots.size() == 0 || !ord_waiting.exists(1)); k++) begin
      @(negedge clk);
    end
    if (ord_slots.size() != 1 || !ord_waiting.exists(1)) begin
      fail("ordered writes: stamp 0 not accepted or stamp 1 not order-retried");
    end

    // entries of peer 1 held, later requests recorded
    rt_hold_all = 1'b1;
    queue_reads(RATE_FILL, 0);
    while (waiting_records(1) < NP * RATE_FILL / 2 && idle_cycles < 200) begin
      @(negedge clk);
    end
    repeat (40) @(negedge clk);
    if (ord_grants.size() != 0) begin
      fail("ordered writes: stamp 1 granted while stamp 0 was pending");
    end

    // stamp 0 ends with an error without entering the link
    comp         = '0;
    comp.opcode  = OP_COMP;
    comp.resp    = RESP_ERR;
    comp.ordered = 1'b1;
    comp.ord_src = ORD_SRC_W'(5);
    comp.txn     = TXN_W'(ord_slots[0]);
    ord_comp_out.push_back(comp);
    wait_for(ord_grants, 1, "order grant of stamp 1");
    if (ord_grants.size() != 0) begin
      grant = ord_grants.pop_front();
      if (int'(grant.ord_seq) != 1 || grant.dst_socket != 2'd3
          || u_odp.u_alloc.reserved_q[slice_of(make_ordered(1).addr)][1] != 0) begin
        fail("ordered writes: order grant of stamp 1 names the wrong write or took an entry");
      end
    end
    if (waiting_records(1) == 0) begin
      fail("ordered writes: the records of peer 1 drained");
    end
    resend.push_back(make_ordered(1, 1'b1));
    ord_waiting.delete(1);
    while (ord_entry_retries == 0 && idle_cycles < 200) begin
      @(negedge clk);
    end

    // entries freed, the records granted in order, the write last
    rt_release  = 1'b1;
    rt_hold_all = 1'b0;
    while (ord_slots.size() < 2 && idle_cycles < 400) begin
      @(negedge clk);
    end
    rt_release = 1'b0;
    if (ord_slots.size() == 2) begin
      wr_go         = '0;
      wr_go.opcode  = OP_WR_GO;
      wr_go.ordered = 1'b1;
      wr_go.txn     = TXN_W'(ord_slots[1]);
      wr_go.rtxn    = TXN_W'(77);
      ord_comp_out.push_back(wr_go);
      comp.resp = RESP_OK;
      comp.txn  = TXN_W'(ord_slots[1]);
      ord_comp_out.push_back(comp);
    end else begin
      fail("ordered writes: stamp 1 never accepted");
    end

    // the die sees the CD's txn, agent and stamp again
    wait_for(ord_wr_gos, 1, "WR_GO of stamp 1");
    if (ord_cd_txns.size() != 2) begin
      fail($sformatf("ordered writes: %0d writes accepted, expected 2", ord_cd_txns.size()));
    end else if (ord_wr_gos.size() == 1) begin
      wr_go = ord_wr_gos.pop_front();
      if (int'(wr_go.txn) != ord_cd_txns[1] || wr_go.agent != AGENT_W'(7)
          || wr_go.ord_src != ORD_SRC_W'(5) || wr_go.ord_seq != ORD_SEQ_W'(1)
          || wr_go.rtxn != TXN_W'(77)) begin
        fail($sformatf("ordered writes: WR_GO txn %0d agent %0d source %0d stamp %0d rtxn %0d",
                       wr_go.txn, wr_go.agent, wr_go.ord_src, wr_go.ord_seq, wr_go.rtxn));
      end
    end
    wait_for(ord_comps, 2, "completions of stamps 0 and 1");
    if (ord_comps.size() == 2 && (ord_comps[0].ord_seq != 0 || ord_comps[0].resp != RESP_ERR
                                  || ord_comps[1].ord_seq != 1 || ord_comps[1].resp != RESP_OK))
    begin
      fail("ordered writes: completions out of order or with the wrong response");
    end
    foreach (ord_comps[k]) begin
      if (ord_cd_txns.size() == 2 && (int'(ord_comps[k].txn) != ord_cd_txns[k]
                                       || ord_comps[k].agent != AGENT_W'(7))) begin
        fail($sformatf("ordered writes: COMP of stamp %0d carries txn %0d agent %0d", k,
                       ord_comps[k].txn, ord_comps[k].agent));
      end
    end
    wait_drained();
    ord_on = 1'b0;
    $display("odp: ordered write granted behind %0d waiting records, %0d entry retry",
             NP * RATE_FILL / 2, ord_entry_retries);
  endtask

  // A full slice holds back only its own class, and a class is granted as soon as it may
  // allocate, not only when an entry frees.
  task automatic run_slice_classes();
    int unsigned retried_before;
    int unsigned forwarded_before;
    int unsigned granted_before;
    rt_hold_all = 1'b1;
    apb_write(12'h20C, {7'b0, 9'd2, 7'b0, 9'd2}, 1'b0);
    queue_reads(4, 0, 0);
    while (class_records(1, 0) < 4 * NP - 2 && idle_cycles < 200) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (class_records(1, 0) != 4 * NP - 2 || rt_held[0][1] != 2) begin
      fail($sformatf("classes: %0d records and %0d entries of home 1 in slice 0, expected %0d and 2",
                     class_records(1, 0), rt_held[0][1], 4 * NP - 2));
    end

    // requests of the same home for another slice are not held back
    retried_before   = retried_class[1][2];
    forwarded_before = forwarded;
    lane_queue[0].push_back(make_read(0, 2));
    lane_queue[1].push_back(make_read(0, 2));
    requests_sent += 2;
    repeat (40) @(negedge clk);
    if (retried_class[1][2] != retried_before || forwarded != forwarded_before + 2) begin
      fail($sformatf("classes: %0d of 2 requests retried and %0d forwarded for a slice with free entries",
                     retried_class[1][2] - retried_before, forwarded - forwarded_before));
    end

    // a raised cap frees entries without a release, and the oldest records are granted
    granted_before = granted_class[1][0];
    retried_before = granted_class[1][2];
    apb_write(12'h20C, {7'b0, 9'd4, 7'b0, 9'd2}, 1'b0);
    repeat (60) @(negedge clk);
    if (granted_class[1][0] != granted_before + 2 || rt_held[0][1] != 4) begin
      fail($sformatf("classes: %0d grants and %0d entries after the cap was raised, expected 2 and 4",
                     granted_class[1][0] - granted_before, rt_held[0][1]));
    end
    if (granted_class[1][2] != retried_before) begin
      fail("classes: a grant for a class without records");
    end

    restore_quota_and_drain();
    $display("odp: classes of one home kept apart, %0d grants on a raised cap", 2);
  endtask

  // both directions of the response lanes with every slot offered a message
  task automatic run_response_rates();
    int unsigned start;
    real rate_in;
    real rate_out;
    fast_credit = 1'b1;
    repeat (50) @(negedge clk);

    start        = rsp_in_seen;
    rsp_in_burst = 1'b1;
    repeat (RSP_WINDOW) @(negedge clk);
    rate_in      = real'(rsp_in_seen - start) / real'(RSP_WINDOW);
    rsp_in_burst = 1'b0;
    while (rsp_in_lane.size() != 0 && idle_cycles < 200) begin
      @(negedge clk);
    end

    start         = rsp_out_total;
    rsp_out_burst = 1'b1;
    repeat (RSP_WINDOW) @(negedge clk);
    rate_out      = real'(rsp_out_total - start) / real'(RSP_WINDOW);
    rsp_out_burst = 1'b0;
    while (out_expected[CH_RSP].size() != 0 && idle_cycles < 200) begin
      @(negedge clk);
    end
    fast_credit = 1'b0;

    $display("odp: response lanes carry %0.2f messages per cycle in, %0.2f out", rate_in, rate_out);
    if (rate_in < RSP_RATE || rate_out < RSP_RATE) begin
      fail($sformatf("response lanes: %0.2f in and %0.2f out per cycle, expected at least %0.2f",
                     rate_in, rate_out, RSP_RATE));
    end
  endtask

  // A fenced home with many records waiting: every record is granted as entries free and its
  // resend goes to the tracker with its reservation, and new requests end with a routing error.
  task automatic run_fenced_home();
    int unsigned granted_before;
    int unsigned errors_before;
    rt_hold_all = 1'b1;
    apb_write(12'h214, {7'b0, 9'd2, 7'b0, 9'd2}, 1'b0);
    granted_before = granted_class[2][3];
    queue_reads(4, 1, 3);
    while (class_records(2, 3) < 4 * NP - 2 && idle_cycles < 200) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);

    fenced[2]     = 1'b1;
    errors_before = route_errors;
    queue_reads(1, 1, 0);
    while (route_errors < errors_before + NP && idle_cycles < 200) begin
      @(negedge clk);
    end
    if (route_errors != errors_before + NP) begin
      fail($sformatf("fence: %0d of %0d new requests to the fenced home ended with an error",
                     route_errors - errors_before, NP));
    end

    rt_release  = 1'b1;
    rt_hold_all = 1'b0;
    wait_drained();
    rt_release = 1'b0;
    if (granted_class[2][3] != granted_before + 4 * NP - 2 || class_records(2, 3) != 0) begin
      fail($sformatf("fence: %0d of %0d records of the fenced home granted",
                     granted_class[2][3] - granted_before, 4 * NP - 2));
    end
    fenced[2] = 1'b0;
    apb_write(12'h214, {7'b0, 9'(RT_CAP), 7'b0, 9'(RT_FLOOR)}, 1'b0);
    $display("odp: %0d records of a fenced home granted", 4 * NP - 2);
  endtask

  // Ordered writes with stamps too far off reach lane 0's admission check every cycle, so each is
  // a routing error. Reads homed at the own socket arrive on the other lanes meanwhile, and each
  // of their COMPs must enter its response queue within ROUTE_ERR_WAIT cycles.
  task automatic run_route_error_stream();
    int unsigned errors_before;
    int unsigned longest;
    int unsigned last_arrival;
    fast_credit       = 1'b1;
    stream_on         = 1'b1;
    stream_ord_errors = 0;
    errors_before     = route_errors;
    for (int k = 0; k < ORD_STREAM; k++) begin
      lane_queue[0].push_back(make_ordered(128));
      requests_sent++;
    end
    repeat (30) @(negedge clk);
    for (int k = 0; k < STREAM_ERRORS; k++) begin
      for (int l = 1; l < NP; l++) begin
        acb_msg_t msg;
        msg       = make_read(0);
        msg.addr  = {PAGE_W'(34'h0800 + 34'($urandom % 256)), 6'($urandom)};
        lane_queue[l].push_back(msg);
        requests_sent++;
      end
    end
    wait_drained();
    stream_on   = 1'b0;
    fast_credit = 1'b0;

    longest      = 0;
    last_arrival = 0;
    foreach (stream_arrival[txn]) begin
      if (!stream_entry.exists(txn)) begin
        fail($sformatf("error stream: COMP of txn %0d never entered its response queue", txn));
      end else if (stream_entry[txn] - stream_arrival[txn] > longest) begin
        longest = stream_entry[txn] - stream_arrival[txn];
      end
      if (stream_arrival[txn] > last_arrival) begin
        last_arrival = stream_arrival[txn];
      end
    end
    if (stream_arrival.size() != STREAM_ERRORS * (NP - 1)) begin
      fail($sformatf("error stream: %0d lane routing errors seen, expected %0d", stream_arrival.size(),
                     STREAM_ERRORS * (NP - 1)));
    end
    if (stream_ord_errors != ORD_STREAM || last_arrival > stream_ord_last) begin
      fail($sformatf("error stream: %0d ordered routing errors up to cycle %0d, lane errors until %0d",
                     stream_ord_errors, stream_ord_last, last_arrival));
    end
    if (route_errors != errors_before + ORD_STREAM + STREAM_ERRORS * (NP - 1)) begin
      fail($sformatf("error stream: %0d error COMPs, expected %0d", route_errors - errors_before,
                     ORD_STREAM + STREAM_ERRORS * (NP - 1)));
    end
    $display("odp: lane routing errors among %0d ordered ones waited at most %0d cycles", ORD_STREAM,
             longest);
    if (longest > ROUTE_ERR_WAIT) begin
      fail($sformatf("error stream: a lane routing error waited %0d cycles for its COMP, bound %0d",
                     longest, ROUTE_ERR_WAIT));
    end
  endtask

  // Completes an accepted write of the given source by returning its COMP for the newest slot.
  task automatic complete_ordered(int source);
    acb_msg_t comp;
    comp         = '0;
    comp.opcode  = OP_COMP;
    comp.resp    = RESP_OK;
    comp.ordered = 1'b1;
    comp.ord_src = ORD_SRC_W'(source);
    comp.txn     = TXN_W'(ord_slots[$]);
    ord_comp_out.push_back(comp);
  endtask

  // A FENCE ahead of its source's write gets an order retry, and its order grant names the own
  // socket with txn zero. The resent FENCE completes after the write.
  task automatic run_fence_retry();
    acb_msg_t    fence_msg;
    acb_msg_t    grant;
    acb_msg_t    comp;
    int unsigned source;
    int unsigned slots_before;
    int unsigned comps_before;
    int unsigned grants_before;
    source        = 30;
    slots_before  = ord_slots.size();
    comps_before  = ord_comps.size();
    grants_before = ord_grants.size();
    ord_on        = 1'b1;

    fence_msg         = make_read(0);
    fence_msg.opcode  = OP_FENCE;
    fence_msg.ordered = 1'b1;
    fence_msg.ord_src = ORD_SRC_W'(source);
    fence_msg.ord_seq = 8'd1;
    fence_msg.agent   = AGENT_W'(7);
    lane_queue[0].push_back(fence_msg);
    requests_sent++;
    for (int k = 0; k < 200 && !ord_waiting.exists(1); k++) begin
      @(negedge clk);
    end
    if (!ord_waiting.exists(1)) begin
      fail("fence retry: the FENCE ahead of stamp 0 was not order-retried");
    end

    lane_queue[0].push_back(make_ordered(0, 1'b0, source));
    requests_sent++;
    for (int k = 0; k < 200 && ord_slots.size() == slots_before; k++) begin
      @(negedge clk);
    end
    if (ord_slots.size() == slots_before) begin
      fail("fence retry: stamp 0 not accepted");
    end else begin
      comp         = '0;
      comp.opcode  = OP_COMP;
      comp.resp    = RESP_OK;
      comp.ordered = 1'b1;
      comp.ord_src = ORD_SRC_W'(source);
      comp.txn     = TXN_W'(ord_slots[$]);
      ord_comp_out.push_back(comp);
    end
    wait_for(ord_grants, grants_before + 1, "order grant of the FENCE");
    if (ord_grants.size() == grants_before + 1) begin
      grant = ord_grants.pop_back();
      if (int'(grant.ord_src) != source || grant.ord_seq != 8'd1 || grant.dst_socket != OWN
          || grant.txn != '0 || grant.agent != AGENT_W'(7)) begin
        fail($sformatf("fence retry: order grant source %0d stamp %0d socket %0d txn %0d",
                       grant.ord_src, grant.ord_seq, grant.dst_socket, grant.txn));
      end
    end
    fence_msg.granted = 1'b1;
    resend.push_back(fence_msg);
    ord_waiting.delete(1);

    wait_for(ord_comps, comps_before + 2, "completions of the write and the FENCE");
    if (ord_comps.size() == comps_before + 2
        && (ord_comps[comps_before].ord_seq != 0 || ord_comps[comps_before + 1].ord_seq != 1
            || ord_comps[comps_before].resp != RESP_OK || ord_comps[comps_before + 1].resp != RESP_OK))
    begin
      fail("fence retry: completions out of order or with an error");
    end

    // the FENCE never reaches a tracker, so it leaves the scoreboard here
    begin
      int fences[$];
      foreach (pending_req[txn]) begin
        if (pending_req[txn].opcode == OP_FENCE && int'(pending_req[txn].ord_src) == source) begin
          fences.push_back(txn);
        end
      end
      foreach (fences[i]) begin
        pending_req.delete(fences[i]);
        pending_home.delete(fences[i]);
        pending_error.delete(fences[i]);
      end
    end
    wait_drained();
    ord_on = 1'b0;
  endtask

  // A write behind a pending predecessor while lane 1 carries ordered routing errors and lane 2
  // routing errors of its own, so presentation to the commit buffer comes round only now and then.
  // The write must still leave its lane within SEND_WAIT cycles of reaching the check.
  task automatic run_ordered_hold();
    int unsigned longest;
    acb_msg_t    grant;
    ord_on      = 1'b1;
    fast_credit = 1'b1;
    longest     = 0;
    for (int unsigned trial = 0; trial < HOLD_TRIALS; trial++) begin
      int unsigned source;
      int unsigned slots_before;
      int unsigned comps_before;
      source       = 6 + trial;
      slots_before = ord_slots.size();
      comps_before = ord_comps.size();

      for (int k = 0; k < HOLD_STREAM; k++) begin
        acb_msg_t msg;
        msg      = make_ordered(128, 1'b0, 20);
        msg.addr = {PAGE_W'(34'h0800 + 34'($urandom % 256)), 6'($urandom)};
        lane_queue[1].push_back(msg);
        msg      = make_read(0);
        msg.addr = {PAGE_W'(34'h0800 + 34'($urandom % 256)), 6'($urandom)};
        lane_queue[2].push_back(msg);
        requests_sent += 2;
      end
      repeat (8 + trial) @(negedge clk);

      hold_src  = ORD_SRC_W'(source);
      hold_seen = 1'b0;
      hold_left = 1'b0;
      hold_on   = 1'b1;
      lane_queue[0].push_back(make_ordered(0, 1'b0, source));
      lane_queue[0].push_back(make_ordered(1, 1'b0, source));
      requests_sent += 2;
      for (int k = 0; k < 200 && !(hold_left && ord_waiting.exists(1)); k++) begin
        @(negedge clk);
      end
      hold_on = 1'b0;
      if (ord_slots.size() != slots_before + 1 || !hold_left || !ord_waiting.exists(1)) begin
        fail($sformatf("held write %0d: stamp 0 not accepted or stamp 1 not order-retried", trial));
      end else begin
        $display("odp: held write %0d left its lane after %0d cycles", trial, hold_cycles);
        if (hold_cycles > longest) begin
          longest = hold_cycles;
        end
      end

      // the predecessor completes without entering a link, then the write is granted
      complete_ordered(source);
      wait_for(ord_grants, 1, "order grant of a held write");
      if (ord_grants.size() != 0) begin
        grant = ord_grants.pop_front();
        if (int'(grant.ord_src) != source || grant.ord_seq != 8'd1) begin
          fail($sformatf("held write %0d: order grant names source %0d stamp %0d", trial,
                         grant.ord_src, grant.ord_seq));
        end
      end
      ord_waiting.delete(1);
      ord_regrants++;
      resend.push_back(make_ordered(1, 1'b1, source));
      for (int k = 0; k < 200 && ord_slots.size() < slots_before + 2; k++) begin
        @(negedge clk);
      end
      if (ord_slots.size() == slots_before + 2) begin
        complete_ordered(source);
      end else begin
        fail($sformatf("held write %0d: granted resend never accepted", trial));
      end
      wait_for(ord_comps, comps_before + 2, "completions of a held write");
      wait_drained();
    end
    fast_credit = 1'b0;
    ord_on      = 1'b0;
    $display("odp: a write behind a pending predecessor kept its lane at most %0d cycles", longest);
    if (longest > SEND_WAIT) begin
      fail($sformatf("held write: kept its lane %0d cycles, bound %0d", longest, SEND_WAIT));
    end
  endtask

  // Every requester entry of a class held and more retried requesters than its records, then an
  // ordered write of that class at the expected stamp. The write gets an entry retry at once, and
  // reads to other homes behind it on its lane are forwarded while the class stays full.
  task automatic run_ordered_full_class();
    int unsigned source;
    int unsigned slice;
    int unsigned forwarded_before;
    int unsigned retries_before;
    int unsigned slots_before;
    int unsigned comps_before;
    int unsigned sent_at;
    int unsigned retry_at;
    int unsigned reads_at;
    source = 12;
    slice  = int'(slice_of(make_ordered(0, 1'b0, source).addr));
    ord_on = 1'b1;

    rt_hold_all = 1'b1;
    idle_cycles = 0;
    queue_reads(RETRY_RECORDS / NP + 8, 0, slice);
    while (class_records(1, slice) <= RETRY_RECORDS && idle_cycles < 200) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (!spill_seen[1][slice]) begin
      fail("full class: the record queue never overflowed");
    end

    forwarded_before = forwarded;
    retries_before   = ord_entry_retries;
    slots_before     = ord_slots.size();
    comps_before     = ord_comps.size();
    lane_queue[0].push_back(make_ordered(0, 1'b0, source));
    for (int k = 0; k < FULL_CLASS_READS; k++) begin
      lane_queue[0].push_back(make_read(1 + k % 2));
    end
    requests_sent += 1 + FULL_CLASS_READS;
    sent_at  = cycle;
    retry_at = 0;
    reads_at = 0;
    for (int k = 0; k < 4 * FULL_CLASS_WAIT && reads_at == 0; k++) begin
      @(negedge clk);
      if (retry_at == 0 && ord_entry_retries != retries_before) begin
        retry_at = cycle;
      end
      if (forwarded == forwarded_before + FULL_CLASS_READS) begin
        reads_at = cycle;
      end
    end
    if (retry_at == 0 || retry_at - sent_at > FULL_CLASS_WAIT) begin
      fail($sformatf("full class: the ordered write got no entry retry within %0d cycles",
                     FULL_CLASS_WAIT));
    end
    if (reads_at == 0 || reads_at - sent_at > 2 * FULL_CLASS_WAIT) begin
      fail($sformatf("full class: %0d of %0d reads behind the write forwarded within %0d cycles",
                     forwarded - forwarded_before, FULL_CLASS_READS, 2 * FULL_CLASS_WAIT));
    end

    // entries freed, the write granted among the counted requesters and accepted
    rt_release  = 1'b1;
    rt_hold_all = 1'b0;
    idle_cycles = 0;
    while (ord_slots.size() == slots_before && idle_cycles < 400) begin
      @(negedge clk);
    end
    rt_release = 1'b0;
    if (ord_slots.size() == slots_before + 1) begin
      complete_ordered(source);
      wait_for(ord_comps, comps_before + 1, "completion of the write at a full class");
      if (ord_comps.size() == comps_before + 1
          && (int'(ord_comps[$].ord_src) != source || ord_comps[$].resp != RESP_OK)) begin
        fail("full class: the write completed with the wrong source or response");
      end
    end else begin
      fail("full class: the write was never accepted");
    end
    wait_drained();
    ord_on = 1'b0;
    $display("odp: ordered write at a full class retried after %0d cycles, reads behind it after %0d",
             retry_at - sent_at, reads_at - sent_at);
  endtask

  // One agent's count in a class at its limit, so its reads hold at admission, then a FENCE of that
  // agent whose address falls in the class. The FENCE has no class and completes while the
  // entries stay held.
  task automatic run_fence_counted_agent();
    int unsigned source;
    int unsigned slice;
    int unsigned agent;
    int unsigned forwarded_before;
    int unsigned comps_before;
    int unsigned held;
    int unsigned sent_at;
    int unsigned comp_at;
    acb_msg_t    msg;
    source = 14;
    agent  = 9;
    slice  = int'(slice_of(make_read(0).addr));
    ord_on = 1'b1;

    // entries of the class held, its records filled past the limit
    rt_hold_all      = 1'b1;
    fast_credit      = 1'b1;
    idle_cycles      = 0;
    forwarded_before = forwarded;
    for (int k = 0; k < COUNTED_READS; k++) begin
      for (int l = 1; l < NP; l++) begin
        msg       = make_read(0, slice);
        msg.agent = AGENT_W'(agent);
        lane_queue[l].push_back(msg);
        requests_sent++;
      end
    end
    while (class_records(1, slice) < RETRY_RECORDS + AGENT_COUNT_LIMIT && idle_cycles < 200) begin
      @(negedge clk);
    end
    repeat (40) @(negedge clk);
    held = (NP - 1) * COUNTED_READS - (forwarded - forwarded_before) - class_records(1, slice);
    if (held == 0) begin
      fail("counted agent: every read was retried, the count never reached its limit");
    end

    comps_before = ord_comps.size();
    msg          = make_read(0, slice);
    msg.opcode   = OP_FENCE;
    msg.ordered  = 1'b1;
    msg.ord_src  = ORD_SRC_W'(source);
    msg.ord_seq  = 8'd0;
    msg.agent    = AGENT_W'(agent);
    lane_queue[0].push_back(msg);
    requests_sent++;
    sent_at = cycle;
    comp_at = 0;
    for (int k = 0; k < 4 * FENCE_WAIT && comp_at == 0; k++) begin
      @(negedge clk);
      if (ord_comps.size() != comps_before) begin
        comp_at = cycle;
      end
    end
    if (comp_at == 0 || comp_at - sent_at > FENCE_WAIT) begin
      fail($sformatf("counted agent: no COMP for the FENCE within %0d cycles", FENCE_WAIT));
    end else if (int'(ord_comps[$].ord_src) != source || ord_comps[$].ord_seq != 8'd0
                 || ord_comps[$].resp != RESP_OK || ord_comps[$].agent != AGENT_W'(agent)) begin
      fail("counted agent: the FENCE completed with the wrong source, stamp, response or agent");
    end
    if (class_records(1, slice) + held + (forwarded - forwarded_before)
        != (NP - 1) * COUNTED_READS) begin
      fail("counted agent: the held reads moved while the entries stayed held");
    end

    // the FENCE leaves the scoreboard here, as it never reaches a tracker
    begin
      int fences[$];
      foreach (pending_req[txn]) begin
        if (pending_req[txn].opcode == OP_FENCE && int'(pending_req[txn].ord_src) == source) begin
          fences.push_back(txn);
        end
      end
      foreach (fences[i]) begin
        pending_req.delete(fences[i]);
        pending_home.delete(fences[i]);
        pending_error.delete(fences[i]);
      end
    end

    // Entries freed, every counted read granted. A resend behind a held read would keep its
    // reservation, and with every entry reserved the count never falls, so resends use lane 0.
    resend_lane_zero = 1'b1;
    rt_release       = 1'b1;
    rt_hold_all      = 1'b0;
    wait_drained();
    resend_lane_zero = 1'b0;
    rt_release       = 1'b0;
    fast_credit = 1'b0;
    ord_on      = 1'b0;
    $display("odp: FENCE of a counted agent completed after %0d cycles, %0d reads held", comp_at - sent_at,
             held);
  endtask

  // Device reads answered by the port itself: one retried behind another of its class at cap 1,
  // and one to a device range homed at this socket.
  task automatic run_device_answers();
    acb_msg_t    msg;
    int unsigned device_before;
    int unsigned errors_before;
    int unsigned retries_before;
    program_range(4, 34'h2_0000_0000, 34'h2_0000_00FF, OWN, 1'b1);
    apb_write(12'h20C, {7'b0, 9'd1, 7'b0, 9'd0}, 1'b0);
    rt_hold_all    = 1'b1;
    device_before  = device_answers;
    errors_before  = route_errors;
    retries_before = retries;
    for (int k = 0; k < 2; k++) begin
      msg                   = '0;
      msg.opcode            = OP_RD_DEVICE;
      msg.device            = 1'b1;
      msg.agent             = AGENT_W'(9 + k);
      msg.addr              = {PAGE_W'(34'h2000 + 34'(k)), 6'(3 * k)};
      msg.addr[SLICE_W-1:0] = msg.addr[SLICE_W-1:0] ^ slice_of(msg.addr);
      lane_queue[0].push_back(msg);
      requests_sent++;
      repeat (4) @(negedge clk);
    end
    msg        = '0;
    msg.opcode = OP_RD_DEVICE;
    msg.device = 1'b1;
    msg.agent  = AGENT_W'(11);
    msg.addr   = {PAGE_W'(34'h2_0000_0010), 6'd5};
    lane_queue[1].push_back(msg);
    requests_sent++;
    while ((retries == retries_before || route_errors == errors_before) && idle_cycles < 200) begin
      @(negedge clk);
    end
    if (retries != retries_before + 1 || route_errors != errors_before + 1) begin
      fail($sformatf("device answers: %0d retries and %0d routing errors, expected one each",
                     retries - retries_before, route_errors - errors_before));
    end

    restore_quota_and_drain();
    if (device_answers != device_before + 3) begin
      fail($sformatf("device answers: %0d of RETRY, COMP and CREDIT_GRANT checked",
                     device_answers - device_before));
    end
    $display("odp: RETRY, routing-error COMP and CREDIT_GRANT of device reads checked");
  endtask

  // the requester side takes its grants again at the bench's quota until the port drains
  task automatic restore_quota_and_drain();
    rt_release  = 1'b1;
    rt_hold_all = 1'b0;
    apb_write(12'h20C, {7'b0, 9'(RT_CAP), 7'b0, 9'(RT_FLOOR)}, 1'b0);
    wait_drained();
    rt_release = 1'b0;
  endtask

  task automatic wait_drained();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(negedge clk);
      if (outstanding() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  initial begin
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    ready          = 1'b0;
    rst_n          = 1'b0;
    traffic_on     = 1'b0;
    side_on        = 1'b0;
    rt_hold_long   = 1'b0;
    rt_hold_all    = 1'b0;
    rt_release     = 1'b0;
    fast_credit    = 1'b0;
    rate_on        = 1'b0;
    rsp_in_burst   = 1'b0;
    rsp_out_burst  = 1'b0;
    rsp_in_sent    = 0;
    rsp_in_seen    = 0;
    rsp_out_total  = 0;
    rate_retries   = 0;
    rate_grants    = 0;
    spilled_grants = 0;
    ord_on         = 1'b0;
    stream_on      = 1'b0;
    hold_on        = 1'b0;
    resend_lane_zero = 1'b0;
    fenced         = '0;
    ord_entry_retries = 0;
    ord_regrants      = 0;
    for (int p = 0; p < NP; p++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        spill_seen[p][s]    = 1'b0;
        retried_class[p][s] = 0;
        granted_class[p][s] = 0;
      end
    end
    stat_flit      = '0;
    stat_data_flit = '0;
    idle_cycles    = 0;
    cycle          = 0;
    errors         = 0;
    for (int r = 0; r < ROUTE_RANGES; r++) begin
      ref_valid[r] = 1'b0;
    end
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;

    // pready held low until the sweep ends
    @(negedge clk);
    psel   <= 1'b1;
    pwrite <= 1'b0;
    paddr  <= 12'h000;
    @(negedge clk);
    penable <= 1'b1;
    repeat (20) begin
      @(negedge clk);
      if (pready) begin
        fail("pready high before the sweep ended");
      end
    end
    ready <= 1'b1;
    do begin
      @(negedge clk);
    end while (!pready);
    if (prdata != 32'h0ACB_0001 || pslverr) begin
      fail("first access after the sweep returned the wrong ID");
    end
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;

    check_reset_values();
    check_write_rules();
    program_routes();

    // stat counters
    @(negedge clk);
    stat_flit      <= 3'b101;
    stat_data_flit <= 3'b100;
    @(negedge clk);
    stat_flit      <= 3'b001;
    stat_data_flit <= 3'b000;
    @(negedge clk);
    stat_flit <= '0;
    apb_check(12'h300, 32'd2);
    apb_check(12'h308, 32'd0);
    apb_check(12'h310, 32'd1);
    apb_check(12'h314, 32'd1);

    // traffic with default quotas
    request_limit = REQUESTS / 2;
    traffic_on    = 1'b1;
    side_on       = 1'b1;
    while (requests_sent < request_limit) begin
      @(negedge clk);
    end
    wait_drained();

    // tight quotas and long-lived entries to force retries
    rt_hold_long = 1'b1;
    for (int p = 0; p < NP; p++) begin
      apb_write(12'(32'h204 + 8 * p), {7'b0, 9'd3, 7'b0, 9'd1}, 1'b0);
    end
    request_limit = REQUESTS;
    while (requests_sent < request_limit) begin
      @(negedge clk);
    end
    wait_drained();
    side_on = 1'b0;
    repeat (300) @(negedge clk);
    run_response_rates();

    // every entry held, then a burst that is retried on all lanes
    for (int p = 0; p < NP; p++) begin
      apb_write(12'(32'h204 + 8 * p), {7'b0, 9'(RT_CAP), 7'b0, 9'(RT_FLOOR)}, 1'b0);
    end
    fast_credit = 1'b1;
    rt_hold_all = 1'b1;
    for (int k = 0; k < RATE_FILL / 4; k++) begin
      for (int l = 0; l < NP; l++) begin
        for (int c = 0; c < NUM_SLICES; c++) begin
          lane_queue[l].push_back(make_read(l, c));
          requests_sent++;
        end
      end
    end
    while (pending_req.size() != 0 || resend.size() != 0
           || lane_queue[0].size() + lane_queue[1].size() + lane_queue[2].size() != 0) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    rate_on = 1'b1;
    queue_reads(RATE_BURST);
    while (rate_retries < NP * RATE_BURST && idle_cycles < 200) begin
      @(negedge clk);
    end
    $display("odp: %0d retries in %0d cycles", rate_retries,
             rate_last_retry - rate_first_retry + 1);
    if (rate_retries != NP * RATE_BURST
        || rate_last_retry - rate_first_retry + 1 > RATE_BURST + RATE_SLACK) begin
      fail($sformatf(
           "retry burst: %0d of %0d retries in %0d cycles, expected one per lane per cycle",
           rate_retries,
           NP * RATE_BURST,
           rate_last_retry - rate_first_retry + 1
           ));
    end

    // entries freed at once, grants counted until the pool runs out
    repeat (20) @(negedge clk);
    rt_release  = 1'b1;
    rt_hold_all = 1'b0;
    while (rate_grants < RATE_GRANTS && idle_cycles < 200) begin
      @(negedge clk);
    end
    $display("odp: %0d grants in %0d cycles", rate_grants, rate_last_grant - rate_first_grant + 1);
    if (rate_grants < RATE_GRANTS
        || real'(rate_grants) < GRANT_RATE * real'(rate_last_grant - rate_first_grant + 1)) begin
      fail($sformatf(
           "grant burst: %0d grants in %0d cycles, expected %0.2f per cycle",
           rate_grants,
           rate_last_grant - rate_first_grant + 1,
           GRANT_RATE
           ));
    end
    rt_release = 1'b0;
    rate_on    = 1'b0;
    wait_drained();

    run_slice_classes();
    run_fenced_home();

    // more retried requesters of one home and slice than the record queue holds
    apb_write(12'(32'h204), {7'b0, 9'd1, 7'b0, 9'd0}, 1'b0);
    queue_reads(SPILL_PER_LANE, 2, 1);
    while (retries - grants < NP * SPILL_PER_LANE && idle_cycles < 200) begin
      @(negedge clk);
    end
    if (!spill_seen[0][1]) begin
      fail("the record queue never overflowed");
    end
    apb_write(12'(32'h204), {7'b0, 9'(RT_CAP), 7'b0, 9'(RT_FLOOR)}, 1'b0);
    wait_drained();
    if (spilled_grants == 0) begin
      fail("no requester was granted past the record queue");
    end
    $display("odp: %0d grants past the record queue", spilled_grants);
    fast_credit = 1'b0;

    run_device_answers();
    run_route_error_stream();
    run_ordered();
    run_fence_retry();
    run_ordered_hold();
    run_ordered_full_class();
    run_fence_counted_agent();

    apb_check(12'h330, 32'(route_errors));
    if (route_arrivals != route_errors) begin
      fail($sformatf("%0d routing errors counted on arrival, %0d ended with COMP", route_arrivals, route_errors));
    end
    if (irq != (route_errors != 0)) begin
      fail("irq does not follow the route error count");
    end

    // summary checks
    $display("odp: %0d answers of the port checked field by field, %0d to granted resends", answers_checked,
             granted_answers);
    if (granted_answers == 0) begin
      fail("no answer to a granted resend was checked");
    end
    if (retries == 0 || grants != retries || granted_forwarded != grants) begin
      fail($sformatf(
           "retries %0d, grants %0d, granted forwarded %0d", retries, grants, granted_forwarded));
    end
    if (route_errors == 0 || forwarded == 0) begin
      fail($sformatf("forwarded %0d, route errors %0d", forwarded, route_errors));
    end
    for (int c = 0; c < 4; c++) begin
      if (out_expected[c].size() != 0) begin
        fail($sformatf("channel %0d: %0d messages never left", c, out_expected[c].size()));
      end
      for (int l = 0; l < NP; l++) begin
        if (lane_out_count[c][l] == 0) begin
          fail($sformatf("channel %0d: lane %0d never used", c, l));
        end
      end
    end
    if (rsp_in_lane.size() != 0 || rsp_in_seen == 0) begin
      fail($sformatf("responses: %0d reached the slices, %0d missing", rsp_in_seen, rsp_in_lane.size()));
    end
    if (snp_expected.size() != 0 || snp_seen == 0) begin
      fail($sformatf("snoops: %0d seen, %0d missing", snp_seen, snp_expected.size()));
    end
    for (int p = 0; p < NP; p++) begin
      if (u_odp.u_alloc.g_req_slice[0].u_qos.used_o[p] != 0
          || u_odp.u_alloc.g_req_slice[1].u_qos.used_o[p] != 0
          || u_odp.u_alloc.g_req_slice[2].u_qos.used_o[p] != 0
          || u_odp.u_alloc.g_req_slice[3].u_qos.used_o[p] != 0)
      begin
        fail($sformatf("peer %0d: quota counts left after drain", p));
      end
    end

    $display("odp: %0d requests, %0d forwarded, %0d retried, %0d granted, %0d route errors",
             next_txn, forwarded, retries, grants, route_errors);
    $display("odp: %0d outbound messages, %0d snoops in %0d cycles", out_seen, snp_seen, cycle);
    for (int l = 0; l < NP; l++) begin
      if (dat_sent[l].size() != 0) begin
        fail($sformatf("lane %0d: %0d beats never written", l, dat_sent[l].size()));
      end
    end
    $display("odp: %0d die beats written, at most %0d of one lane staged", dat_seen, staged_max);
    if (staged_max < ODP_CREDITS_DAT / 2) fail("the staging FIFOs never filled under slow banks");
    if (errors == 0) begin
      $display("PASS odp");
    end else begin
      $fatal(1, "odp: %0d errors", errors);
    end
    $finish;
  end

endmodule
