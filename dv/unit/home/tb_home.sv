module tb_home;
  import acb_pkg::*;

  localparam int unsigned NUM_SOCKETS = 4;
  localparam int unsigned NP = NUM_SOCKETS - 1;
  localparam int unsigned HT_DEPTH = 64;
  localparam int unsigned WATCHDOG = 2000;
  localparam logic [SOCKET_W-1:0] OWN_SOCKET = 2'd0;
  localparam logic [AGENT_W-1:0] HN_AGENT = 6'd3;

  logic                     clk;
  logic                     rst_n;

  // link side
  logic       [NP-1:0]      link_req_valid;
  acb_msg_t   [NP-1:0]      link_req_msg;
  logic       [NP-1:0]      link_req_ready;
  logic       [NP-1:0]      link_snp_in_valid;
  acb_msg_t   [NP-1:0]      link_snp_in_msg;
  logic       [NP-1:0]      link_snp_in_ready;
  logic       [NP-1:0]      link_rsp_in_valid;
  acb_msg_t   [NP-1:0]      link_rsp_in_msg;
  logic       [NP-1:0]      link_dat_in_valid;
  acb_beat_t  [NP-1:0]      link_dat_in_beat;
  logic       [NP-1:0]      link_dat_in_ready;
  logic       [NP-1:0]      link_req_out_valid;
  acb_msg_t   [NP-1:0]      link_req_out_msg;
  logic       [NP-1:0]      link_snp_out_valid;
  acb_msg_t   [NP-1:0]      link_snp_out_msg;
  logic       [NP-1:0][1:0] link_rsp_out_valid;
  acb_msg_t   [NP-1:0][1:0] link_rsp_out_msg;
  logic       [NP-1:0][1:0] link_dat_out_valid;
  acb_beat_t  [NP-1:0][1:0] link_dat_out_beat;
  acb_grant_tag_t [NP-1:0][1:0] link_dat_out_grant_tag;

  // die side
  logic                     die_snp_in_valid;
  acb_msg_t                 die_snp_in_msg;
  logic                     die_snp_in_ready;
  logic       [NP-1:0]      die_rsp_in_valid;
  acb_msg_t   [NP-1:0]      die_rsp_in_msg;
  logic       [NP-1:0]      die_dat_in_valid;
  acb_beat_t  [NP-1:0]      die_dat_in_beat;
  logic       [NP-1:0][1:0] die_dat_in_written;
  logic       [NP-1:0]      die_dat_in_taken;
  logic                     die_req_out_valid;
  logic                     die_req_ready;
  acb_msg_t                 die_req_out_msg;
  logic                     die_snp_out_valid;
  acb_msg_t                 die_snp_out_msg;
  logic       [   2:0]      die_rsp_out_valid;
  acb_msg_t   [   2:0]      die_rsp_out_msg;
  logic       [   2:0]      die_dat_out_valid;
  acb_beat_t  [   2:0]      die_dat_out_beat;

  logic                     ord_check_valid;
  logic       [PEER_W-1:0]  ord_check_peer;
  logic       [ORD_SRC_W-1:0] ord_check_src;
  logic       [ORD_SEQ_W-1:0] ord_check_seq;
  logic                     ord_check_turn;
  logic                     ord_issue;
  logic       [NP-1:0]      fence;
  logic       [NP-1:0]      fence_hold;
  logic       [WAIT_CLASSES-1:0] step;
  logic       [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps;
  logic       [2:0]         expire_valid;
  logic       [2:0][NP-1:0] expire_peers;
  logic       [2:0][LINE_ADDR_W-1:0] expire_addr;
  logic       [2:0][TXN_W-1:0] expire_txn;
  int unsigned              expiries;
  logic       [NP-1:0]      expiry_peers;
  logic       [LINE_ADDR_W-1:0] expiry_addr;
  logic       [TXN_W-1:0]   expiry_txn;
  logic       [NP-1:0][NP-1:0] link_req_hold_set;
  logic       [NP-1:0]      link_idle;
  logic       [NP-1:0]      link_state_err;
  logic                     sweep_done;
  logic                     recovery_done;
  acb_quota_t [NP-1:0]      quota;
  logic       [NP-1:0][QOS_WEIGHT_W-1:0] weight;

  // a zero weight counts as one
  assign weight = {4'd3, 4'd0, 4'd2};

  acb_slice #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH   (HT_DEPTH),
      .RT_DEPTH   (64),
      .SF_ENTRIES (1024),
      .SF_WAYS    (4),
      .SLICE      (1'b0)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .socket_id_i     (OWN_SOCKET),
      .sweep_done_o    (sweep_done),
      .ht_quota_i      (quota),
      .weight_i        (weight),
      .recovery_done_i (recovery_done),
      .fence_i         (fence),
      .fence_hold_i    (fence_hold),
      .step_i          (step),
      .steps_i         (steps),
      .expire_valid_o  (expire_valid),
      .expire_peers_o  (expire_peers),
      .expire_addr_o   (expire_addr),
      .expire_txn_o    (expire_txn),
      .poison_valid_o  (),
      .poison_peer_o   (),
      .poison_addr_o   (),
      .link_req_valid_i(link_req_valid),
      .link_req_msg_i  (link_req_msg),
      .link_req_hold_set_i(link_req_hold_set),
      .link_req_ready_o(link_req_ready),
      .link_snp_valid_i(link_snp_in_valid),
      .link_snp_msg_i  (link_snp_in_msg),
      .link_snp_ready_o(link_snp_in_ready),
      .link_rsp_valid_i(link_rsp_in_valid),
      .link_rsp_msg_i  (link_rsp_in_msg),
      .link_dat_valid_i(link_dat_in_valid),
      .link_dat_beat_i (link_dat_in_beat),
      .link_dat_grant_tag_i('0),
      .link_dat_ready_o(link_dat_in_ready),
      .link_idle_o     (link_idle),
      .link_state_err_o(link_state_err),
      .link_req_valid_o(link_req_out_valid),
      .link_req_msg_o  (link_req_out_msg),
      .link_req_ready_i('1),
      .link_snp_valid_o(link_snp_out_valid),
      .link_snp_msg_o  (link_snp_out_msg),
      .link_snp_ready_i('1),
      .link_rsp_valid_o(link_rsp_out_valid),
      .link_rsp_msg_o  (link_rsp_out_msg),
      .link_rsp_ready_i('1),
      .link_dat_valid_o(link_dat_out_valid),
      .link_dat_beat_o (link_dat_out_beat),
      .link_dat_grant_tag_o(link_dat_out_grant_tag),
      .link_dat_ready_i('1),
      .die_req_valid_i (1'b0),
      .die_req_msg_i   ('0),
      .die_req_peer_i  ('0),
      .rt_free_count_o (),
      .die_snp_valid_i (die_snp_in_valid),
      .die_snp_msg_i   (die_snp_in_msg),
      .die_snp_ready_o (die_snp_in_ready),
      .die_rsp_valid_i (die_rsp_in_valid),
      .die_rsp_msg_i   (die_rsp_in_msg),
      .die_dat_valid_i (die_dat_in_valid),
      .die_dat_beat_i  (die_dat_in_beat),
      .die_dat_written_o(die_dat_in_written),
      .die_req_valid_o (die_req_out_valid),
      .die_req_msg_o   (die_req_out_msg),
      .die_req_ready_i (die_req_ready),
      .die_snp_valid_o (die_snp_out_valid),
      .die_snp_msg_o   (die_snp_out_msg),
      .die_snp_ready_i (1'b1),
      .die_rsp_valid_o (die_rsp_out_valid),
      .die_rsp_msg_o   (die_rsp_out_msg),
      .die_rsp_ready_i ('1),
      .die_dat_valid_o (die_dat_out_valid),
      .die_dat_beat_o  (die_dat_out_beat),
      .die_dat_ready_i ('1),
      .ord_check_valid_o(ord_check_valid),
      .ord_check_peer_o (ord_check_peer),
      .ord_check_src_o  (ord_check_src),
      .ord_check_seq_o  (ord_check_seq),
      .ord_check_turn_i (ord_check_turn),
      .ord_issue_o      (ord_issue)
  );

  acb_icb_home #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .PORTS      (1)
  ) u_icb_home (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .check_valid_i(ord_check_valid),
      .check_peer_i (ord_check_peer),
      .check_src_i  (ord_check_src),
      .check_seq_i  (ord_check_seq),
      .check_turn_o (ord_check_turn),
      .issue_i      (ord_issue)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // requests sent per link by txn, for the GRANTs that come back in beat tags
  acb_msg_t link_req_sent[NP][logic [TXN_W-1:0]];

  function automatic acb_msg_t beat_grant(int unsigned link, acb_beat_t beat, acb_grant_tag_t grant);
    acb_msg_t msg;
    msg              = '0;
    msg.opcode       = OP_GRANT;
    msg.resp         = grant.resp;
    msg.state        = grant.state;
    msg.data_follows = 1'b1;
    msg.src_socket   = OWN_SOCKET;
    msg.dst_socket   = peer_socket(link);
    msg.agent        = beat.tag.agent;
    msg.txn          = beat.tag.txn;
    msg.rtxn         = grant.rtxn;
    if (link_req_sent[link].exists(beat.tag.txn)) msg.addr = link_req_sent[link][beat.tag.txn].addr;
    return msg;
  endfunction

  // outbound collection, every sink is always ready
  acb_msg_t hn_req_q[$];
  acb_msg_t hn_rsp_q[$];
  acb_beat_t hn_dat_q[$];
  acb_msg_t peer_rsp_q[NP][$];
  acb_beat_t peer_dat_q[NP][$];
  acb_msg_t peer_snp_q[NP][$];
  int unsigned cycle;
  int unsigned last_progress;

  always @(posedge clk) begin
    if (rst_n) begin
      if (die_req_out_valid && die_req_ready) begin
        hn_req_q.push_back(die_req_out_msg);
      end
      for (int unsigned source = 1; source < 3; source++) begin
        if (die_rsp_out_valid[source]) hn_rsp_q.push_back(die_rsp_out_msg[source]);
        if (die_dat_out_valid[source]) hn_dat_q.push_back(die_dat_out_beat[source]);
      end
      for (int unsigned link = 0; link < NP; link++) begin
        if (link_rsp_out_valid[link][0]) peer_rsp_q[link].push_back(link_rsp_out_msg[link][0]);
        if (link_dat_out_valid[link][0]) peer_dat_q[link].push_back(link_dat_out_beat[link][0]);
        // a GRANT with data leaves in the tag of its beat 0, and is checked as a message
        if (link_dat_out_valid[link][0] && link_dat_out_grant_tag[link][0].valid)
          peer_rsp_q[link].push_back(beat_grant(link, link_dat_out_beat[link][0],
                                                link_dat_out_grant_tag[link][0]));
        if (link_snp_out_valid[link]) peer_snp_q[link].push_back(link_snp_out_msg[link]);
      end
    end
  end

  // Answers marked as refused must raise the state error of their link in the next cycle and
  // never the idle error. Every other answer raises no state error.
  logic [NP-1:0] refuse_mark;
  logic [NP-1:0] refuse_seen;
  logic [NP-1:0] idle_mark;
  logic [NP-1:0] idle_seen;
  int unsigned   refusals;

  always @(posedge clk) begin
    if (!rst_n) begin
      refuse_seen <= '0;
      idle_seen   <= '0;
    end else begin
      refuse_seen <= link_rsp_in_valid & refuse_mark;
      idle_seen   <= link_rsp_in_valid & idle_mark;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (link_state_err !== refuse_seen) begin
        fail($sformatf("snoop answer state errors %b, expected %b", link_state_err, refuse_seen));
      end
      if ((refuse_seen & link_idle) != '0) fail("refused snoop answer reported as idle");
      if ((idle_seen & ~link_idle) != '0) fail("snoop answer for an idle slot not reported");
      if (refuse_seen != '0) refusals++;
    end
  end

  // timing of evictions and snoops set aside, to place snoops against evictions
  int unsigned evict_seen_at;
  int unsigned push_seen_at;
  logic [LINE_ADDR_W-1:0] evict_seen_addr;

  always @(posedge clk) begin
    if (rst_n && dut.u_snp.u_hold.new_evict_valid_i) begin
      evict_seen_at   <= cycle;
      evict_seen_addr <= dut.u_snp.u_hold.new_evict_addr_i;
    end
    if (rst_n && dut.u_snp.u_hold.push_valid_i) push_seen_at <= cycle;
  end

  // victim-buffer slot of the last eviction made
  int unsigned evict_seen_slot;

  always @(posedge clk) begin
    if (rst_n && dut.u_snp.u_evict.sf_evict_valid_i) begin
      evict_seen_slot <= dut.u_snp.u_evict.sf_evict_vb_index_i;
    end
  end

  // expired waits of the home tracker
  always @(posedge clk) begin
    if (rst_n && expire_valid[0]) begin
      expiries++;
      expiry_peers = expire_peers[0];
      expiry_addr  = expire_addr[0];
      expiry_txn   = expire_txn[0];
    end
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > WATCHDOG) begin
      $fatal(1, "tb_home: no progress for %0d cycles", WATCHDOG);
    end
  end

  function automatic acb_msg_t make_msg(acb_opcode_e opcode, logic [TXN_W-1:0] txn,
                                        logic [LINE_ADDR_W-1:0] addr);
    acb_msg_t msg;
    msg        = '0;
    msg.opcode = opcode;
    msg.txn    = txn;
    msg.addr   = addr;
    return msg;
  endfunction

  function automatic logic [TXN_W-1:0] rt_txn(int unsigned index);
    return {UNIT_RT, 1'b0, TXN_INDEX_W'(index)};
  endfunction

  function automatic logic [BEAT_W-1:0] pattern(int unsigned seed, int unsigned beat);
    return {8{32'(seed * 16 + beat)}};
  endfunction

  function automatic logic [SOCKET_W-1:0] peer_socket(int unsigned link);
    return socket_of(OWN_SOCKET, PEER_W'(link), 3'(NUM_SOCKETS));
  endfunction

  task automatic fail(string text);
    $fatal(1, "tb_home: %s", text);
  endtask

  task automatic send_link_req(int unsigned link, acb_msg_t msg);
    msg.src_socket = peer_socket(link);
    msg.dst_socket = OWN_SOCKET;
    link_req_sent[link][msg.txn] = msg;
    @(negedge clk);
    link_req_valid[link] = 1'b1;
    link_req_msg[link]   = msg;
    do @(posedge clk); while (!link_req_ready[link]);
    @(negedge clk);
    link_req_valid[link] = 1'b0;
  endtask

  task automatic send_link_rsp(int unsigned link, acb_msg_t msg);
    @(negedge clk);
    link_rsp_in_valid[link] = 1'b1;
    link_rsp_in_msg[link]   = msg;
    @(negedge clk);
    link_rsp_in_valid[link] = 1'b0;
  endtask

  task automatic send_refused_rsp(int unsigned link, acb_msg_t msg);
    @(negedge clk);
    link_rsp_in_valid[link] = 1'b1;
    link_rsp_in_msg[link]   = msg;
    refuse_mark[link]       = 1'b1;
    @(negedge clk);
    link_rsp_in_valid[link] = 1'b0;
    refuse_mark[link]       = 1'b0;
  endtask

  task automatic expect_quiet(string what, int unsigned link, logic [LINE_ADDR_W-1:0] line);
    repeat (30) @(posedge clk);
    if (peer_rsp_q[link].size() != 0 || peer_dat_q[link].size() != 0 || hn_rsp_q.size() != 0) begin
      fail($sformatf("%s moved on after a refused snoop answer", what));
    end
    foreach (hn_req_q[k]) begin
      if (hn_req_q[k].addr == line) fail($sformatf("%s wrote back after a refused snoop answer", what));
    end
    last_progress = cycle;
  endtask

  task automatic send_link_line(int unsigned link, logic [TXN_W-1:0] txn, int unsigned seed);
    for (int unsigned beat = 0; beat < 2; beat++) begin
      @(negedge clk);
      link_dat_in_valid[link]            = 1'b1;
      link_dat_in_beat[link]             = '0;
      link_dat_in_beat[link].tag.txn     = txn;
      link_dat_in_beat[link].tag.beat    = beat[0];
      link_dat_in_beat[link].tag.byte_en = '1;
      link_dat_in_beat[link].data        = pattern(seed, beat);
      // a beat is held until its bank takes it
      @(posedge clk);
      while (!link_dat_in_ready[link]) @(posedge clk);
    end
    @(negedge clk);
    link_dat_in_valid[link] = 1'b0;
  endtask

  task automatic send_die_rsp(int unsigned lane, acb_msg_t msg);
    msg.agent = HN_AGENT;
    @(negedge clk);
    die_rsp_in_valid[lane] = 1'b1;
    die_rsp_in_msg[lane]   = msg;
    @(negedge clk);
    die_rsp_in_valid[lane] = 1'b0;
  endtask

  // a die beat is held until its bank takes it
  always @(posedge clk) begin
    for (int lane = 0; lane < NP; lane++) begin
      die_dat_in_taken[lane] <= die_dat_in_valid[lane] && (die_dat_in_written[lane] != '0);
    end
  end

  task automatic send_die_line(int unsigned lane, logic [TXN_W-1:0] txn, int unsigned seed);
    @(negedge clk);
    for (int unsigned beat = 0; beat < 2; beat++) begin
      die_dat_in_valid[lane]            = 1'b1;
      die_dat_in_beat[lane]             = '0;
      die_dat_in_beat[lane].tag.agent   = HN_AGENT;
      die_dat_in_beat[lane].tag.txn     = txn;
      die_dat_in_beat[lane].tag.beat    = beat[0];
      die_dat_in_beat[lane].tag.byte_en = '1;
      die_dat_in_beat[lane].data        = pattern(seed, beat);
      do begin
        @(negedge clk);
      end while (!die_dat_in_taken[lane]);
    end
    die_dat_in_valid[lane] = 1'b0;
  endtask

  task automatic send_die_snp(acb_msg_t msg);
    msg.agent = HN_AGENT;
    @(negedge clk);
    die_snp_in_valid = 1'b1;
    die_snp_in_msg   = msg;
    do @(posedge clk); while (!die_snp_in_ready);
    @(negedge clk);
    die_snp_in_valid = 1'b0;
  endtask

  // waits for the next message of a queue
  task automatic wait_hn_req(output acb_msg_t msg);
    int unsigned start = cycle;
    while (hn_req_q.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail("no request to the home node");
    end
    msg = hn_req_q.pop_front();
    last_progress = cycle;
  endtask

  task automatic wait_hn_rsp(output acb_msg_t msg);
    int unsigned start = cycle;
    while (hn_rsp_q.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail("no response to the home node");
    end
    msg = hn_rsp_q.pop_front();
    last_progress = cycle;
  endtask

  task automatic wait_hn_dat(output acb_beat_t beat);
    int unsigned start = cycle;
    while (hn_dat_q.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail("no beat to the home node");
    end
    beat = hn_dat_q.pop_front();
    last_progress = cycle;
  endtask

  task automatic wait_peer_rsp(int unsigned link, output acb_msg_t msg);
    int unsigned start = cycle;
    while (peer_rsp_q[link].size() == 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail($sformatf("no response to peer %0d", link));
    end
    msg = peer_rsp_q[link].pop_front();
    last_progress = cycle;
  endtask

  task automatic wait_peer_dat(int unsigned link, output acb_beat_t beat);
    int unsigned start = cycle;
    while (peer_dat_q[link].size() == 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail($sformatf("no beat to peer %0d", link));
    end
    beat = peer_dat_q[link].pop_front();
    last_progress = cycle;
  endtask

  task automatic wait_peer_snp(int unsigned link, output acb_msg_t msg);
    int unsigned start = cycle;
    while (peer_snp_q[link].size() == 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail($sformatf("no snoop to peer %0d", link));
    end
    msg = peer_snp_q[link].pop_front();
    last_progress = cycle;
  endtask

  function automatic logic [LINE_ADDR_W-1:0] spare_line(int unsigned set_number, int unsigned way);
    return LINE_ADDR_W'(SPARE_LOW[set_number]) + LINE_ADDR_W'((way + 1) << 8);
  endfunction

  // Answers peer snoops with I and writebacks with COMP, and keeps the on-die snoop answers, until
  // the given snoop has been answered and nothing else moved for a while.
  logic [LINE_ADDR_W-1:0] snoop_answers[logic [TXN_W-1:0]];
  logic                   writebacks[logic [LINE_ADDR_W-1:0]];

  task automatic serve_home(logic [TXN_W-1:0] txn, int unsigned limit, output logic answered);
    int unsigned start;
    int unsigned quiet;
    acb_msg_t    msg;
    start = cycle;
    quiet = 0;
    while (!(snoop_answers.exists(txn) && quiet > 50) && cycle - start < limit) begin
      quiet++;
      if (hn_req_q.size() != 0) begin
        msg = hn_req_q.pop_front();
        if (msg.opcode != OP_WB_CLEAN) fail($sformatf("unexpected %s to the home node", msg.opcode.name()));
        writebacks[msg.addr] = 1'b1;
        send_die_rsp(1, make_msg(OP_COMP, msg.txn, msg.addr));
        quiet = 0;
      end
      for (int unsigned link = 0; link < NP; link++) begin
        if (peer_snp_q[link].size() != 0) begin
          acb_msg_t answer;
          msg          = peer_snp_q[link].pop_front();
          answer       = make_msg(OP_SNP_RESP, msg.txn, msg.addr);
          answer.state = ST_I;
          send_link_rsp(link, answer);
          quiet = 0;
        end
      end
      if (hn_rsp_q.size() != 0) begin
        msg = hn_rsp_q.pop_front();
        if (msg.opcode != OP_SNP_RESP) fail($sformatf("unexpected %s to the home node", msg.opcode.name()));
        snoop_answers[msg.txn] = msg.addr;
        quiet = 0;
      end
      if (hn_dat_q.size() != 0) begin
        void'(hn_dat_q.pop_front());
        quiet = 0;
      end
      @(posedge clk);
    end
    answered = snoop_answers.exists(txn);
    last_progress = cycle;
  endtask

  // Takes a line out of the filter with an on-die SNP_UNIQUE, whether or not it has a record.
  task automatic clear_line(logic [TXN_W-1:0] txn, logic [LINE_ADDR_W-1:0] addr);
    logic answered;
    snoop_answers.delete(txn);
    send_die_snp(make_msg(OP_SNP_UNIQUE, txn, addr));
    serve_home(txn, 2000, answered);
    if (!answered) fail($sformatf("snoop clearing line %h not answered", addr));
  endtask

  // reads of a peer granted S, with their acks held back so their ways stay pinned
  task automatic pinned_reads(int unsigned link, int unsigned rt_index,
                              logic [LINE_ADDR_W-1:0] lines[3], output acb_msg_t grants[3]);
    acb_msg_t request;
    for (int unsigned read = 0; read < 3; read++) begin
      home_read(link, OP_RD_SHARED, rt_index + read, lines[read], ST_S, rt_index + read, request);
      wait_peer_rsp(link, grants[read]);
      expect_msg("grant of a pinned read", grants[read], OP_GRANT, lines[read]);
      expect_line_to_peer(link, rt_txn(rt_index + read), rt_index + read);
    end
  endtask

  task automatic release_reads(int unsigned link, logic [LINE_ADDR_W-1:0] lines[3],
                               acb_msg_t grants[3]);
    for (int unsigned read = 0; read < 3; read++) begin
      send_link_rsp(link, make_msg(OP_ACK, grants[read].rtxn, lines[read]));
    end
  endtask

  // Peer 1 shares set[0], a request of the waiting peer for it is held at the HN, and peer 1's
  // pinned reads and a read of set[4] park an eviction of set[0] behind it. An on-die SNP_UNIQUE
  // of set[0] then invalidates peer 1 beside the parked eviction.
  task automatic park_and_snoop(logic [LINE_ADDR_W-1:0] set[5], int unsigned rt_base,
                                int unsigned waiting_link, acb_opcode_e waiting_opcode,
                                acb_opcode_e hn_opcode, logic [TXN_W-1:0] snoop_txn,
                                string what, output logic [LINE_ADDR_W-1:0] pinned[3],
                                output acb_msg_t grants[3], output acb_msg_t request,
                                output acb_msg_t answer);
    acb_msg_t hn_request;
    acb_msg_t snoop;
    acb_msg_t msg;
    pinned = '{set[1], set[2], set[3]};
    home_read(1, OP_RD_SHARED, rt_base, set[0], ST_S, rt_base, hn_request);
    finish_read(1, rt_base, set[0], ST_S, rt_base);
    send_link_req(waiting_link, make_msg(waiting_opcode, rt_txn(rt_base + 1), set[0]));
    wait_hn_req(request);
    expect_msg({what, ": request at the HN"}, request, hn_opcode, set[0]);
    pinned_reads(1, rt_base + 2, pinned, grants);
    home_read(1, OP_RD_SHARED, rt_base + 5, set[4], ST_S, rt_base + 5, hn_request);
    finish_read(1, rt_base + 5, set[4], ST_S, rt_base + 5);
    repeat (30) @(posedge clk);
    if (peer_snp_q[1].size() != 0 || hn_req_q.size() != 0) fail({what, ": eviction passed the waiting request"});

    send_die_snp(make_msg(OP_SNP_UNIQUE, snoop_txn, set[0]));
    wait_peer_snp(1, snoop);
    expect_msg({what, ": snoop of peer 1"}, snoop, OP_SNP_UNIQUE, set[0]);
    msg       = make_msg(OP_SNP_RESP, snoop.txn, set[0]);
    msg.state = ST_I;
    send_link_rsp(1, msg);
    wait_hn_rsp(answer);
    expect_msg({what, ": answer beside the parked eviction"}, answer, OP_SNP_RESP, set[0]);
  endtask

  // checks
  task automatic expect_msg(string what, acb_msg_t msg, acb_opcode_e opcode,
                            logic [LINE_ADDR_W-1:0] addr);
    if (msg.opcode != opcode) begin
      fail($sformatf("%s: opcode %s, expected %s", what, msg.opcode.name(), opcode.name()));
    end
    if (msg.addr != addr) begin
      fail($sformatf("%s: address %h, expected %h", what, msg.addr, addr));
    end
  endtask

  task automatic expect_line_to_peer(int unsigned link, logic [TXN_W-1:0] txn, int unsigned seed);
    acb_beat_t beat;
    logic [1:0] seen = '0;
    for (int unsigned count = 0; count < 2; count++) begin
      wait_peer_dat(link, beat);
      if (beat.tag.txn != txn) fail($sformatf("beat to peer %0d has txn %h", link, beat.tag.txn));
      if (beat.data != pattern(seed, beat.tag.beat)) begin
        fail($sformatf("beat %0d to peer %0d carries the wrong data", beat.tag.beat, link));
      end
      if (beat.tag.poison) fail("beat to peer poisoned");
      seen[beat.tag.beat] = 1'b1;
    end
    if (seen != 2'b11) fail("beat index repeated");
  endtask

  // a cacheable read from a peer up to the requester's ack; snoops are answered by the caller
  task automatic home_read(int unsigned link, acb_opcode_e opcode, int unsigned rt_index,
                           logic [LINE_ADDR_W-1:0] addr, acb_state_e hn_state, int unsigned hn_seed,
                           output acb_msg_t hn_request);
    acb_msg_t msg;
    acb_msg_t grant;
    send_link_req(link, make_msg(opcode, rt_txn(rt_index), addr));
    wait_hn_req(hn_request);
    expect_msg("home-node read", hn_request, (opcode == OP_RD_SHARED) ? OP_RD_SHARED : OP_RD_UNIQUE,
               addr);
    if (txn_unpack(hn_request.txn).unit != UNIT_HT) fail("home-node read not from the tracker");
    grant              = make_msg(OP_GRANT, hn_request.txn, addr);
    grant.rtxn         = 12'h055 + TXN_W'(rt_index);
    grant.state        = hn_state;
    grant.data_follows = 1'b1;
    fork
      send_die_rsp(0, grant);
      send_die_line(1, hn_request.txn, hn_seed);
    join
    wait_hn_rsp(msg);
    expect_msg("ack to the home node", msg, OP_ACK, addr);
    if (msg.txn != grant.rtxn || msg.agent != HN_AGENT) fail("ack does not echo the grant");
  endtask

  task automatic finish_read(int unsigned link, int unsigned rt_index, logic [LINE_ADDR_W-1:0] addr,
                             acb_state_e state, int unsigned seed);
    acb_msg_t msg;
    wait_peer_rsp(link, msg);
    expect_msg("grant to the requester", msg, OP_GRANT, addr);
    if (msg.state != state) begin
      fail($sformatf("grant state %s, expected %s", msg.state.name(), state.name()));
    end
    if (msg.txn != rt_txn(rt_index)) fail("grant txn is not the request's");
    if (txn_unpack(msg.rtxn).unit != UNIT_HT) fail("grant rtxn is not a tracker id");
    if (msg.dst_socket != peer_socket(link)) fail("grant sent to the wrong socket");
    expect_line_to_peer(link, rt_txn(rt_index), seed);
    send_link_rsp(link, make_msg(OP_ACK, msg.rtxn, addr));
  endtask

  // sequencer alone: random lookups on three lines against a queue per line
  localparam int unsigned SEQ_ENTRIES = 12;
  localparam int unsigned SEQ_ID_W = $clog2(SEQ_ENTRIES);
  localparam int unsigned SEQ_LINES = 3;
  localparam int unsigned SEQ_CYCLES = 3000;

  typedef enum int unsigned {
    SEQ_IDLE,
    SEQ_LOOKUP,
    SEQ_PARKED,
    SEQ_OWNER
  } seq_entry_e;

  logic [         1:0]                  seq_lookup_valid;
  logic [         1:0][   SEQ_ID_W-1:0] seq_lookup_id;
  logic [         1:0][LINE_ADDR_W-1:0] seq_lookup_addr;
  logic [         1:0]                  seq_result_valid;
  logic [         1:0][   SEQ_ID_W-1:0] seq_result_id;
  logic [         1:0]                  seq_result_owner;
  logic                                 seq_release_valid;
  logic [SEQ_ID_W-1:0]                  seq_release_id;
  logic                                 seq_wake_valid;
  logic [SEQ_ID_W-1:0]                  seq_wake_id;

  acb_seq #(
      .ENTRIES(SEQ_ENTRIES),
      .LOOKUPS(2)
  ) u_seq_check (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lookup_valid_i (seq_lookup_valid),
      .lookup_id_i    (seq_lookup_id),
      .lookup_addr_i  (seq_lookup_addr),
      .result_valid_o (seq_result_valid),
      .result_id_o    (seq_result_id),
      .result_owner_o (seq_result_owner),
      .release_valid_i(seq_release_valid),
      .release_id_i   (seq_release_id),
      .round_started_i('0),
      .wake_valid_o   (seq_wake_valid),
      .wake_id_o      (seq_wake_id)
  );

  seq_entry_e                               seq_entry          [SEQ_ENTRIES];
  int unsigned                              seq_line_of        [SEQ_ENTRIES];
  int unsigned                              seq_queue          [  SEQ_LINES] [$];
  logic        [         1:0]               seq_stage_valid;
  logic        [         1:0][SEQ_ID_W-1:0] seq_stage_id;
  logic        [         1:0]               seq_expect_valid;
  logic        [         1:0][SEQ_ID_W-1:0] seq_expect_id;
  logic        [         1:0]               seq_expect_owner;
  logic                                     seq_expect_wake;
  logic        [SEQ_ID_W-1:0]               seq_expect_wake_id;
  int unsigned                              seq_cycles;
  int unsigned                              seq_parks;
  logic                                     seq_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_lookup_valid  <= '0;
      seq_release_valid <= 1'b0;
      seq_stage_valid   <= '0;
      seq_expect_valid  <= '0;
      seq_expect_wake   <= 1'b0;
      seq_cycles        <= 0;
      seq_parks         <= 0;
      seq_done          <= 1'b0;
      for (int unsigned entry = 0; entry < SEQ_ENTRIES; entry++) seq_entry[entry] = SEQ_IDLE;
    end else if (!seq_done) begin
      logic [         1:0]               next_valid;
      logic [         1:0][SEQ_ID_W-1:0] next_id;
      logic                              wake;
      logic [SEQ_ID_W-1:0]               wake_id;
      logic [         1:0]               result_owner;

      // outputs of the cycle that just ended
      for (int unsigned port = 0; port < 2; port++) begin
        if (seq_result_valid[port] != seq_expect_valid[port]
            || (seq_expect_valid[port] && (seq_result_id[port] != seq_expect_id[port]
                                           || seq_result_owner[port] != seq_expect_owner[port]))) begin
          fail($sformatf(
               "sequencer port %0d result %b/%0d/%b, expected %b/%0d/%b",
               port,
               seq_result_valid[port],
               seq_result_id[port],
               seq_result_owner[port],
               seq_expect_valid[port],
               seq_expect_id[port],
               seq_expect_owner[port]
               ));
        end
      end
      if (seq_wake_valid != seq_expect_wake
          || (seq_expect_wake && seq_wake_id != seq_expect_wake_id)) begin
        fail("sequencer wake differs from the model");
      end

      // the model takes this cycle's release before the lookups in their second stage
      wake    = 1'b0;
      wake_id = '0;
      if (seq_release_valid) begin
        int unsigned line;
        line = seq_line_of[seq_release_id];
        if (seq_queue[line].size() == 0 || seq_queue[line][0] != seq_release_id) begin
          fail("test released a non-owner");
        end
        void'(seq_queue[line].pop_front());
        seq_entry[seq_release_id] = SEQ_IDLE;
        if (seq_queue[line].size() != 0) begin
          wake    = 1'b1;
          wake_id = SEQ_ID_W'(seq_queue[line][0]);
          seq_entry[wake_id] = SEQ_OWNER;
        end
      end
      result_owner = '0;
      for (int unsigned port = 0; port < 2; port++) begin
        if (seq_stage_valid[port]) begin
          int unsigned line;
          line = seq_line_of[seq_stage_id[port]];
          seq_queue[line].push_back(seq_stage_id[port]);
          result_owner[port] = (seq_queue[line].size() == 1);
          seq_entry[seq_stage_id[port]] = result_owner[port] ? SEQ_OWNER : SEQ_PARKED;
          if (!result_owner[port]) seq_parks <= seq_parks + 1;
        end
      end
      seq_expect_valid   <= seq_stage_valid;
      seq_expect_id      <= seq_stage_id;
      seq_expect_owner   <= result_owner;
      seq_expect_wake    <= wake;
      seq_expect_wake_id <= wake_id;
      seq_stage_valid    <= seq_lookup_valid;
      seq_stage_id       <= seq_lookup_id;

      // next stimulus
      next_valid = '0;
      next_id    = '0;
      for (int unsigned port = 0; port < 2; port++) begin
        if (seq_cycles < SEQ_CYCLES && $urandom_range(1, 0) == 1) begin
          int unsigned start;
          start = $urandom_range(SEQ_ENTRIES - 1, 0);
          for (int unsigned step = 0; step < SEQ_ENTRIES; step++) begin
            int unsigned entry;
            entry = (start + step) % SEQ_ENTRIES;
            if (!next_valid[port] && seq_entry[entry] == SEQ_IDLE) begin
              next_valid[port]   = 1'b1;
              next_id[port]      = SEQ_ID_W'(entry);
              seq_entry[entry]   = SEQ_LOOKUP;
              seq_line_of[entry] = $urandom_range(SEQ_LINES - 1, 0);
            end
          end
        end
      end
      seq_lookup_valid <= next_valid;
      seq_lookup_id    <= next_id;
      for (int unsigned port = 0; port < 2; port++) begin
        seq_lookup_addr[port] <= 40'h5000 + LINE_ADDR_W'(seq_line_of[next_id[port]]);
      end
      seq_release_valid <= 1'b0;
      if ($urandom_range(2, 0) == 0) begin
        int unsigned start;
        logic        found;
        start = $urandom_range(SEQ_ENTRIES - 1, 0);
        found = 1'b0;
        for (int unsigned step = 0; step < SEQ_ENTRIES; step++) begin
          int unsigned entry;
          entry = (start + step) % SEQ_ENTRIES;
          if (!found && seq_entry[entry] == SEQ_OWNER) begin
            found = 1'b1;
            seq_release_valid <= 1'b1;
            seq_release_id    <= SEQ_ID_W'(entry);
            seq_entry[entry] = SEQ_IDLE;
          end
        end
      end
      seq_cycles <= seq_cycles + 1;
      if (seq_result_valid != '0) last_progress = cycle;
      if (seq_cycles > SEQ_CYCLES + 200) begin
        if (seq_parks < 100) fail("sequencer check parked too rarely");
        seq_done <= 1'b1;
      end
    end
  end

  localparam logic [LINE_ADDR_W-1:0] LINE_A = 40'h100;
  localparam logic [LINE_ADDR_W-1:0] LINE_B = 40'h200;
  localparam logic [LINE_ADDR_W-1:0] LINE_C = 40'h0a0;
  localparam logic [LINE_ADDR_W-1:0] LINE_D = 40'h0c0;
  localparam logic [LINE_ADDR_W-1:0] LINE_E = 40'h0e0;
  localparam logic [LINE_ADDR_W-1:0] LINE_F = 40'h0f0;
  localparam logic [LINE_ADDR_W-1:0] LINE_G = 40'h0d0;
  localparam logic [LINE_ADDR_W-1:0] LINE_H = 40'h0b0;
  localparam logic [LINE_ADDR_W-1:0] LINE_X = 40'h0a8;
  localparam logic [LINE_ADDR_W-1:0] LINE_Y = 40'h0a4;
  localparam logic [ORD_SRC_W-1:0] ORDER_SOURCE = 6'd9;
  // lines 0x300 to 0x700 share one filter set (bank 0, set 0) of four ways
  localparam logic [LINE_ADDR_W-1:0] SET_BASE = 40'h300;
  localparam int unsigned WRR_READS = 4;
  // twice the floor, so the backlogged peer is above it
  localparam int unsigned FLOOR_READS = 8;
  // a line whose set holds no other record, and five lines of another empty set
  localparam logic [LINE_ADDR_W-1:0] LINE_HELD = 40'h03c;
  localparam logic [LINE_ADDR_W-1:0] EVICT_BASE = 40'h038;
  localparam logic [LINE_ADDR_W-1:0] LINE_SNOOPED = 40'h034;
  localparam int unsigned HELD_WAIT = 300;
  // lines 0x004 to 0x01c, each alone in its set, snooped while evictions of other lines are made
  localparam logic [LINE_ADDR_W-1:0] SWEEP_BASE = 40'h004;
  localparam int unsigned SWEEP_TRIALS = 7;
  // Sets with no record yet. The first SF_VB_HELD fill the held share of the victim buffer, the
  // others take one trial each of a snoop beside an eviction of its own line.
  localparam int unsigned EMPTY_TRIALS = 9;
  localparam int unsigned SPARE_SETS = SF_VB_HELD + EMPTY_TRIALS;
  localparam int unsigned EMPTY_OFFSET = 8;
  // Lines of bank 1, set 13, where the reads of the weight tests leave one record. A read of
  // the fifth line displaces the first while the three between are pinned.
  localparam logic [LINE_ADDR_W-1:0] PARK_SET[5] = '{40'h16c, 40'h26c, 40'h36c, 40'h46c, 40'h56c};
  localparam logic [LINE_ADDR_W-1:0] PARK_SET_OTHER[5] = '{
      40'h1016c, 40'h1026c, 40'h1036c, 40'h1046c, 40'h1056c};
  localparam int unsigned SPARE_LOW[33] = '{
      'h80, 'h84, 'h88, 'h8c, 'h90, 'h94, 'h98, 'h9c, 'hac, 'hb4, 'hb8, 'hbc, 'hc4, 'hc8, 'hcc,
      'hd4, 'hd8, 'hdc, 'he4, 'he8, 'hec, 'hf4, 'hf8, 'hfc, 'h20, 'h24, 'h28, 'h2c, 'h30, 'h70,
      'h74, 'h78, 'h7c};

  initial begin
    acb_msg_t  hn_request;
    acb_msg_t  msg;
    acb_msg_t  snoop;
    acb_beat_t beat;
    acb_msg_t  wr_go;
    acb_msg_t  grant;

    rst_n             = 1'b0;
    cycle             = 0;
    last_progress     = 0;
    recovery_done     = 1'b0;
    fence             = '0;
    fence_hold        = '0;
    step              = '0;
    steps             = '1;
    expiries          = 0;
    link_req_hold_set = '0;
    link_req_valid    = '0;
    link_req_msg      = '0;
    link_snp_in_valid = '0;
    link_snp_in_msg   = '0;
    link_rsp_in_valid = '0;
    link_rsp_in_msg   = '0;
    refuse_mark       = '0;
    idle_mark         = '0;
    refusals          = 0;
    link_dat_in_valid = '0;
    link_dat_in_beat  = '0;
    die_snp_in_valid  = 1'b0;
    die_snp_in_msg    = '0;
    die_rsp_in_valid  = '0;
    die_rsp_in_msg    = '0;
    die_dat_in_valid  = '0;
    die_dat_in_beat   = '0;
    die_req_ready     = '1;
    for (int unsigned link = 0; link < NP; link++) begin
      quota[link].floor = 9'd4;
      quota[link].cap   = 9'd16;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!sweep_done) @(posedge clk);
    last_progress = cycle;
    if (slice_of(LINE_A) != 1'b0 || slice_of(LINE_B) != 1'b0) fail("test lines not in slice 0");

    // remote read shared, no other holder: exclusive grant
    home_read(0, OP_RD_SHARED, 1, LINE_A, ST_E, 1, hn_request);
    finish_read(0, 1, LINE_A, ST_E, 1);
    $display("tb_home: read shared granted E");

    // read unique while peer 0 holds the line dirty: forwarded data, modified grant
    home_read(1, OP_RD_UNIQUE, 2, LINE_A, ST_E, 2, hn_request);
    wait_peer_snp(0, snoop);
    expect_msg("snoop of the owner", snoop, OP_SNP_UNIQUE, LINE_A);
    if (txn_unpack(snoop.txn).unit != UNIT_SNP) fail("snoop txn is not a snoop-engine id");
    msg              = make_msg(OP_SNP_RESP, snoop.txn, LINE_A);
    msg.state        = ST_I;
    msg.data_follows = 1'b1;
    msg.dirty        = 1'b1;
    fork
      send_link_rsp(0, msg);
      send_link_line(0, snoop.txn, 3);
    join
    finish_read(1, 2, LINE_A, ST_M, 3);
    $display("tb_home: read unique forwarded dirty data");

    // writeback from the owner reaches the home node
    send_link_req(1, make_msg(OP_WB_DIRTY, rt_txn(3), LINE_A));
    wait_peer_rsp(1, wr_go);
    expect_msg("write go to the writer", wr_go, OP_WR_GO, LINE_A);
    if (wr_go.txn != rt_txn(3)) fail("write go txn is not the request's");
    send_link_line(1, wr_go.rtxn, 4);
    wait_hn_req(hn_request);
    expect_msg("writeback to the home node", hn_request, OP_WB_DIRTY, LINE_A);
    if (hn_request.state != ST_I) fail("writeback state is not I");
    msg      = make_msg(OP_WR_GO, hn_request.txn, LINE_A);
    msg.rtxn = 12'h066;
    send_die_rsp(2, msg);
    for (int unsigned count = 0; count < 2; count++) begin
      wait_hn_dat(beat);
      if (beat.tag.txn != 12'h066 || beat.tag.agent != HN_AGENT) fail("write beat ids");
      if (beat.data != pattern(4, beat.tag.beat)) fail("write beat data");
    end
    send_die_rsp(0, make_msg(OP_COMP, hn_request.txn, LINE_A));
    wait_peer_rsp(1, msg);
    expect_msg("completion to the writer", msg, OP_COMP, LINE_A);
    if (msg.txn != rt_txn(3)) fail("completion txn is not the request's");
    $display("tb_home: writeback completed");

    // on-die snoop of a line peer 2 holds shared
    home_read(2, OP_RD_SHARED, 4, LINE_B, ST_S, 5, hn_request);
    finish_read(2, 4, LINE_B, ST_S, 5);
    repeat (20) @(posedge clk);
    msg = make_msg(OP_SNP_UNIQUE, 12'h077, LINE_B);
    send_die_snp(msg);
    wait_peer_snp(2, snoop);
    expect_msg("back snoop of the sharer", snoop, OP_SNP_UNIQUE, LINE_B);
    msg       = make_msg(OP_SNP_RESP, snoop.txn, LINE_B);
    msg.state = ST_I;
    send_link_rsp(2, msg);
    wait_hn_rsp(msg);
    expect_msg("snoop answer", msg, OP_SNP_RESP, LINE_B);
    if (msg.txn != 12'h077 || msg.agent != HN_AGENT) fail("snoop answer ids");
    if (msg.state != ST_I || msg.data_follows) fail("snoop answer state or data");
    $display("tb_home: on-die snoop answered I");

    // on-die snoop of a line with no record before recovery: poisoned data
    msg = make_msg(OP_SNP_SHARED, 12'h078, LINE_A);
    send_die_snp(msg);
    wait_hn_rsp(msg);
    expect_msg("snoop answer without record", msg, OP_SNP_RESP, LINE_A);
    if (msg.state != ST_I || !msg.data_follows) fail("no-record answer without poisoned data");
    for (int unsigned count = 0; count < 2; count++) begin
      wait_hn_dat(beat);
      if (!beat.tag.poison || beat.tag.txn != 12'h078) fail("no-record beat not poisoned");
    end
    $display("tb_home: on-die snoop without record poisoned");

    // read shared of a line another peer owns: the owner keeps it as O and its data is forwarded
    home_read(0, OP_RD_UNIQUE, 5, LINE_C, ST_E, 6, hn_request);
    finish_read(0, 5, LINE_C, ST_E, 6);
    home_read(1, OP_RD_SHARED, 6, LINE_C, ST_E, 7, hn_request);
    wait_peer_snp(0, snoop);
    expect_msg("snoop of the owner for a shared read", snoop, OP_SNP_SHARED, LINE_C);
    msg              = make_msg(OP_SNP_RESP, snoop.txn, LINE_C);
    msg.state        = ST_O;
    msg.data_follows = 1'b1;
    msg.dirty        = 1'b1;
    fork
      send_link_rsp(0, msg);
      send_link_line(0, snoop.txn, 8);
    join
    finish_read(1, 6, LINE_C, ST_S, 8);
    $display("tb_home: read shared forwarded the owner's data");

    // a fifth line in one filter set evicts a record and back-invalidates its holder
    for (int unsigned line = 0; line < 5; line++) begin
      home_read(0, OP_RD_SHARED, 8 + line, SET_BASE + LINE_ADDR_W'(line << 8), ST_S, 10 + line,
                hn_request);
      finish_read(0, 8 + line, SET_BASE + LINE_ADDR_W'(line << 8), ST_S, 10 + line);
    end
    wait_peer_snp(0, snoop);
    if (snoop.opcode != OP_SNP_INV) fail("eviction did not back-invalidate");
    if (snoop.addr[7:0] != SET_BASE[7:0] || snoop.addr == SET_BASE + 40'h400) begin
      fail("eviction of a line outside the set or of the new line");
    end
    msg       = make_msg(OP_SNP_RESP, snoop.txn, snoop.addr);
    msg.state = ST_I;
    send_link_rsp(0, msg);
    wait_hn_req(hn_request);
    expect_msg("eviction writeback", hn_request, OP_WB_CLEAN, snoop.addr);
    if (hn_request.state != ST_I) fail("eviction writeback state is not I");
    send_die_rsp(1, make_msg(OP_COMP, hn_request.txn, snoop.addr));
    $display("tb_home: eviction back-invalidated and wrote back clean");

    // an on-die snoop waits behind a read past its home-node grant until the requester acks
    home_read(2, OP_RD_SHARED, 20, LINE_D, ST_S, 20, hn_request);
    wait_peer_rsp(2, grant);
    expect_msg("grant before the held snoop", grant, OP_GRANT, LINE_D);
    expect_line_to_peer(2, rt_txn(20), 20);
    send_die_snp(make_msg(OP_SNP_UNIQUE, 12'h079, LINE_D));
    repeat (40) @(posedge clk);
    if (peer_snp_q[2].size() != 0 || hn_rsp_q.size() != 0) fail("snoop passed an unacked grant");
    send_link_rsp(2, make_msg(OP_ACK, grant.rtxn, LINE_D));
    wait_peer_snp(2, snoop);
    expect_msg("snoop after the ack", snoop, OP_SNP_UNIQUE, LINE_D);
    msg       = make_msg(OP_SNP_RESP, snoop.txn, LINE_D);
    msg.state = ST_I;
    send_link_rsp(2, msg);
    wait_hn_rsp(msg);
    expect_msg("answer of the held snoop", msg, OP_SNP_RESP, LINE_D);
    if (msg.txn != 12'h079 || msg.state != ST_I || msg.data_follows) fail("held snoop answer");
    $display("tb_home: on-die snoop waited for the requester's ack");

    // an on-die snoop meeting a peer writeback is answered from the writeback's data
    home_read(1, OP_RD_UNIQUE, 21, LINE_E, ST_E, 21, hn_request);
    finish_read(1, 21, LINE_E, ST_E, 21);
    send_link_req(1, make_msg(OP_WB_DIRTY, rt_txn(22), LINE_E));
    wait_peer_rsp(1, wr_go);
    expect_msg("write go before the snoop", wr_go, OP_WR_GO, LINE_E);
    send_link_line(1, wr_go.rtxn, 22);
    wait_hn_req(hn_request);
    expect_msg("writeback met by the snoop", hn_request, OP_WB_DIRTY, LINE_E);
    send_die_snp(make_msg(OP_SNP_UNIQUE, 12'h07a, LINE_E));
    wait_hn_rsp(msg);
    expect_msg("answer from the writeback", msg, OP_SNP_RESP, LINE_E);
    if (msg.txn != 12'h07a || msg.state != ST_I || !msg.data_follows || !msg.dirty) begin
      fail("snoop meeting a writeback not answered with its dirty data");
    end
    for (int unsigned count = 0; count < 2; count++) begin
      wait_hn_dat(beat);
      if (beat.tag.txn != 12'h07a || beat.data != pattern(22, beat.tag.beat)) begin
        fail("snoop answer does not carry the writeback data");
      end
    end
    msg      = make_msg(OP_WR_GO, hn_request.txn, LINE_E);
    msg.rtxn = 12'h067;
    send_die_rsp(0, msg);
    for (int unsigned count = 0; count < 2; count++) begin
      wait_hn_dat(beat);
      if (beat.tag.txn != 12'h067) fail("stale writeback beat ids");
    end
    send_die_rsp(0, make_msg(OP_COMP, hn_request.txn, LINE_E));
    wait_peer_rsp(1, msg);
    expect_msg("completion of the stale writeback", msg, OP_COMP, LINE_E);
    $display("tb_home: on-die snoop answered from a writeback");

    // device read: no snoop-filter access and no ack
    send_link_req(0, make_msg(OP_RD_DEVICE, rt_txn(30), LINE_F));
    wait_hn_req(hn_request);
    expect_msg("device read to the home node", hn_request, OP_RD_DEVICE, LINE_F);
    if (!hn_request.device) fail("device read without the device flag");
    msg              = make_msg(OP_GRANT, hn_request.txn, LINE_F);
    msg.rtxn         = 12'h068;
    msg.data_follows = 1'b1;
    fork
      send_die_rsp(1, msg);
      send_die_line(2, hn_request.txn, 30);
    join
    wait_peer_rsp(0, msg);
    expect_msg("device grant", msg, OP_GRANT, LINE_F);
    if (msg.state != ST_I || msg.txn != rt_txn(30)) fail("device grant state or txn");
    expect_line_to_peer(0, rt_txn(30), 30);
    $display("tb_home: device read granted");

    // device write with partial byte enables, passed on to the home node
    send_link_req(2, make_msg(OP_WR_DEVICE, rt_txn(31), LINE_F));
    wait_peer_rsp(2, wr_go);
    expect_msg("device write go", wr_go, OP_WR_GO, LINE_F);
    for (int unsigned index = 0; index < 2; index++) begin
      @(negedge clk);
      link_dat_in_valid[2]            = 1'b1;
      link_dat_in_beat[2]             = '0;
      link_dat_in_beat[2].tag.txn     = wr_go.rtxn;
      link_dat_in_beat[2].tag.beat    = index[0];
      link_dat_in_beat[2].tag.byte_en = 32'h0000_ff0f;
      link_dat_in_beat[2].data        = pattern(31, index);
      @(posedge clk);
      while (!link_dat_in_ready[2]) @(posedge clk);
    end
    @(negedge clk);
    link_dat_in_valid[2] = 1'b0;
    wait_hn_req(hn_request);
    expect_msg("device write to the home node", hn_request, OP_WR_DEVICE, LINE_F);
    msg      = make_msg(OP_WR_GO, hn_request.txn, LINE_F);
    msg.rtxn = 12'h069;
    send_die_rsp(0, msg);
    for (int unsigned count = 0; count < 2; count++) begin
      wait_hn_dat(beat);
      if (beat.tag.txn != 12'h069 || beat.tag.byte_en != 32'h0000_ff0f || beat.data != pattern(
              31, beat.tag.beat
          )) begin
        fail("device write beat ids, enables or data");
      end
    end
    send_die_rsp(0, make_msg(OP_COMP, hn_request.txn, LINE_F));
    wait_peer_rsp(2, msg);
    expect_msg("device write completion", msg, OP_COMP, LINE_F);
    $display("tb_home: device write completed");

    // two reads of one line in back-to-back cycles: the second parks until the first frees
    fork
      send_link_req(0, make_msg(OP_RD_UNIQUE, rt_txn(40), LINE_G));
      send_link_req(1, make_msg(OP_RD_UNIQUE, rt_txn(41), LINE_G));
    join
    wait_hn_req(hn_request);
    expect_msg("first conflicting read", hn_request, OP_RD_UNIQUE, LINE_G);
    repeat (30) @(posedge clk);
    if (hn_req_q.size() != 0) fail("second read passed the owner of its line");
    msg              = make_msg(OP_GRANT, hn_request.txn, LINE_G);
    msg.rtxn         = 12'h06a;
    msg.state        = ST_E;
    msg.data_follows = 1'b1;
    fork
      send_die_rsp(0, msg);
      send_die_line(0, hn_request.txn, 40);
    join
    wait_hn_rsp(msg);
    expect_msg("ack of the first read", msg, OP_ACK, LINE_G);
    finish_read(0, 40, LINE_G, ST_E, 40);
    wait_hn_req(hn_request);
    expect_msg("second conflicting read", hn_request, OP_RD_UNIQUE, LINE_G);
    msg              = make_msg(OP_GRANT, hn_request.txn, LINE_G);
    msg.rtxn         = 12'h06b;
    msg.state        = ST_E;
    msg.data_follows = 1'b1;
    fork
      send_die_rsp(1, msg);
      send_die_line(1, hn_request.txn, 41);
    join
    wait_hn_rsp(msg);
    wait_peer_snp(0, snoop);
    expect_msg("snoop of the first reader", snoop, OP_SNP_UNIQUE, LINE_G);
    msg       = make_msg(OP_SNP_RESP, snoop.txn, LINE_G);
    msg.state = ST_I;
    send_link_rsp(0, msg);
    finish_read(1, 41, LINE_G, ST_E, 41);
    $display("tb_home: conflicting reads served in order");

    // shared read meeting a crossing writeback: the reader takes the dirty data as owner
    home_read(0, OP_RD_UNIQUE, 50, LINE_H, ST_E, 50, hn_request);
    finish_read(0, 50, LINE_H, ST_E, 50);
    home_read(1, OP_RD_SHARED, 51, LINE_H, ST_E, 51, hn_request);
    wait_peer_snp(0, snoop);
    expect_msg("snoop of the writing owner", snoop, OP_SNP_SHARED, LINE_H);
    msg              = make_msg(OP_SNP_RESP, snoop.txn, LINE_H);
    msg.state        = ST_I;
    msg.data_follows = 1'b1;
    msg.dirty        = 1'b1;
    fork
      send_link_rsp(0, msg);
      send_link_line(0, snoop.txn, 52);
    join
    finish_read(1, 51, LINE_H, ST_M, 52);
    home_read(2, OP_RD_SHARED, 52, LINE_H, ST_M, 53, hn_request);
    wait_peer_snp(1, snoop);
    expect_msg("snoop of the new owner", snoop, OP_SNP_SHARED, LINE_H);
    msg              = make_msg(OP_SNP_RESP, snoop.txn, LINE_H);
    msg.state        = ST_O;
    msg.data_follows = 1'b1;
    msg.dirty        = 1'b1;
    fork
      send_link_rsp(1, msg);
      send_link_line(1, snoop.txn, 54);
    join
    finish_read(2, 52, LINE_H, ST_S, 54);
    $display("tb_home: crossing writeback made the shared reader the owner");

    // clean unique of a present requester after a modified home-node grant completes as M
    home_read(1, OP_CLEAN_UNIQUE, 53, LINE_H, ST_M, 55, hn_request);
    wait_peer_snp(2, snoop);
    expect_msg("snoop of the other sharer", snoop, OP_SNP_UNIQUE, LINE_H);
    msg       = make_msg(OP_SNP_RESP, snoop.txn, LINE_H);
    msg.state = ST_I;
    send_link_rsp(2, msg);
    wait_peer_rsp(1, msg);
    expect_msg("completion of the clean unique", msg, OP_COMP, LINE_H);
    if (msg.state != ST_M || msg.data_follows) begin
      fail($sformatf(
           "clean unique completed %s with data %0d, expected M without data",
           msg.state.name(),
           msg.data_follows
           ));
    end
    send_link_rsp(1, make_msg(OP_ACK, msg.rtxn, LINE_H));
    $display("tb_home: clean unique completed modified");

    // backlogged reads of every peer reach the home node in weighted round-robin order
    begin
      logic        [LINE_ADDR_W-1:0] lines      [NP][WRR_READS];
      int unsigned                   backlog    [NP];
      int unsigned                   peer_weight[NP];
      int unsigned                   current;
      int unsigned                   used;
      int unsigned                   expected;
      int unsigned                   peer;
      logic        [LINE_ADDR_W-1:0] candidate;

      // sets that the earlier tests leave empty, so no allocation evicts
      candidate = 40'h8040;
      for (int unsigned link = 0; link < NP; link++) begin
        for (int unsigned read = 0; read < WRR_READS; read++) begin
          while (slice_of(candidate) != 1'b0) candidate++;
          lines[link][read] = candidate;
          candidate++;
        end
        backlog[link]     = WRR_READS;
        peer_weight[link] = (weight[link] == '0) ? 1 : int'(weight[link]);
      end

      die_req_ready = 1'b0;
      for (int unsigned read = 0; read < WRR_READS; read++) begin
        for (int unsigned link = 0; link < NP; link++) begin
          send_link_req(link, make_msg(OP_RD_SHARED, rt_txn(60 + link * WRR_READS + read),
                                       lines[link][read]));
        end
      end
      repeat (40) @(posedge clk);
      @(negedge clk);
      die_req_ready = 1'b1;

      current = 0;
      used    = 0;
      for (int unsigned request = 0; request < NP * WRR_READS; request++) begin
        if (backlog[current] == 0 || used == peer_weight[current]) begin
          do current = (current + 1) % NP; while (backlog[current] == 0);
          used = 0;
        end
        expected = current;
        used++;
        backlog[current]--;

        wait_hn_req(hn_request);
        peer = NP;
        for (int unsigned link = 0; link < NP; link++) begin
          for (int unsigned read = 0; read < WRR_READS; read++) begin
            if (hn_request.addr == lines[link][read]) peer = link;
          end
        end
        if (peer != expected) begin
          fail($sformatf("home-node request %0d for peer %0d, expected peer %0d", request, peer,
                         expected));
        end
        grant              = make_msg(OP_GRANT, hn_request.txn, hn_request.addr);
        grant.rtxn         = 12'h0a0 + TXN_W'(request);
        grant.state        = ST_E;
        grant.data_follows = 1'b1;
        fork
          send_die_rsp(0, grant);
          send_die_line(1, hn_request.txn, 100 + request);
        join
        wait_hn_rsp(msg);
        expect_msg("ack to the home node", msg, OP_ACK, hn_request.addr);
        wait_peer_rsp(peer, msg);
        expect_msg("grant to the requester", msg, OP_GRANT, hn_request.addr);
        expect_line_to_peer(peer, msg.txn, 100 + request);
        send_link_rsp(peer, make_msg(OP_ACK, msg.rtxn, hn_request.addr));
      end
    end
    $display("tb_home: home-node requests followed the peer weights");

    // a read of a peer within its floor goes to the home node ahead of a backlog above the floor
    begin
      logic        [LINE_ADDR_W-1:0] lines[FLOOR_READS+1];
      logic        [LINE_ADDR_W-1:0] candidate;
      int unsigned                   peer;

      candidate = 40'h9040;
      for (int unsigned read = 0; read <= FLOOR_READS; read++) begin
        while (slice_of(candidate) != 1'b0) candidate++;
        lines[read] = candidate;
        candidate++;
      end

      die_req_ready = 1'b0;
      for (int unsigned read = 0; read < FLOOR_READS; read++) begin
        send_link_req(0, make_msg(OP_RD_SHARED, rt_txn(80 + read), lines[read]));
      end
      repeat (40) @(posedge clk);
      send_link_req(1, make_msg(OP_RD_SHARED, rt_txn(80 + FLOOR_READS), lines[FLOOR_READS]));
      repeat (40) @(posedge clk);
      @(negedge clk);
      die_req_ready = 1'b1;

      for (int unsigned request = 0; request <= FLOOR_READS; request++) begin
        wait_hn_req(hn_request);
        peer = (hn_request.addr == lines[FLOOR_READS]) ? 1 : 0;
        if ((request == 0) != (peer == 1)) begin
          fail($sformatf("home-node request %0d for peer %0d, the read within the floor goes first",
                         request, peer));
        end
        grant              = make_msg(OP_GRANT, hn_request.txn, hn_request.addr);
        grant.rtxn         = 12'h0c0 + TXN_W'(request);
        grant.state        = ST_E;
        grant.data_follows = 1'b1;
        fork
          send_die_rsp(0, grant);
          send_die_line(1, hn_request.txn, 200 + request);
        join
        wait_hn_rsp(msg);
        expect_msg("ack to the home node", msg, OP_ACK, hn_request.addr);
        wait_peer_rsp(peer, msg);
        expect_msg("grant to the requester", msg, OP_GRANT, hn_request.addr);
        expect_line_to_peer(peer, msg.txn, 200 + request);
        send_link_rsp(peer, make_msg(OP_ACK, msg.rtxn, hn_request.addr));
      end
    end
    $display("tb_home: a read within its peer's floor passed the backlog above another floor");

    // peer 0 shares a line before its fence, for the hold below
    if (slice_of(LINE_HELD) != 1'b0 || slice_of(EVICT_BASE) != 1'b0 || slice_of(LINE_SNOOPED) != 1'b0) begin
      fail("hold lines not in slice 0");
    end
    home_read(0, OP_RD_SHARED, 81, LINE_HELD, ST_S, 81, hn_request);
    finish_read(0, 81, LINE_HELD, ST_S, 81);
    home_read(0, OP_RD_SHARED, 89, LINE_SNOOPED, ST_S, 89, hn_request);
    finish_read(0, 89, LINE_SNOOPED, ST_S, 89);
    for (int unsigned set_number = 0; set_number < SPARE_SETS; set_number++) begin
      for (int unsigned way = 0; way < 4; way++) begin
        home_read(0, OP_RD_SHARED, 200 + 4 * set_number + way, spare_line(set_number, way), ST_S,
                  200 + 4 * set_number + way, hn_request);
        finish_read(0, 200 + 4 * set_number + way, spare_line(set_number, way), ST_S,
                    200 + 4 * set_number + way);
      end
    end
    for (int unsigned trial = 0; trial < SWEEP_TRIALS; trial++) begin
      home_read(0, OP_RD_SHARED, 90 + trial, SWEEP_BASE + LINE_ADDR_W'(4 * trial), ST_S, 90 + trial,
                hn_request);
      finish_read(0, 90 + trial, SWEEP_BASE + LINE_ADDR_W'(4 * trial), ST_S, 90 + trial);
    end

    // ordered writes of one source, the later one waiting for its number when its peer is fenced
    begin
      acb_msg_t    write;
      acb_msg_t    late_go;
      logic [ 1:0] ended;
      int unsigned start;

      if (slice_of(LINE_X) != 1'b0 || slice_of(LINE_Y) != 1'b0) fail("order lines not in slice 0");

      // number 0 goes in turn
      write         = make_msg(OP_WR_DEVICE, rt_txn(50), LINE_X);
      write.ordered = 1'b1;
      write.ord_src = ORDER_SOURCE;
      write.ord_seq = 8'd0;
      send_link_req(0, write);
      wait_peer_rsp(0, wr_go);
      expect_msg("ordered write go", wr_go, OP_WR_GO, LINE_X);
      send_link_line(0, wr_go.rtxn, 50);
      wait_hn_req(hn_request);
      expect_msg("ordered write to the home node", hn_request, OP_WR_DEVICE, LINE_X);
      if (hn_request.ordered) fail("ordered write reached the home node marked ordered");
      msg      = make_msg(OP_WR_GO, hn_request.txn, LINE_X);
      msg.rtxn = 12'h06c;
      send_die_rsp(0, msg);
      for (int unsigned count = 0; count < 2; count++) begin
        wait_hn_dat(beat);
        if (beat.tag.txn != 12'h06c || beat.data != pattern(50, beat.tag.beat)) begin
          fail("ordered write beat ids or data");
        end
      end
      send_die_rsp(0, make_msg(OP_COMP, hn_request.txn, LINE_X));
      wait_peer_rsp(0, msg);
      expect_msg("ordered write completion", msg, OP_COMP, LINE_X);
      if (msg.resp != RESP_OK) fail("ordered write completed with an error");

      // number 1 gets no data, number 2 has its data and waits for its turn
      write.txn     = rt_txn(51);
      write.ord_seq = 8'd1;
      send_link_req(0, write);
      wait_peer_rsp(0, wr_go);
      expect_msg("write go of number 1", wr_go, OP_WR_GO, LINE_X);
      write.txn     = rt_txn(52);
      write.addr    = LINE_Y;
      write.ord_seq = 8'd2;
      send_link_req(0, write);
      wait_peer_rsp(0, late_go);
      expect_msg("write go of number 2", late_go, OP_WR_GO, LINE_Y);
      send_link_line(0, late_go.rtxn, 52);
      repeat (100) @(posedge clk);
      if (hn_req_q.size() != 0) fail("ordered write passed its predecessor");

      // fence ends both with an error and nothing to the home node
      @(negedge clk);
      fence[0] = 1'b1;
      ended    = '0;
      for (int unsigned count = 0; count < 2; count++) begin
        wait_peer_rsp(0, msg);
        if (msg.opcode != OP_COMP || msg.resp != RESP_ERR) fail("fenced write not ended with an error");
        if (msg.txn == rt_txn(51)) begin
          ended[0] = 1'b1;
        end else if (msg.txn == rt_txn(52)) begin
          ended[1] = 1'b1;
        end
      end
      if (ended != 2'b11) fail("fenced writes ended with the wrong txns");

      // entries free
      start = cycle;
      while (!(&dut.u_ht.idle)) begin
        @(posedge clk);
        if (cycle - start > 200) fail("home entries of the fenced writes not freed");
      end
      if (hn_req_q.size() != 0) fail("fenced ordered write reached the home node");

      // both lines are served for other peers
      home_read(1, OP_RD_SHARED, 53, LINE_Y, ST_E, 53, hn_request);
      finish_read(1, 53, LINE_Y, ST_E, 53);
      home_read(2, OP_RD_SHARED, 54, LINE_X, ST_E, 54, hn_request);
      finish_read(2, 54, LINE_X, ST_E, 54);
    end
    $display("tb_home: fence ended the ordered writes waiting for data or their number");

    // A read of peer 1 and an on-die snoop, each held for the fenced peer 0, which their records
    // list. An eviction of another line leaves both sets alone, and a read of the read's line by
    // peer 2 with an empty set ends the read's wait.
    begin
      acb_msg_t                  evict_snoop;
      int unsigned               start;
      int                        offset;
      int                        evict_delay;
      int                        push_delay;
      logic                      drained;
      int unsigned               held_snoops[$];
      logic [SWEEP_TRIALS:0]     answered;

      @(negedge clk);
      fence_hold[0]        = 1'b1;
      link_req_hold_set[1] = 3'b001;
      home_read(1, OP_RD_SHARED, 82, LINE_HELD, ST_S, 82, hn_request);
      link_req_hold_set[1] = '0;
      repeat (100) @(posedge clk);
      if (peer_rsp_q[1].size() != 0) fail("read passed the hold of a peer its record lists");
      send_die_snp(make_msg(OP_SNP_SHARED, 12'h07b, LINE_SNOOPED));
      repeat (100) @(posedge clk);
      if (hn_rsp_q.size() != 0) fail("on-die snoop passed the hold of a peer its record lists");
      last_progress = cycle;

      // eviction of another line
      for (int unsigned line = 0; line < 5; line++) begin
        home_read(2, OP_RD_SHARED, 83 + line, EVICT_BASE + LINE_ADDR_W'(line << 8), ST_S, 83 + line,
                  hn_request);
        finish_read(2, 83 + line, EVICT_BASE + LINE_ADDR_W'(line << 8), ST_S, 83 + line);
      end
      wait_peer_snp(2, evict_snoop);
      if (evict_snoop.opcode != OP_SNP_INV || evict_snoop.addr[7:0] != EVICT_BASE[7:0]) begin
        fail("eviction of the full set did not back-invalidate one of its lines");
      end
      msg       = make_msg(OP_SNP_RESP, evict_snoop.txn, evict_snoop.addr);
      msg.state = ST_I;
      send_link_rsp(2, msg);
      wait_hn_req(msg);
      expect_msg("eviction writeback beside the held read", msg, OP_WB_CLEAN, evict_snoop.addr);
      send_die_rsp(1, make_msg(OP_COMP, msg.txn, evict_snoop.addr));
      repeat (100) @(posedge clk);
      if (peer_rsp_q[1].size() != 0) fail("an eviction of another line ended the hold of a read");
      if (hn_rsp_q.size() != 0) fail("an eviction of another line ended the hold of an on-die snoop");
      last_progress = cycle;

      // peer 2 reads the line with an empty set while peer 0 stays held
      send_link_req(2, make_msg(OP_RD_SHARED, rt_txn(88), LINE_HELD));
      start = cycle;
      while (peer_rsp_q[1].size() == 0 && cycle - start < HELD_WAIT) @(posedge clk);
      if (peer_rsp_q[1].size() == 0) begin
        fail("a read with an empty set of the same line did not end the hold of the older read");
      end
      finish_read(1, 82, LINE_HELD, ST_S, 82);
      wait_hn_req(hn_request);
      expect_msg("read of the line after the held one", hn_request, OP_RD_SHARED, LINE_HELD);
      grant              = make_msg(OP_GRANT, hn_request.txn, LINE_HELD);
      grant.rtxn         = 12'h0a8;
      grant.state        = ST_S;
      grant.data_follows = 1'b1;
      fork
        send_die_rsp(0, grant);
        send_die_line(1, hn_request.txn, 88);
      join
      wait_hn_rsp(msg);
      expect_msg("ack of the later read", msg, OP_ACK, LINE_HELD);
      finish_read(2, 88, LINE_HELD, ST_S, 88);
      if (hn_rsp_q.size() != 0) fail("the on-die snoop left before the hold ended");

      // More held snoops, each set aside near the cycle in which an eviction of another line is
      // made. The first trial measures both delays, the others step the snoop across the eviction.
      offset = 0;
      for (int unsigned trial = 0; trial < SWEEP_TRIALS; trial++) begin
        logic [LINE_ADDR_W-1:0] line;
        int unsigned            sent_at;
        line = EVICT_BASE + LINE_ADDR_W'((5 + trial) << 8);
        if (trial != 0) offset = evict_delay - push_delay + int'(trial) - SWEEP_TRIALS / 2 - 1;
        fork
          begin
            if (offset < 0) repeat (-offset) @(posedge clk);
            @(posedge clk);
            sent_at = cycle;
            home_read(2, OP_RD_SHARED, 100 + trial, line, ST_S, 100 + trial, hn_request);
          end
          begin
            int unsigned snoop_at;
            if (offset > 0) repeat (offset) @(posedge clk);
            @(posedge clk);
            snoop_at = cycle;
            send_die_snp(make_msg(OP_SNP_SHARED, 12'h0c0 + TXN_W'(trial),
                                  SWEEP_BASE + LINE_ADDR_W'(4 * trial)));
            while (push_seen_at < snoop_at && cycle - snoop_at < 100) @(posedge clk);
            if (trial == 0) push_delay = int'(push_seen_at) - int'(snoop_at);
          end
        join
        finish_read(2, 100 + trial, line, ST_S, 100 + trial);
        wait_peer_snp(2, evict_snoop);
        if (evict_snoop.opcode != OP_SNP_INV || evict_snoop.addr[7:0] != EVICT_BASE[7:0]) begin
          fail("a read of the full set did not back-invalidate one of its lines");
        end
        if (trial == 0) evict_delay = int'(evict_seen_at) - int'(sent_at);
        $display("tb_home: snoop %0d set aside %0d cycles after the eviction", trial,
                 int'(push_seen_at) - int'(evict_seen_at));
        msg       = make_msg(OP_SNP_RESP, evict_snoop.txn, evict_snoop.addr);
        msg.state = ST_I;
        send_link_rsp(2, msg);
        wait_hn_req(msg);
        expect_msg("eviction writeback beside a held snoop", msg, OP_WB_CLEAN, evict_snoop.addr);
        send_die_rsp(1, make_msg(OP_COMP, msg.txn, evict_snoop.addr));
        repeat (20) @(posedge clk);
        if (hn_rsp_q.size() != 0) begin
          fail($sformatf("an eviction of another line ended the hold of an on-die snoop sent %0d cycles after the read",
                         offset));
        end
        last_progress = cycle;
      end

      // Every way of a set lists the held peer, so a read of a new line displaces a record of
      // the held peer, and those evictions fill the held share.
      for (int unsigned set_number = 0; set_number < SF_VB_HELD; set_number++) begin
        home_read(2, OP_RD_SHARED, 330 + set_number, spare_line(set_number, 4), ST_S, 330 + set_number,
                  hn_request);
        finish_read(2, 330 + set_number, spare_line(set_number, 4), ST_S, 330 + set_number);
      end
      repeat (50) @(posedge clk);
      if (hn_req_q.size() != 0 || peer_snp_q[1].size() != 0 || peer_snp_q[2].size() != 0) begin
        fail("an eviction over a record of the held peer went on during the hold");
      end

      // A new line in a set whose ways all list the held peer, and an on-die snoop of way 0 sent at
      // steps around the read. The eviction has an empty set now that the share is full. Where
      // it displaces way 0, the snoop must not wait for the hold, and otherwise it must.
      for (int unsigned trial = 0; trial < EMPTY_TRIALS; trial++) begin
        int unsigned            set_number;
        logic [LINE_ADDR_W-1:0] line;
        logic                   answered_now;
        logic                   evicted;
        set_number = SF_VB_HELD + trial;
        line       = spare_line(set_number, 0);
        offset     = EMPTY_OFFSET + int'(trial) - EMPTY_TRIALS / 2;
        fork
          begin
            if (offset < 0) repeat (-offset) @(posedge clk);
            @(posedge clk);
            home_read(2, OP_RD_SHARED, 400 + trial, spare_line(set_number, 4), ST_S, 400 + trial,
                      hn_request);
          end
          begin
            if (offset > 0) repeat (offset) @(posedge clk);
            @(posedge clk);
            send_die_snp(make_msg(OP_SNP_SHARED, 12'h0d0 + TXN_W'(trial), line));
          end
        join
        finish_read(2, 400 + trial, spare_line(set_number, 4), ST_S, 400 + trial);
        serve_home(12'h0d0 + TXN_W'(trial), HELD_WAIT, answered_now);
        evicted = writebacks.exists(line);
        $display("tb_home: snoop %0d sent %0d cycles after the read, line evicted %b, answered %b, set aside %0d cycles after the eviction",
                 trial, offset, evicted, answered_now, int'(push_seen_at) - int'(evict_seen_at));
        if (evicted && !answered_now) begin
          fail($sformatf("snoop %0d waited for the hold although an eviction of its line had an empty set",
                         trial));
        end else if (!evicted && answered_now) begin
          fail($sformatf("snoop %0d of a line that lists the held peer left during the hold", trial));
        end else if (evicted && snoop_answers[12'h0d0+TXN_W'(trial)] != line) begin
          fail($sformatf("snoop %0d answered for another line", trial));
        end
        if (!evicted) held_snoops.push_back(trial);
      end

      // hold ends, the snoops are answered without snooping the fenced peer
      @(negedge clk);
      fence_hold[0] = 1'b0;
      answered      = '0;
      for (int unsigned count = 0; count <= SWEEP_TRIALS; count++) begin
        logic [TXN_W-1:0] txn;
        logic             seen;
        txn = (count == SWEEP_TRIALS) ? 12'h07b : 12'h0c0 + TXN_W'(count);
        serve_home(txn, 2 * HELD_WAIT, seen);
        if (seen && snoop_answers[txn] == ((count == SWEEP_TRIALS) ? LINE_SNOOPED
                                           : SWEEP_BASE + LINE_ADDR_W'(4 * count))) begin
          answered[count] = 1'b1;
        end
      end
      if (answered != '1) fail("held snoops answered with the wrong txns or lines");
      foreach (held_snoops[k]) begin
        logic [TXN_W-1:0] txn;
        logic             seen;
        txn = 12'h0d0 + TXN_W'(held_snoops[k]);
        serve_home(txn, 2 * HELD_WAIT, seen);
        if (!seen || snoop_answers[txn] != spare_line(SF_VB_HELD + held_snoops[k], 0)) begin
          fail($sformatf("snoop %0d not answered for its line after the hold", held_snoops[k]));
        end
      end

      // writebacks of the held evictions
      serve_home(12'h07b, 300, drained);
    end
    $display("tb_home: held read kept its set past another line's eviction, narrowed by a read of its line");

    // The home node never answers a read until its wait has expired at the third step of the HN
    // limit. The peer gets an error COMP, and the late grant is acknowledged and goes no further.
    begin
      logic [LINE_ADDR_W-1:0] line;
      int unsigned            seen;
      int unsigned            start;
      line = 40'h7f0;
      seen = expiries;
      steps[WAIT_HN] = WAIT_COUNT_W'(3);
      send_link_req(1, make_msg(OP_RD_SHARED, rt_txn(60), line));
      wait_hn_req(hn_request);
      expect_msg("home-node read of the silent node", hn_request, OP_RD_SHARED, line);
      for (int unsigned boundary = 1; boundary <= 3; boundary++) begin
        @(negedge clk);
        step[WAIT_HN] = 1'b1;
        @(negedge clk);
        step[WAIT_HN] = 1'b0;
        repeat (6) @(negedge clk);
        if (expiries - seen != ((boundary == 3) ? 1 : 0)) begin
          fail($sformatf("HN wait: %0d expiries after %0d step boundaries", expiries - seen, boundary));
        end
        last_progress = cycle;
      end
      if (expiry_peers != '0 || expiry_addr != line || expiry_txn != hn_request.txn) begin
        fail($sformatf("HN wait expired with peers %b line %h txn %h", expiry_peers, expiry_addr,
                       expiry_txn));
      end
      wait_peer_rsp(1, msg);
      expect_msg("error completion after the HN wait", msg, OP_COMP, line);
      if (msg.resp != RESP_ERR || msg.txn != rt_txn(60)) fail("HN wait not ended with an error");

      grant              = make_msg(OP_GRANT, hn_request.txn, line);
      grant.rtxn         = 12'h0e7;
      grant.state        = ST_E;
      grant.data_follows = 1'b1;
      fork
        send_die_rsp(0, grant);
        send_die_line(1, hn_request.txn, 60);
      join
      wait_hn_rsp(msg);
      expect_msg("ack of the late grant", msg, OP_ACK, line);
      if (msg.txn != grant.rtxn) fail("ack of the late grant does not echo it");
      start = cycle;
      while (!(&dut.u_ht.idle)) begin
        @(posedge clk);
        if (cycle - start > 200) fail("home entry of the late grant not freed");
      end
      repeat (20) @(posedge clk);
      if (peer_rsp_q[1].size() != 0 || peer_dat_q[1].size() != 0) begin
        fail("late grant passed on to the peer");
      end
      steps = '1;
    end
    $display("tb_home: HN wait expired, error to the peer, late grant acknowledged");

    // an error COMP from the home node is passed on, with no snoop and no record
    begin
      logic [LINE_ADDR_W-1:0] line;
      line = 40'h7e0;
      send_link_req(1, make_msg(OP_RD_SHARED, rt_txn(61), line));
      wait_hn_req(hn_request);
      expect_msg("home-node read refused", hn_request, OP_RD_SHARED, line);
      msg      = make_msg(OP_COMP, hn_request.txn, line);
      msg.resp = RESP_ERR;
      send_die_rsp(0, msg);
      wait_peer_rsp(1, msg);
      expect_msg("error completion from the home node", msg, OP_COMP, line);
      if (msg.resp != RESP_ERR || msg.txn != rt_txn(61) || msg.data_follows) begin
        fail("error COMP of the home node not passed on");
      end
      repeat (20) @(posedge clk);
      if (hn_rsp_q.size() != 0) fail("refused read acknowledged to the home node");
      home_read(2, OP_RD_SHARED, 62, line, ST_E, 62, hn_request);
      finish_read(2, 62, line, ST_E, 62);
      if (peer_snp_q[1].size() != 0) fail("refused read left a record of its peer");
    end
    $display("tb_home: error COMP of the home node passed on without a record");

    // a sharer's WB_CLEAN takes it out of the record, with a COMP and nothing to the home node
    begin
      logic [LINE_ADDR_W-1:0] line;
      line = 40'h7d0;
      home_read(2, OP_RD_SHARED, 64, line, ST_S, 64, hn_request);
      finish_read(2, 64, line, ST_S, 64);
      repeat (20) @(posedge clk);
      send_link_req(2, make_msg(OP_WB_CLEAN, rt_txn(65), line));
      wait_peer_rsp(2, msg);
      expect_msg("completion of the clean writeback", msg, OP_COMP, line);
      if (msg.resp != RESP_OK || msg.txn != rt_txn(65)) fail("clean writeback not completed");
      repeat (20) @(posedge clk);
      if (hn_req_q.size() != 0) fail("clean writeback of a peer reached the home node");
      msg = make_msg(OP_SNP_UNIQUE, 12'h079, line);
      send_die_snp(msg);
      wait_hn_rsp(msg);
      expect_msg("snoop answer after the clean writeback", msg, OP_SNP_RESP, line);
      if (msg.txn != 12'h079 || msg.data_follows) fail("snoop answer after the clean writeback");
      if (peer_snp_q[2].size() != 0) fail("peer snooped after its clean writeback");
    end
    $display("tb_home: clean writeback of a sharer completed without the home node");

    // the owner writes back while another peer shares the line: state S to the home node
    begin
      logic [LINE_ADDR_W-1:0] line;
      line = 40'h7c0;
      home_read(1, OP_RD_UNIQUE, 66, line, ST_E, 66, hn_request);
      finish_read(1, 66, line, ST_E, 66);
      home_read(2, OP_RD_SHARED, 67, line, ST_E, 67, hn_request);
      wait_peer_snp(1, snoop);
      expect_msg("snoop of the owner before its writeback", snoop, OP_SNP_SHARED, line);
      msg              = make_msg(OP_SNP_RESP, snoop.txn, line);
      msg.state        = ST_O;
      msg.data_follows = 1'b1;
      msg.dirty        = 1'b1;
      fork
        send_link_rsp(1, msg);
        send_link_line(1, snoop.txn, 68);
      join
      finish_read(2, 67, line, ST_S, 68);

      send_link_req(1, make_msg(OP_WB_DIRTY, rt_txn(69), line));
      wait_peer_rsp(1, wr_go);
      expect_msg("write go to the owner", wr_go, OP_WR_GO, line);
      send_link_line(1, wr_go.rtxn, 69);
      wait_hn_req(hn_request);
      expect_msg("writeback beside a sharer", hn_request, OP_WB_DIRTY, line);
      if (hn_request.state != ST_S) fail("writeback beside a sharer not sent as S");
      msg      = make_msg(OP_WR_GO, hn_request.txn, line);
      msg.rtxn = 12'h0e9;
      send_die_rsp(2, msg);
      for (int unsigned count = 0; count < 2; count++) begin
        wait_hn_dat(beat);
        if (beat.data != pattern(69, beat.tag.beat)) fail("writeback beside a sharer: beat data");
      end
      send_die_rsp(0, make_msg(OP_COMP, hn_request.txn, line));
      wait_peer_rsp(1, msg);
      expect_msg("completion of the writeback beside a sharer", msg, OP_COMP, line);

      // the record keeps the sharer alone
      msg = make_msg(OP_SNP_UNIQUE, 12'h07a, line);
      send_die_snp(msg);
      wait_peer_snp(2, snoop);
      expect_msg("snoop of the remaining sharer", snoop, OP_SNP_UNIQUE, line);
      msg       = make_msg(OP_SNP_RESP, snoop.txn, line);
      msg.state = ST_I;
      send_link_rsp(2, msg);
      wait_hn_rsp(msg);
      expect_msg("snoop answer after the writeback", msg, OP_SNP_RESP, line);
      if (peer_snp_q[1].size() != 0) fail("former owner snooped after its writeback");
    end
    $display("tb_home: owner's writeback beside a sharer sent as S");

    // SNP_RESP states a snoop does not allow are refused and leave the slot waiting for the peer
    begin
      logic [LINE_ADDR_W-1:0] line;
      int unsigned            seen;
      seen = refusals;

      // a sharer answers S to the SNP_UNIQUE of another peer's read unique
      line = 40'h244;
      home_read(1, OP_RD_SHARED, 100, line, ST_S, 100, hn_request);
      finish_read(1, 100, line, ST_S, 100);
      home_read(2, OP_RD_UNIQUE, 101, line, ST_E, 101, hn_request);
      wait_peer_snp(1, snoop);
      expect_msg("snoop of the sharer", snoop, OP_SNP_UNIQUE, line);
      msg       = make_msg(OP_SNP_RESP, snoop.txn, line);
      msg.state = ST_S;
      send_refused_rsp(1, msg);
      expect_quiet("read unique", 2, line);
      msg.state = ST_I;
      send_link_rsp(1, msg);
      finish_read(2, 101, line, ST_E, 101);

      // the owner answers E, then state 7, to the SNP_SHARED of a read shared
      line = 40'h248;
      home_read(1, OP_RD_UNIQUE, 102, line, ST_E, 102, hn_request);
      finish_read(1, 102, line, ST_E, 102);
      home_read(2, OP_RD_SHARED, 103, line, ST_E, 103, hn_request);
      wait_peer_snp(1, snoop);
      expect_msg("snoop of the owner", snoop, OP_SNP_SHARED, line);
      msg       = make_msg(OP_SNP_RESP, snoop.txn, line);
      msg.state = ST_E;
      send_refused_rsp(1, msg);
      msg.state = acb_state_e'(3'd7);
      send_refused_rsp(1, msg);
      expect_quiet("read shared", 2, line);
      msg.state        = ST_O;
      msg.data_follows = 1'b1;
      msg.dirty        = 1'b1;
      fork
        send_link_rsp(1, msg);
        send_link_line(1, snoop.txn, 104);
      join
      finish_read(2, 103, line, ST_S, 104);

      // the owner answers M to the SNP_SHARED of an on-die snoop
      line = 40'h24c;
      home_read(1, OP_RD_UNIQUE, 105, line, ST_E, 105, hn_request);
      finish_read(1, 105, line, ST_E, 105);
      send_die_snp(make_msg(OP_SNP_SHARED, 12'h0f1, line));
      wait_peer_snp(1, snoop);
      expect_msg("on-die snoop of the owner", snoop, OP_SNP_SHARED, line);
      msg       = make_msg(OP_SNP_RESP, snoop.txn, line);
      msg.state = ST_M;
      send_refused_rsp(1, msg);
      expect_quiet("on-die snoop", 1, line);
      msg.state = ST_S;
      send_link_rsp(1, msg);
      wait_hn_rsp(msg);
      expect_msg("answer of the on-die snoop", msg, OP_SNP_RESP, line);
      if (msg.txn != 12'h0f1 || msg.state != ST_S || msg.data_follows) begin
        fail("on-die snoop after a refused answer not answered S without data");
      end

      // a fifth line of one set back-invalidates a line, and the holder answers O
      for (int unsigned way = 0; way < 5; way++) begin
        home_read(1, OP_RD_SHARED, 106 + way, 40'h068 + LINE_ADDR_W'(way << 8), ST_S, 106 + way,
                  hn_request);
        finish_read(1, 106 + way, 40'h068 + LINE_ADDR_W'(way << 8), ST_S, 106 + way);
      end
      wait_peer_snp(1, snoop);
      if (snoop.opcode != OP_SNP_INV || snoop.addr[7:0] != 8'h68 || snoop.addr == 40'h468) begin
        fail("fifth line of the set did not back-invalidate another line of the set");
      end
      line      = snoop.addr;
      msg       = make_msg(OP_SNP_RESP, snoop.txn, line);
      msg.state = ST_O;
      send_refused_rsp(1, msg);
      expect_quiet("eviction", 1, line);
      msg.state = ST_I;
      send_link_rsp(1, msg);

      // The set also held a line of peer 2, which may be evicted as well. Its snoop is answered I
      // and its writeback completed.
      begin
        logic        written;
        int unsigned quiet;
        written = 1'b0;
        quiet   = 0;
        while (!(written && quiet > 50)) begin
          quiet++;
          if (quiet > 1000) fail("eviction writeback after a refused answer missing");
          if (peer_snp_q[2].size() != 0) begin
            acb_msg_t other;
            other = peer_snp_q[2].pop_front();
            if (other.opcode != OP_SNP_INV || other.addr[7:0] != 8'h68) fail("unexpected snoop of peer 2");
            msg       = make_msg(OP_SNP_RESP, other.txn, other.addr);
            msg.state = ST_I;
            send_link_rsp(2, msg);
            quiet = 0;
          end
          if (hn_req_q.size() != 0) begin
            hn_request = hn_req_q.pop_front();
            if (hn_request.addr == line) begin
              expect_msg("eviction writeback after a refused answer", hn_request, OP_WB_CLEAN, line);
              send_die_rsp(1, make_msg(OP_COMP, hn_request.txn, line));
              written = 1'b1;
            end else if (hn_request.opcode == OP_WB_CLEAN && hn_request.addr[7:0] == 8'h68) begin
              send_die_rsp(1, make_msg(OP_COMP, hn_request.txn, hn_request.addr));
            end else begin
              expect_msg("writeback of another line of the set", hn_request, OP_WB_DIRTY, hn_request.addr);
              if (hn_request.addr[7:0] != 8'h68) fail("writeback of a line outside the set");
              wr_go      = make_msg(OP_WR_GO, hn_request.txn, hn_request.addr);
              wr_go.rtxn = 12'h0f2;
              send_die_rsp(2, wr_go);
              for (int unsigned count = 0; count < 2; count++) wait_hn_dat(beat);
              send_die_rsp(0, make_msg(OP_COMP, hn_request.txn, hn_request.addr));
            end
            quiet = 0;
          end
          @(posedge clk);
        end
        last_progress = cycle;
      end

      // a bad state for a slot that waits for nothing is an idle-entry error
      while (!(&dut.u_ht.idle)) @(posedge clk);
      msg       = make_msg(OP_SNP_RESP, acb_txn_t'{unit: UNIT_SNP, slice: '0, index: TXN_INDEX_W'(3)},
                           40'h244);
      msg.state = ST_M;
      @(negedge clk);
      link_rsp_in_valid[1] = 1'b1;
      link_rsp_in_msg[1]   = msg;
      idle_mark[1]         = 1'b1;
      @(negedge clk);
      link_rsp_in_valid[1] = 1'b0;
      idle_mark[1]         = 1'b0;
      repeat (2) @(negedge clk);

      if (refusals - seen != 5) fail($sformatf("%0d refused snoop answers seen, 5 sent", refusals - seen));
    end
    $display("tb_home: snoop answers in states their snoops do not allow were refused");

    // A sharer sends beats ahead of a refused answer and then answers I without data. The line
    // holds its bytes, so the requester must get it poisoned.
    begin
      logic [LINE_ADDR_W-1:0] line;
      acb_beat_t              beat;
      logic [1:0]             seen;
      line = 40'h250;
      home_read(1, OP_RD_SHARED, 112, line, ST_S, 112, hn_request);
      finish_read(1, 112, line, ST_S, 112);
      home_read(2, OP_RD_UNIQUE, 113, line, ST_E, 113, hn_request);
      wait_peer_snp(1, snoop);
      expect_msg("snoop of the sharer", snoop, OP_SNP_UNIQUE, line);
      send_link_line(1, snoop.txn, 114);
      msg              = make_msg(OP_SNP_RESP, snoop.txn, line);
      msg.state        = ST_S;
      msg.data_follows = 1'b1;
      send_refused_rsp(1, msg);
      expect_quiet("read unique with early beats", 2, line);
      msg.state        = ST_I;
      msg.data_follows = 1'b0;
      send_link_rsp(1, msg);
      wait_peer_rsp(2, msg);
      expect_msg("grant after early beats", msg, OP_GRANT, line);
      if (msg.state != ST_E) fail($sformatf("grant state %s after early beats, expected E", msg.state.name()));
      seen = '0;
      for (int unsigned count = 0; count < 2; count++) begin
        wait_peer_dat(2, beat);
        if (beat.tag.txn != rt_txn(113)) fail("beat after early beats has the wrong txn");
        if (!beat.tag.poison || beat.data != '0) begin
          fail($sformatf("beat %0d after a sharer's early beats not poisoned with zero data",
                         beat.tag.beat));
        end
        seen[beat.tag.beat] = 1'b1;
      end
      if (seen != 2'b11) fail("beat index repeated after early beats");
      send_link_rsp(2, make_msg(OP_ACK, msg.rtxn, line));
    end
    $display("tb_home: early beats of a refused sharer poisoned the line");

    // A clean unique waits for the HN while an eviction of its line is parked behind it, and an
    // on-die SNP_UNIQUE invalidates the requester. The requester is then no longer present and
    // must get a GRANT with data.
    begin
      logic [LINE_ADDR_W-1:0] pinned[3];
      acb_msg_t               grants[3];
      acb_msg_t               request;

      clear_line(12'h0f3, 40'h806c);
      for (int unsigned line = 0; line < 5; line++) begin
        if (slice_of(PARK_SET[line]) != 1'b0 || slice_of(PARK_SET_OTHER[line]) != 1'b0) begin
          fail("parked-eviction lines not in slice 0");
        end
      end
      park_and_snoop(PARK_SET, 140, 1, OP_CLEAN_UNIQUE, OP_RD_UNIQUE, 12'h0f4, "clean unique",
                     pinned, grants, request, msg);
      if (msg.txn != 12'h0f4 || msg.state != ST_I || msg.data_follows) begin
        fail("snoop beside the parked eviction not answered I without data");
      end

      grant              = make_msg(OP_GRANT, request.txn, PARK_SET[0]);
      grant.rtxn         = 12'h0f5;
      grant.state        = ST_E;
      grant.data_follows = 1'b1;
      fork
        send_die_rsp(0, grant);
        send_die_line(1, request.txn, 146);
      join
      wait_hn_rsp(msg);
      expect_msg("ack of the clean unique's grant", msg, OP_ACK, PARK_SET[0]);
      wait_peer_rsp(1, msg);
      if (msg.opcode != OP_GRANT || msg.state != ST_E) begin
        fail($sformatf("clean unique of an invalidated requester answered %s %s, expected GRANT E",
                       msg.opcode.name(), msg.state.name()));
      end
      expect_line_to_peer(1, rt_txn(141), 146);
      send_link_rsp(1, make_msg(OP_ACK, msg.rtxn, PARK_SET[0]));

      // the pinned reads end and the eviction takes the line from the new owner
      release_reads(1, pinned, grants);
      wait_peer_snp(1, snoop);
      expect_msg("eviction after the clean unique", snoop, OP_SNP_INV, PARK_SET[0]);
      msg       = make_msg(OP_SNP_RESP, snoop.txn, PARK_SET[0]);
      msg.state = ST_I;
      send_link_rsp(1, msg);
      wait_hn_req(hn_request);
      expect_msg("writeback of the eviction", hn_request, OP_WB_CLEAN, PARK_SET[0]);
      send_die_rsp(1, make_msg(OP_COMP, hn_request.txn, PARK_SET[0]));
    end
    $display("tb_home: clean unique of a requester invalidated beside a parked eviction granted with data");

    // An on-die SNP_SHARED takes the answer of the writing peer from its writeback, which leaves
    // the record. A following SNP_UNIQUE snoops nobody.
    begin
      logic [LINE_ADDR_W-1:0] line;
      acb_msg_t               write;
      line = PARK_SET[4];
      home_read(1, OP_RD_UNIQUE, 150, line, ST_E, 150, hn_request);
      finish_read(1, 150, line, ST_E, 150);
      send_link_req(1, make_msg(OP_WB_DIRTY, rt_txn(151), line));
      wait_peer_rsp(1, wr_go);
      expect_msg("write go of the snooped writeback", wr_go, OP_WR_GO, line);
      send_link_line(1, wr_go.rtxn, 151);
      wait_hn_req(write);
      expect_msg("writeback of the owner", write, OP_WB_DIRTY, line);
      if (write.state != ST_I) fail("writeback of the only holder not sent as I");

      send_die_snp(make_msg(OP_SNP_SHARED, 12'h0f6, line));
      wait_hn_rsp(msg);
      expect_msg("shared snoop answered from the writeback", msg, OP_SNP_RESP, line);
      if (msg.txn != 12'h0f6 || msg.state != ST_S || !msg.data_follows || !msg.dirty) begin
        fail("shared snoop meeting a writeback not answered S with its dirty data");
      end
      for (int unsigned count = 0; count < 2; count++) begin
        wait_hn_dat(beat);
        if (beat.tag.txn != 12'h0f6 || beat.data != pattern(151, beat.tag.beat)) begin
          fail("shared snoop answer does not carry the writeback data");
        end
      end
      if (peer_snp_q[1].size() != 0) fail("writing peer snooped by a shared snoop");

      send_die_snp(make_msg(OP_SNP_UNIQUE, 12'h0f7, line));
      begin
        int unsigned start;
        start = cycle;
        while (hn_rsp_q.size() == 0 && peer_snp_q[1].size() == 0) begin
          @(posedge clk);
          if (cycle - start > 500) fail("unique snoop after the shared snoop not answered");
        end
      end
      if (peer_snp_q[1].size() != 0) fail("writing peer snooped again after its answer was taken");
      wait_hn_rsp(msg);
      expect_msg("unique snoop after the shared snoop", msg, OP_SNP_RESP, line);
      if (msg.txn != 12'h0f7 || msg.state != ST_I || msg.data_follows) begin
        fail("unique snoop after the writer left not answered I without data");
      end

      msg      = make_msg(OP_WR_GO, write.txn, line);
      msg.rtxn = 12'h0f8;
      send_die_rsp(2, msg);
      for (int unsigned count = 0; count < 2; count++) begin
        wait_hn_dat(beat);
        if (beat.tag.txn != 12'h0f8) fail("stale writeback beat ids");
      end
      send_die_rsp(0, make_msg(OP_COMP, write.txn, line));
      wait_peer_rsp(1, msg);
      expect_msg("completion of the snooped writeback", msg, OP_COMP, line);
    end
    $display("tb_home: writing peer left the record when a shared snoop took its writeback");

    // A read of peer 2 waits for the HN while an eviction of its line is parked behind it, and an
    // on-die SNP_UNIQUE invalidates peer 1. The HN refuses the read, so the eviction reads the
    // record the snoop left and snoops nobody.
    begin
      logic [LINE_ADDR_W-1:0] pinned[3];
      acb_msg_t               grants[3];
      acb_msg_t               request;

      for (int unsigned line = 1; line < 5; line++) clear_line(12'h0f9, PARK_SET[line]);
      park_and_snoop(PARK_SET_OTHER, 160, 2, OP_RD_SHARED, OP_RD_SHARED, 12'h0fa, "read refused later",
                     pinned, grants, request, msg);

      msg      = make_msg(OP_COMP, request.txn, PARK_SET_OTHER[0]);
      msg.resp = RESP_ERR;
      send_die_rsp(0, msg);
      wait_peer_rsp(2, msg);
      expect_msg("error completion of the waiting read", msg, OP_COMP, PARK_SET_OTHER[0]);
      if (msg.resp != RESP_ERR) fail("refused read not completed with an error");

      begin
        int unsigned start;
        start = cycle;
        while (hn_req_q.size() == 0 && peer_snp_q[1].size() == 0) begin
          @(posedge clk);
          if (cycle - start > 500) fail("eviction after the refused read did not go on");
        end
      end
      if (peer_snp_q[1].size() != 0) fail("eviction snooped a peer the on-die snoop had invalidated");
      wait_hn_req(hn_request);
      expect_msg("writeback of the emptied record", hn_request, OP_WB_CLEAN, PARK_SET_OTHER[0]);
      send_die_rsp(1, make_msg(OP_COMP, hn_request.txn, PARK_SET_OTHER[0]));
      release_reads(1, pinned, grants);
      repeat (30) @(posedge clk);
    end
    $display("tb_home: eviction after a refused read snooped nobody the on-die snoop had invalidated");

    // P owns a line and writes it back late, after answering the SNP_SHARED of Q's read from its
    // writeback, so Q owns the line with P's data and writes it. An on-die snoop that meets P's
    // writeback must snoop Q and carry Q's data, and the writeback must be dropped. A second
    // snoop must not take P's data either.
    for (int unsigned trial = 0; trial < 2; trial++) begin
      logic [LINE_ADDR_W-1:0] line;
      acb_opcode_e            first;
      logic [TXN_W-1:0]       txn;
      int unsigned            base;
      int unsigned            seed_p;
      int unsigned            seed_q;
      acb_msg_t               write;

      line   = (trial == 0) ? 40'h440 : 40'h448;
      first  = (trial == 0) ? OP_SNP_UNIQUE : OP_SNP_SHARED;
      txn    = 12'h0e1 + TXN_W'(2 * trial);
      base   = 170 + 4 * trial;
      seed_p = base + 1;
      seed_q = base + 2;
      if (slice_of(line) != 1'b0) fail("overtaken-writeback line not in slice 0");

      // P owns the line, Q's shared read takes P's dirty data from its writeback
      home_read(1, OP_RD_UNIQUE, base, line, ST_E, base, hn_request);
      finish_read(1, base, line, ST_E, base);
      home_read(2, OP_RD_SHARED, base + 1, line, ST_E, base + 3, hn_request);
      wait_peer_snp(1, snoop);
      expect_msg("snoop of the writing owner", snoop, OP_SNP_SHARED, line);
      msg              = make_msg(OP_SNP_RESP, snoop.txn, line);
      msg.state        = ST_I;
      msg.data_follows = 1'b1;
      msg.dirty        = 1'b1;
      fork
        send_link_rsp(1, msg);
        send_link_line(1, snoop.txn, seed_p);
      join
      finish_read(2, base + 1, line, ST_M, seed_p);

      // P's writeback owns the line, and the snoop comes before its beats
      send_link_req(1, make_msg(OP_WB_DIRTY, rt_txn(base + 2), line));
      wait_peer_rsp(1, wr_go);
      expect_msg("write go of the overtaken writeback", wr_go, OP_WR_GO, line);
      send_die_snp(make_msg(first, txn, line));
      repeat (30) @(posedge clk);
      if (hn_rsp_q.size() != 0) fail("snoop answered before the writeback's beats");
      send_link_line(1, wr_go.rtxn, seed_p);

      // Q is snooped and answers with the data it wrote
      wait_peer_snp(2, snoop);
      expect_msg("snoop of the new owner", snoop, first, line);
      msg              = make_msg(OP_SNP_RESP, snoop.txn, line);
      msg.state        = (first == OP_SNP_SHARED) ? ST_O : ST_I;
      msg.data_follows = 1'b1;
      msg.dirty        = 1'b1;
      fork
        send_link_rsp(2, msg);
        send_link_line(2, snoop.txn, seed_q);
      join
      wait_hn_rsp(msg);
      expect_msg("snoop meeting an overtaken writeback", msg, OP_SNP_RESP, line);
      if (msg.txn != txn || !msg.data_follows || !msg.dirty
          || msg.state != ((first == OP_SNP_SHARED) ? ST_O : ST_I)) begin
        fail($sformatf("snoop meeting an overtaken writeback answered %s, data %0d",
                       msg.state.name(), msg.data_follows));
      end
      for (int unsigned count = 0; count < 2; count++) begin
        wait_hn_dat(beat);
        if (beat.tag.txn != txn || beat.data != pattern(seed_q, beat.tag.beat)) begin
          fail("snoop meeting an overtaken writeback did not carry the new owner's data");
        end
      end
      if (peer_snp_q[1].size() != 0) fail("peer of the overtaken writeback snooped");

      // the writeback is dropped
      wait_peer_rsp(1, write);
      expect_msg("completion of the overtaken writeback", write, OP_COMP, line);
      if (write.txn != rt_txn(base + 2) || write.resp != RESP_OK) fail("overtaken writeback completion");

      // a second snoop finds Q, or no record, and never the writeback's data
      send_die_snp(make_msg(OP_SNP_UNIQUE, txn + 1, line));
      if (first == OP_SNP_SHARED) begin
        wait_peer_snp(2, snoop);
        expect_msg("second snoop of the new owner", snoop, OP_SNP_UNIQUE, line);
        msg              = make_msg(OP_SNP_RESP, snoop.txn, line);
        msg.state        = ST_I;
        msg.data_follows = 1'b1;
        msg.dirty        = 1'b1;
        fork
          send_link_rsp(2, msg);
          send_link_line(2, snoop.txn, seed_q);
        join
      end
      wait_hn_rsp(msg);
      expect_msg("second snoop after the overtaken writeback", msg, OP_SNP_RESP, line);
      if (msg.txn != txn + 1 || msg.state != ST_I || !msg.data_follows) fail("second snoop answer");
      for (int unsigned count = 0; count < 2; count++) begin
        wait_hn_dat(beat);
        if (beat.tag.txn != txn + 1) fail("second snoop beat ids");
        if ((first == OP_SNP_SHARED) ? (beat.data != pattern(seed_q, beat.tag.beat))
                                     : !beat.tag.poison) begin
          fail("second snoop did not carry the new owner's data or poison");
        end
      end
      repeat (30) @(posedge clk);
      if (peer_snp_q[1].size() != 0 || hn_req_q.size() != 0) begin
        fail("overtaken writeback snooped or sent to the home node");
      end
    end
    $display("tb_home: snoops meeting an overtaken writeback carried the new owner's data");

    // An eviction's writeback times out at the HN, and a new eviction takes its victim-buffer
    // slot and owns its line while the late COMP is withheld. An on-die snoop of that line must
    // be answered without the late COMP, and the eviction then reads the record it left.
    begin
      logic [LINE_ADDR_W-1:0] lines[6];
      logic [LINE_ADDR_W-1:0] victim;
      acb_msg_t               late;
      int unsigned            slot;
      int unsigned            start;

      for (int unsigned line = 0; line < 6; line++) begin
        lines[line] = 40'h1f0 + LINE_ADDR_W'(line << 8);
        if (slice_of(lines[line]) != 1'b0) fail("late-COMP lines not in slice 0");
      end
      for (int unsigned line = 0; line < 5; line++) begin
        home_read(1, OP_RD_SHARED, 180 + line, lines[line], ST_S, 180 + line, hn_request);
        finish_read(1, 180 + line, lines[line], ST_S, 180 + line);
      end

      // the first eviction's HN wait expires
      wait_peer_snp(1, snoop);
      expect_msg("first eviction", snoop, OP_SNP_INV, evict_seen_addr);
      msg       = make_msg(OP_SNP_RESP, snoop.txn, snoop.addr);
      msg.state = ST_I;
      send_link_rsp(1, msg);
      wait_hn_req(late);
      expect_msg("writeback of the first eviction", late, OP_WB_CLEAN, snoop.addr);
      slot = evict_seen_slot;
      steps[WAIT_HN] = WAIT_COUNT_W'(3);
      for (int unsigned boundary = 0; boundary < 3; boundary++) begin
        @(negedge clk);
        step[WAIT_HN] = 1'b1;
        @(negedge clk);
        step[WAIT_HN] = 1'b0;
        repeat (6) @(negedge clk);
      end
      steps = '1;
      start = cycle;
      while (dut.u_snp.u_evict.evict_live_o[slot]) begin
        @(posedge clk);
        if (cycle - start > 200) fail("eviction not ended by its HN wait");
      end
      if (!dut.u_snp.u_evict.late_q[slot]) fail("timed-out eviction expects no late answer");
      last_progress = cycle;

      // the second eviction takes the same slot and waits for the late COMP
      home_read(1, OP_RD_SHARED, 185, lines[5], ST_S, 185, hn_request);
      finish_read(1, 185, lines[5], ST_S, 185);
      victim = evict_seen_addr;
      if (evict_seen_slot != slot) fail("second eviction did not reuse the timed-out slot");
      repeat (30) @(posedge clk);
      if (peer_snp_q[1].size() != 0 || hn_req_q.size() != 0) fail("eviction passed the late COMP");
      if (!dut.u_snp.u_evict.evict_live_o[slot] || !dut.u_snp.u_evict.late_q[slot]) begin
        fail("second eviction not waiting for the late COMP");
      end

      // the snoop goes ahead of the eviction
      send_die_snp(make_msg(OP_SNP_UNIQUE, 12'h0e5, victim));
      start = cycle;
      while (peer_snp_q[1].size() == 0 && hn_rsp_q.size() == 0) begin
        @(posedge clk);
        if (cycle - start > 500) fail("snoop beside an eviction waited for its slot's late COMP");
      end
      wait_peer_snp(1, snoop);
      expect_msg("snoop beside the eviction held by a late COMP", snoop, OP_SNP_UNIQUE, victim);
      msg       = make_msg(OP_SNP_RESP, snoop.txn, victim);
      msg.state = ST_I;
      send_link_rsp(1, msg);
      wait_hn_rsp(msg);
      expect_msg("answer beside the eviction held by a late COMP", msg, OP_SNP_RESP, victim);
      if (msg.txn != 12'h0e5 || msg.state != ST_I || msg.data_follows) begin
        fail("snoop beside the eviction held by a late COMP not answered I without data");
      end

      // the late COMP frees the slot, and the eviction finds the record the snoop emptied
      send_die_rsp(1, make_msg(OP_COMP, late.txn, late.addr));
      wait_hn_req(hn_request);
      expect_msg("writeback of the second eviction", hn_request, OP_WB_CLEAN, victim);
      if (hn_request.txn != late.txn) fail("second eviction wrote back from another slot");
      if (peer_snp_q[1].size() != 0) fail("eviction snooped a peer the on-die snoop had invalidated");
      send_die_rsp(1, make_msg(OP_COMP, hn_request.txn, victim));
      repeat (30) @(posedge clk);
      if (dut.u_snp.u_evict.evict_live_o[slot]) fail("second eviction not ended");
    end
    $display("tb_home: snoop answered beside an eviction held by a late COMP");

    while (!seq_done) @(posedge clk);
    $display("tb_home: sequencer matched the queue model, %0d parks", seq_parks);

    // a request that waits for an entry when its peer is fenced is dropped and takes none
    begin
      acb_msg_t               dropped;
      logic [LINE_ADDR_W-1:0] line;

      line = 40'h9400;
      while (slice_of(line) != 1'b0) line++;
      dropped            = make_msg(OP_RD_SHARED, rt_txn(90), line);
      dropped.src_socket = peer_socket(2);
      dropped.dst_socket = OWN_SOCKET;

      @(negedge clk);
      quota[2].floor = '0;
      quota[2].cap   = '0;
      repeat (2) @(negedge clk);
      link_req_valid[2] = 1'b1;
      link_req_msg[2]   = dropped;
      repeat (10) begin
        @(posedge clk);
        if (link_req_ready[2]) fail("request taken beyond its peer's cap");
      end

      // the unpacker lowers the valid in the first cycle of the fence
      @(negedge clk);
      fence[2]          = 1'b1;
      link_req_valid[2] = 1'b0;
      repeat (20) begin
        @(posedge clk);
        if (dut.ht_alloc_valid) fail("entry allocated after a request was dropped at its fence");
      end
    end
    $display("tb_home: a request waiting at its peer's fence was dropped");

    // nothing else may come out
    repeat (50) @(posedge clk);
    if (hn_req_q.size() != 0 || hn_rsp_q.size() != 0 || hn_dat_q.size() != 0) begin
      fail("unexpected message to the home node");
    end
    for (int unsigned link = 0; link < NP; link++) begin
      if (peer_rsp_q[link].size() != 0 || peer_dat_q[link].size() != 0
          || peer_snp_q[link].size() != 0) begin
        fail($sformatf("unexpected message to peer %0d", link));
      end
    end
    $display("PASS home");
    $finish;
  end

endmodule
