`timescale 1ns / 1ps

module tb_rt #(
    parameter int unsigned NUM_SOCKETS = 4,
    parameter int unsigned RT_DEPTH = 384
);
  import acb_pkg::*;

  localparam int unsigned NP = NUM_SOCKETS - 1;
  localparam int unsigned N = RT_DEPTH / NUM_SLICES;
  localparam int unsigned RTS_PER_LINK = 8;
  localparam logic [SLICE_W-1:0] SLICE = 2'd1;
  localparam logic [SOCKET_W-1:0] OWN = 2'd1;
  localparam int unsigned WATCHDOG_CYCLES = 4000;
  localparam int unsigned WAIT_CYCLES = 3000;
  localparam int unsigned QUIET_CYCLES = 150;
  localparam int unsigned FREE_CYCLES = 40;
  localparam int unsigned RANDOM_REQUESTS = 500;
  localparam int unsigned RANDOM_SNOOPS = 120;

  typedef enum int {
    CH_LINK_REQ,
    CH_LINK_RSP,
    CH_DIE_SNP,
    CH_DIE_RSP
  } channel_e;

  typedef logic [BEAT_W-1:0] data_t;

  logic                        clk;
  logic                        rst_n;

  logic                        req_valid;
  acb_msg_t                    req_msg;
  logic      [PEER_W-1:0]      req_peer;
  logic      [    NP-1:0][1:0] free_count;
  logic      [    NP-1:0]      link_snp_valid;
  acb_msg_t  [    NP-1:0]      link_snp_msg;
  logic      [    NP-1:0]      link_snp_ready;
  logic      [    NP-1:0]      link_rsp_valid_in;
  acb_msg_t  [    NP-1:0]      link_rsp_msg_in;
  logic      [    NP-1:0]      link_dat_valid_in;
  acb_beat_t [    NP-1:0]      link_dat_beat_in;
  acb_grant_tag_t [NP-1:0]     link_dat_grant_in;
  logic      [    NP-1:0]      link_dat_ready_in;
  logic      [    NP-1:0]      die_rsp_valid_in;
  acb_msg_t  [    NP-1:0]      die_rsp_msg_in;
  logic      [    NP-1:0]      die_dat_valid_in;
  acb_beat_t [    NP-1:0]      die_dat_beat_in;
  logic      [    NP-1:0]      link_req_valid;
  acb_msg_t  [    NP-1:0]      link_req_msg;
  logic      [    NP-1:0]      link_req_ready;
  logic      [    NP-1:0]      link_rsp_valid;
  acb_msg_t  [    NP-1:0]      link_rsp_msg;
  logic      [    NP-1:0]      link_rsp_ready;
  logic      [    NP-1:0]      link_dat_valid;
  acb_beat_t [    NP-1:0]      link_dat_beat;
  logic      [    NP-1:0]      link_dat_ready;
  logic                        die_snp_valid;
  acb_msg_t                    die_snp_msg;
  logic                        die_snp_ready;
  logic                        die_rsp_valid;
  acb_msg_t                    die_rsp_msg;
  logic                        die_rsp_ready;
  logic                        die_dat_valid;
  acb_beat_t                   die_dat_beat;
  logic                        die_dat_ready;
  logic      [    NP-1:0]      die_dat_written;
  logic      [    NP-1:0]      fence;
  logic      [    NP-1:0]      link_idle;
  bit                          idle_expected;
  int unsigned                 idle_reports;
  logic      [WAIT_CLASSES-1:0] step;
  logic      [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps;
  logic                        expire_valid;
  logic      [    NP-1:0]      expire_peers;
  logic      [LINE_ADDR_W-1:0] expire_addr;
  logic      [   TXN_W-1:0]    expire_txn;
  int unsigned                 expiries;
  logic      [    NP-1:0]      expiry_peers;
  logic      [LINE_ADDR_W-1:0] expiry_addr;
  logic      [   TXN_W-1:0]    expiry_txn;
  int unsigned                 die_beats_in;
  int unsigned                 die_beats_written;

  // die beats in and shown as written, a beat held until its bank takes it
  always @(posedge clk) begin
    if (rst_n) begin
      die_beats_in      += $countones(die_dat_valid_in & die_dat_written);
      die_beats_written += $countones(die_dat_written);
      if ((die_dat_written & ~die_dat_valid_in) != '0) begin
        $error("die beat written without a beat offered");
      end
    end
  end

  acb_rt #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .RT_DEPTH   (RT_DEPTH),
      .SLICE      (SLICE)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .socket_id_i     (OWN),
      .fence_i         (fence),
      .step_i          (step),
      .steps_i         (steps),
      .expire_valid_o  (expire_valid),
      .expire_peers_o  (expire_peers),
      .expire_addr_o   (expire_addr),
      .expire_txn_o    (expire_txn),
      .req_valid_i     (req_valid),
      .req_msg_i       (req_msg),
      .req_peer_i      (req_peer),
      .free_count_o    (free_count),
      .link_snp_valid_i(link_snp_valid),
      .link_snp_msg_i  (link_snp_msg),
      .link_snp_ready_o(link_snp_ready),
      .link_rsp_valid_i(link_rsp_valid_in),
      .link_rsp_msg_i  (link_rsp_msg_in),
      .link_dat_valid_i(link_dat_valid_in),
      .link_dat_beat_i (link_dat_beat_in),
      .link_dat_grant_tag_i(link_dat_grant_in),
      .link_dat_ready_o(link_dat_ready_in),
      .link_idle_o     (link_idle),
      .die_rsp_valid_i (die_rsp_valid_in),
      .die_rsp_msg_i   (die_rsp_msg_in),
      .die_dat_valid_i (die_dat_valid_in),
      .die_dat_beat_i  (die_dat_beat_in),
      .die_dat_written_o(die_dat_written),
      .link_req_valid_o(link_req_valid),
      .link_req_msg_o  (link_req_msg),
      .link_req_ready_i(link_req_ready),
      .link_rsp_valid_o(link_rsp_valid),
      .link_rsp_msg_o  (link_rsp_msg),
      .link_rsp_ready_i(link_rsp_ready),
      .link_dat_valid_o(link_dat_valid),
      .link_dat_beat_o (link_dat_beat),
      .link_dat_ready_i(link_dat_ready),
      .die_snp_valid_o (die_snp_valid),
      .die_snp_msg_o   (die_snp_msg),
      .die_snp_ready_i (die_snp_ready),
      .die_rsp_valid_o (die_rsp_valid),
      .die_rsp_msg_o   (die_rsp_msg),
      .die_rsp_ready_i (die_rsp_ready),
      .die_dat_valid_o (die_dat_valid),
      .die_dat_beat_o  (die_dat_beat),
      .die_dat_ready_i (die_dat_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // stimulus queues, one per input port
  acb_msg_t                 request_queue     [ $];
  logic        [PEER_W-1:0] request_peer_queue[ $];
  acb_msg_t                 home_rsp_queue    [NP] [$];
  acb_beat_t                home_dat_queue    [NP] [$];
  acb_grant_tag_t           home_grant_queue  [NP] [$];
  acb_msg_t                 cd_rsp_queue      [NP] [$];
  acb_beat_t                cd_dat_queue      [NP] [$];
  acb_msg_t                 snoop_queue       [NP] [$];

  // observed outputs
  acb_msg_t                 link_req_seen     [NP] [$];
  acb_msg_t                 link_rsp_seen     [NP] [$];
  acb_beat_t                link_dat_seen     [NP] [$];
  acb_msg_t                 die_snp_seen      [ $];
  acb_msg_t                 die_rsp_seen      [ $];
  acb_beat_t                die_dat_seen      [ $];

  int unsigned              cycle;
  int unsigned              last_progress;
  int unsigned              free_entries;
  int unsigned              errors;
  bit                       backpressure;
  int unsigned              next_cd_txn;
  int unsigned              next_ht_txn;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("tb_rt: %s (cycle %0d)", what, cycle);
    end
  endtask

  function automatic bit coin();
    return $urandom_range(1) != 0;
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      data[word*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic logic [TXN_W-1:0] make_txn(acb_unit_e unit, logic [SLICE_W-1:0] slice, int unsigned index);
    acb_txn_t txn;
    txn.unit  = unit;
    txn.slice = slice;
    txn.index = TXN_INDEX_W'(index);
    return txn;
  endfunction

  function automatic logic [TXN_W-1:0] new_cd_txn();
    next_cd_txn++;
    return make_txn(UNIT_HT, SLICE_W'(next_cd_txn / 512), next_cd_txn % 512);
  endfunction

  function automatic logic [TXN_W-1:0] new_ht_txn();
    next_ht_txn++;
    return make_txn(UNIT_HT, SLICE_W'(next_ht_txn / 512), next_ht_txn % 512);
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] slice_addr(int unsigned seed);
    logic [LINE_ADDR_W-1:0] addr;
    addr      = LINE_ADDR_W'(seed) << 2;
    addr[1:0] = SLICE ^ addr[12:11] ^ addr[23:22] ^ addr[34:33];
    return addr;
  endfunction

  // drivers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid         <= 1'b0;
      req_msg           <= '0;
      req_peer          <= '0;
      link_rsp_valid_in <= '0;
      link_rsp_msg_in   <= '0;
      link_dat_valid_in <= '0;
      link_dat_beat_in  <= '0;
      link_dat_grant_in <= '0;
      die_rsp_valid_in  <= '0;
      die_rsp_msg_in    <= '0;
      die_dat_valid_in  <= '0;
      die_dat_beat_in   <= '0;
      link_snp_valid    <= '0;
      link_snp_msg      <= '0;
      link_req_ready    <= '0;
      link_rsp_ready    <= '0;
      link_dat_ready    <= '0;
      die_snp_ready     <= 1'b0;
      die_rsp_ready     <= 1'b0;
      die_dat_ready     <= 1'b0;
      free_entries = N;
    end else begin
      for (int link = 0; link < NP; link++) begin
        free_entries += int'(free_count[link]);
      end

      req_valid <= 1'b0;
      if (request_queue.size() > 0 && free_entries > 0) begin
        req_valid <= 1'b1;
        req_msg   <= request_queue.pop_front();
        req_peer  <= request_peer_queue.pop_front();
        free_entries--;
        last_progress = cycle;
      end

      for (int port = 0; port < NP; port++) begin
        link_rsp_valid_in[port] <= 1'b0;
        die_rsp_valid_in[port]  <= 1'b0;
        if (home_rsp_queue[port].size() > 0) begin
          link_rsp_valid_in[port] <= 1'b1;
          link_rsp_msg_in[port]   <= home_rsp_queue[port].pop_front();
        end
        // beats are held until their bank takes them
        if (!link_dat_valid_in[port] || link_dat_ready_in[port]) begin
          link_dat_valid_in[port] <= 1'b0;
          if (home_dat_queue[port].size() > 0) begin
            link_dat_valid_in[port] <= 1'b1;
            link_dat_beat_in[port]  <= home_dat_queue[port].pop_front();
            link_dat_grant_in[port] <= home_grant_queue[port].pop_front();
          end
        end
        if (cd_rsp_queue[port].size() > 0) begin
          die_rsp_valid_in[port] <= 1'b1;
          die_rsp_msg_in[port]   <= cd_rsp_queue[port].pop_front();
        end
        if (!die_dat_valid_in[port] || die_dat_written[port]) begin
          die_dat_valid_in[port] <= 1'b0;
          if (cd_dat_queue[port].size() > 0) begin
            die_dat_valid_in[port] <= 1'b1;
            die_dat_beat_in[port]  <= cd_dat_queue[port].pop_front();
          end
        end

        // snoops wait for their link's ready
        if (!link_snp_valid[port] || link_snp_ready[port]) begin
          link_snp_valid[port] <= 1'b0;
          if (snoop_queue[port].size() > 0) begin
            link_snp_valid[port] <= 1'b1;
            link_snp_msg[port]   <= snoop_queue[port].pop_front();
          end
        end

        link_req_ready[port] <= !backpressure || ($urandom_range(3) != 0);
        link_rsp_ready[port] <= !backpressure || ($urandom_range(3) != 0);
        link_dat_ready[port] <= !backpressure || ($urandom_range(3) != 0);
      end
      die_snp_ready <= !backpressure || ($urandom_range(3) != 0);
      die_rsp_ready <= !backpressure || ($urandom_range(3) != 0);
      die_dat_ready <= !backpressure || ($urandom_range(3) != 0);
    end
  end

  // monitors
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NP; port++) begin
        if (link_req_valid[port] && link_req_ready[port]) begin
          link_req_seen[port].push_back(link_req_msg[port]);
          last_progress = cycle;
        end
        if (link_rsp_valid[port] && link_rsp_ready[port]) begin
          link_rsp_seen[port].push_back(link_rsp_msg[port]);
          last_progress = cycle;
        end
        if (link_dat_valid[port] && link_dat_ready[port]) begin
          link_dat_seen[port].push_back(link_dat_beat[port]);
          last_progress = cycle;
        end
      end
      if (die_snp_valid && die_snp_ready) begin
        die_snp_seen.push_back(die_snp_msg);
        last_progress = cycle;
      end
      if (die_rsp_valid && die_rsp_ready) begin
        die_rsp_seen.push_back(die_rsp_msg);
        last_progress = cycle;
      end
      if (die_dat_valid && die_dat_ready) begin
        die_dat_seen.push_back(die_dat_beat);
        last_progress = cycle;
      end
    end
  end

  // a healthy home never names an idle entry
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NP; port++) begin
        if (link_idle[port]) begin
          idle_reports++;
          if (!idle_expected) begin
            errors++;
            $error("tb_rt: link %0d reported an idle entry (cycle %0d)", port, cycle);
          end
        end
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle - last_progress > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_rt: watchdog, no progress for %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // stimulus helpers
  task automatic send_request(acb_opcode_e opcode, logic [LINE_ADDR_W-1:0] addr, int unsigned peer,
                              logic [AGENT_W-1:0] agent, logic [TXN_W-1:0] cd_txn,
                              logic ordered = 1'b0, logic [ORD_SEQ_W-1:0] ord_seq = '0);
    acb_msg_t msg;
    msg            = '0;
    msg.opcode     = opcode;
    msg.agent      = agent;
    msg.txn        = cd_txn;
    msg.addr       = addr;
    msg.device     = (opcode == OP_RD_DEVICE) || (opcode == OP_WR_DEVICE);
    msg.state      = ST_I;
    msg.dirty      = (opcode == OP_WB_DIRTY);
    msg.src_socket = OWN;
    msg.ordered    = ordered;
    msg.ord_src    = ORD_SRC_W'(agent);
    msg.ord_seq    = ord_seq;
    request_queue.push_back(msg);
    request_peer_queue.push_back(PEER_W'(peer));
  endtask

  task automatic send_home(int unsigned link, acb_opcode_e opcode, logic [TXN_W-1:0] txn,
                           logic [TXN_W-1:0] rtxn, acb_state_e state, acb_resp_e resp,
                           logic data_follows);
    acb_msg_t msg;
    msg              = '0;
    msg.opcode       = opcode;
    msg.txn          = txn;
    msg.rtxn         = rtxn;
    msg.state        = state;
    msg.resp         = resp;
    msg.data_follows = data_follows;
    home_rsp_queue[link].push_back(msg);
  endtask

  task automatic send_beats(bit to_link, int unsigned port, logic [TXN_W-1:0] txn,
                            logic [AGENT_W-1:0] agent, data_t data0, data_t data1, bit swap,
                            logic [BEAT_BYTES-1:0] byte_en, acb_grant_tag_t grant = '0);
    acb_beat_t beat[2];
    for (int index = 0; index < 2; index++) begin
      beat[index]             = '0;
      beat[index].tag.txn     = txn;
      beat[index].tag.agent   = agent;
      beat[index].tag.beat    = index[0];
      beat[index].tag.byte_en = byte_en;
      beat[index].data        = (index == 0) ? data0 : data1;
    end
    for (int index = 0; index < 2; index++) begin
      if (to_link) begin
        home_dat_queue[port].push_back(beat[swap?1-index : index]);
        home_grant_queue[port].push_back((swap ? 1 - index : index) == 0 ? grant : '0);
      end else begin
        cd_dat_queue[(port+index)%NP].push_back(beat[swap?1-index : index]);
      end
    end
  endtask

  // a state a healthy home can grant the read
  function automatic acb_state_e random_grant_state(acb_opcode_e opcode);
    case (opcode)
      OP_RD_DEVICE: return ST_I;
      OP_RD_SHARED: return acb_state_e'(ST_S + $urandom_range(3));
      default: return coin() ? ST_E : ST_M;
    endcase
  endfunction

  // read data from the home, beat 0 carrying the GRANT
  task automatic send_read(int unsigned link, logic [TXN_W-1:0] txn, logic [TXN_W-1:0] rtxn,
                           acb_state_e state, logic [AGENT_W-1:0] agent, data_t data0,
                           data_t data1, bit swap);
    acb_grant_tag_t grant;
    grant = '{valid: 1'b1, state: state, resp: RESP_OK, rtxn: rtxn};
    send_beats(1'b1, link, txn, agent, data0, data1, swap, '1, grant);
  endtask

  task automatic send_cd(acb_opcode_e opcode, logic [TXN_W-1:0] txn, acb_state_e state,
                         logic data_follows, logic dirty);
    acb_msg_t msg;
    msg              = '0;
    msg.opcode       = opcode;
    msg.txn          = txn;
    msg.state        = state;
    msg.data_follows = data_follows;
    msg.dirty        = dirty;
    cd_rsp_queue[$urandom_range(NP-1)].push_back(msg);
  endtask

  task automatic send_snoop(int unsigned link, acb_opcode_e opcode, logic [LINE_ADDR_W-1:0] addr,
                            logic [TXN_W-1:0] home_txn);
    acb_msg_t msg;
    msg            = '0;
    msg.opcode     = opcode;
    msg.addr       = addr;
    msg.txn        = home_txn;
    msg.src_socket = 2'd3;
    msg.dst_socket = OWN;
    snoop_queue[link].push_back(msg);
  endtask

  // observation helpers
  function automatic int unsigned seen_count(channel_e channel, int unsigned port);
    case (channel)
      CH_LINK_REQ: return link_req_seen[port].size();
      CH_LINK_RSP: return link_rsp_seen[port].size();
      CH_DIE_SNP:  return die_snp_seen.size();
      default:     return die_rsp_seen.size();
    endcase
  endfunction

  task automatic get_msg(channel_e channel, int unsigned port, output acb_msg_t msg);
    int unsigned waited;
    waited = 0;
    while (seen_count(
        channel, port
    ) == 0) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_CYCLES) begin
        $fatal(1, "tb_rt: nothing on %s port %0d", channel.name(), port);
      end
    end
    case (channel)
      CH_LINK_REQ: msg = link_req_seen[port].pop_front();
      CH_LINK_RSP: msg = link_rsp_seen[port].pop_front();
      CH_DIE_SNP:  msg = die_snp_seen.pop_front();
      default:     msg = die_rsp_seen.pop_front();
    endcase
  endtask

  task automatic get_beat(bit from_link, int unsigned port, output acb_beat_t beat);
    int unsigned waited;
    waited = 0;
    while ((from_link ? link_dat_seen[port].size() : die_dat_seen.size()) == 0) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_CYCLES) begin
        $fatal(1, "tb_rt: no beat from %s %0d", from_link ? "link" : "die", port);
      end
    end
    beat = from_link ? link_dat_seen[port].pop_front() : die_dat_seen.pop_front();
  endtask

  task automatic check_line(bit from_link, int unsigned port, logic [TXN_W-1:0] txn, data_t data0,
                            data_t data1, string what);
    acb_beat_t beat;
    logic [1:0] got;
    got = '0;
    for (int index = 0; index < 2; index++) begin
      get_beat(from_link, port, beat);
      check(beat.tag.txn == txn, $sformatf("%s: beat tag %h, expected %h", what, beat.tag.txn, txn
            ));
      check(!got[beat.tag.beat], $sformatf("%s: beat %0d twice", what, beat.tag.beat));
      got[beat.tag.beat] = 1'b1;
      check(beat.data == (beat.tag.beat ? data1 : data0), $sformatf(
            "%s: beat %0d data", what, beat.tag.beat));
    end
  endtask

  task automatic expect_quiet(channel_e channel, int unsigned port, int unsigned cycles,
                              string what);
    repeat (cycles) @(posedge clk);
    check(seen_count(channel, port) == 0, $sformatf("%s: unexpected %s", what, channel.name()));
  endtask

  function automatic bit is_rt_id(logic [TXN_W-1:0] txn);
    acb_txn_t id;
    id = acb_txn_t'(txn);
    return (id.unit == UNIT_RT) && (id.slice == SLICE) && (int'(id.index) < N);
  endfunction

  function automatic bit is_rts_id(logic [TXN_W-1:0] txn);
    acb_txn_t id;
    id = acb_txn_t'(txn);
    return (id.unit == UNIT_RTS) && (id.slice == SLICE) && (int'(id.index) < RTS_PER_LINK * NP);
  endfunction

  // one read from request to free, scripted home and caching domain
  task automatic run_read(acb_opcode_e opcode, int unsigned link, logic [LINE_ADDR_W-1:0] addr,
                          acb_state_e grant_state, bit comp_only, acb_resp_e resp,
                          int unsigned ack_delay);
    acb_msg_t               msg;
    logic     [  TXN_W-1:0] cd_txn;
    logic     [  TXN_W-1:0] rt_txn;
    logic     [  TXN_W-1:0] ht_txn;
    logic     [AGENT_W-1:0] agent;
    data_t                  data0;
    data_t                  data1;
    bit                     with_data;
    bit                     needs_ack;
    string                  what;

    what      = $sformatf("%s link %0d", opcode.name(), link);
    cd_txn    = new_cd_txn();
    ht_txn    = new_ht_txn();
    agent     = AGENT_W'($urandom);
    data0     = random_data();
    data1     = random_data();
    with_data = !comp_only && (resp == RESP_OK);
    needs_ack = (opcode != OP_RD_DEVICE) && (resp == RESP_OK);

    send_request(opcode, addr, link, agent, cd_txn);
    get_msg(CH_LINK_REQ, link, msg);
    check(msg.opcode == opcode, {what, ": request opcode"});
    check(msg.addr == addr, {what, ": request address"});
    check(is_rt_id(msg.txn), {what, ": request txn is not an RT id"});
    check(msg.src_socket == OWN, {what, ": request source socket"});
    check(msg.dst_socket == socket_of(OWN, PEER_W'(link), 3'(NUM_SOCKETS)), {what, ": destination"
          });
    rt_txn = msg.txn;

    if (with_data) begin
      send_read(link, rt_txn, ht_txn, grant_state, agent, data0, data1, coin());
    end else begin
      send_home(link, OP_COMP, rt_txn, ht_txn, grant_state, resp, 1'b0);
    end

    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == (with_data ? OP_GRANT : OP_COMP), {what, ": caching-domain response opcode"
          });
    check(msg.txn == cd_txn, {what, ": caching-domain response txn"});
    check(msg.rtxn == rt_txn, {what, ": caching-domain response rtxn"});
    check(msg.agent == agent, {what, ": caching-domain response agent"});
    check(msg.state == grant_state, {what, ": caching-domain response state"});
    check(msg.resp == resp, {what, ": caching-domain response resp"});
    check(msg.data_follows == with_data, {what, ": data_follows"});
    if (with_data) begin
      check_line(1'b0, 0, cd_txn, data0, data1, what);
    end

    // the home sees no ack before the caching domain acked
    if (needs_ack) begin
      expect_quiet(CH_LINK_RSP, link, ack_delay, {what, ": ack before the caching domain ack"});
      send_cd(OP_ACK, rt_txn, ST_I, 1'b0, 1'b0);
      get_msg(CH_LINK_RSP, link, msg);
      check(msg.opcode == OP_ACK, {what, ": ack opcode"});
      check(msg.txn == ht_txn, {what, ": ack txn"});
      check(msg.dst_socket == socket_of(OWN, PEER_W'(link), 3'(NUM_SOCKETS)), {what, ": ack socket"
            });
    end else begin
      expect_quiet(CH_LINK_RSP, link, 20, {what, ": ack without need"});
    end
  endtask

  // one write or writeback from request to completion
  task automatic run_write(acb_opcode_e opcode, int unsigned link, logic [LINE_ADDR_W-1:0] addr);
    acb_msg_t                   msg;
    logic      [     TXN_W-1:0] cd_txn;
    logic      [     TXN_W-1:0] rt_txn;
    logic      [     TXN_W-1:0] ht_txn;
    logic      [   AGENT_W-1:0] agent;
    logic      [BEAT_BYTES-1:0] byte_en;
    data_t                      data0;
    data_t                      data1;
    acb_beat_t                  beat;
    string                      what;

    what    = $sformatf("%s link %0d", opcode.name(), link);
    cd_txn  = new_cd_txn();
    ht_txn  = new_ht_txn();
    agent   = AGENT_W'($urandom);
    data0   = random_data();
    data1   = random_data();
    byte_en = (opcode == OP_WR_DEVICE) ? BEAT_BYTES'($urandom) : '1;

    send_request(opcode, addr, link, agent, cd_txn);
    if (opcode != OP_WB_CLEAN) begin
      get_msg(CH_DIE_RSP, 0, msg);
      check(msg.opcode == OP_WR_GO, {what, ": WR_GO to the caching domain"});
      check(msg.txn == cd_txn, {what, ": WR_GO txn"});
      check(is_rt_id(msg.rtxn), {what, ": WR_GO rtxn"});
      rt_txn = msg.rtxn;
      send_beats(1'b0, $urandom_range(NP - 1), rt_txn, agent, data0, data1, coin(), byte_en);
    end

    get_msg(CH_LINK_REQ, link, msg);
    check(msg.opcode == opcode, {what, ": request opcode"});
    check(msg.addr == addr, {what, ": request address"});
    if (opcode == OP_WB_CLEAN) begin
      rt_txn = msg.txn;
    end
    check(msg.txn == rt_txn, {what, ": request txn"});

    if (opcode != OP_WB_CLEAN) begin
      send_home(link, OP_WR_GO, rt_txn, ht_txn, ST_I, RESP_OK, 1'b0);
      for (int index = 0; index < 2; index++) begin
        get_beat(1'b1, link, beat);
        check(beat.tag.txn == ht_txn, {what, ": beat to the home not tagged with the HT id"});
        check(beat.data == (beat.tag.beat ? data1 : data0), {what, ": beat data"});
        check(beat.tag.byte_en == byte_en, {what, ": byte enables"});
      end
    end

    expect_quiet(CH_DIE_RSP, 0, 10, {what, ": completion before the home's COMP"});
    send_home(link, OP_COMP, rt_txn, ht_txn, ST_I, RESP_OK, 1'b0);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_COMP, {what, ": COMP to the caching domain"});
    check(msg.txn == cd_txn, {what, ": COMP txn"});
    check(msg.resp == RESP_OK, {what, ": COMP resp"});
  endtask

  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while (free_entries != N || request_queue.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_CYCLES) begin
        $fatal(1, "tb_rt: %0d of %0d entries came back", free_entries, N);
      end
    end
  endtask

  // a fence holds until reset, which ends each fenced case
  task automatic reset_after_fence();
    rst_n = 1'b0;
    fence <= '0;
    repeat (5) @(posedge clk);
    idle_expected = 1'b0;
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    for (int port = 0; port < NP; port++) begin
      link_req_seen[port].delete();
      link_rsp_seen[port].delete();
      link_dat_seen[port].delete();
    end
  endtask

  // directed tests
  task automatic test_reads();
    for (int unsigned link = 0; link < NP; link++) begin
      run_read(OP_RD_SHARED, link, slice_addr(100 + link), ST_S, 1'b0, RESP_OK, 5);
      run_read(OP_RD_SHARED, link, slice_addr(110 + link), ST_O, 1'b0, RESP_OK, 5);
      run_read(OP_RD_SHARED, link, slice_addr(120 + link), ST_M, 1'b0, RESP_OK, 5);
      run_read(OP_RD_UNIQUE, link, slice_addr(200 + link), ST_M, 1'b0, RESP_OK, 5);
      run_read(OP_CLEAN_UNIQUE, link, slice_addr(300 + link), ST_E, 1'b1, RESP_OK, 5);
      run_read(OP_CLEAN_UNIQUE, link, slice_addr(310 + link), ST_E, 1'b0, RESP_OK, 5);
      run_read(OP_RD_DEVICE, link, slice_addr(400 + link), ST_I, 1'b0, RESP_OK, 0);
      run_read(OP_RD_SHARED, link, slice_addr(500 + link), ST_I, 1'b1, RESP_ERR, 0);
    end
    wait_idle();
  endtask

  task automatic test_ack_order();
    run_read(OP_RD_UNIQUE, 0, slice_addr(600), ST_M, 1'b0, RESP_OK, 200);
    wait_idle();
  endtask

  task automatic test_writes();
    for (int unsigned link = 0; link < NP; link++) begin
      run_write(OP_WR_DEVICE, link, slice_addr(700 + link));
      run_write(OP_WB_DIRTY, link, slice_addr(800 + link));
      run_write(OP_WB_CLEAN, link, slice_addr(900 + link));
    end
    wait_idle();
  endtask

  // The home refuses a write after its data. A COMP ahead of the home's WR_GO names no waiting
  // entry and is dropped, so the write still ends with the error COMP that follows its data.
  task automatic test_write_error();
    acb_msg_t              msg;
    acb_beat_t             beat;
    logic      [TXN_W-1:0] cd_txn;
    logic      [TXN_W-1:0] rt_txn;
    logic      [TXN_W-1:0] ht_txn;
    int unsigned           reports;

    cd_txn = new_cd_txn();
    ht_txn = new_ht_txn();
    send_request(OP_WR_DEVICE, slice_addr(1600), 0, 6'd3, cd_txn);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_WR_GO, "refused write: WR_GO");
    rt_txn = msg.rtxn;
    get_msg(CH_LINK_REQ, 0, msg);

    // COMP before the WR_GO, which names no waiting entry
    idle_expected = 1'b1;
    reports       = idle_reports;
    send_home(0, OP_COMP, rt_txn, ht_txn, ST_I, RESP_ERR, 1'b0);
    expect_quiet(CH_DIE_RSP, 0, 50, "refused write: COMP taken before the home's WR_GO");
    check(free_entries == N - 1, "refused write: entry freed by a COMP before the WR_GO");
    check(idle_reports == reports + 1, "refused write: COMP before the WR_GO not reported once");
    idle_expected = 1'b0;

    send_home(0, OP_WR_GO, rt_txn, ht_txn, ST_I, RESP_OK, 1'b0);
    expect_quiet(CH_DIE_RSP, 0, 50, "refused write: COMP before the beats");
    send_beats(1'b0, 0, rt_txn, 6'd3, random_data(), random_data(), 1'b0, '1);
    for (int index = 0; index < 2; index++) begin
      get_beat(1'b1, 0, beat);
      check(beat.tag.txn == ht_txn, "refused write: beat to the home not tagged with the HT id");
    end
    send_home(0, OP_COMP, rt_txn, ht_txn, ST_I, RESP_ERR, 1'b0);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_COMP && msg.txn == cd_txn, "refused write: COMP");
    check(msg.resp == RESP_ERR, "refused write: COMP resp");
    wait_idle();
  endtask

  // The home is fenced after the write's WR_GO went to the caching domain, whose beats come late.
  // The entry ends with an error COMP, sent only once both beats are in.
  task automatic test_write_fenced(acb_opcode_e opcode, logic ordered, bit home_wr_go);
    acb_msg_t                   msg;
    logic      [     TXN_W-1:0] cd_txn;
    logic      [     TXN_W-1:0] rt_txn;
    logic      [   AGENT_W-1:0] agent;
    logic      [ ORD_SEQ_W-1:0] ord_seq;
    int unsigned                link;
    int unsigned                written;
    string                      what;

    link    = $urandom_range(NP - 1);
    cd_txn  = new_cd_txn();
    agent   = AGENT_W'($urandom);
    ord_seq = ORD_SEQ_W'($urandom);
    what    = $sformatf("fenced %s%s link %0d%s", ordered ? "ordered " : "", opcode.name(), link,
                        home_wr_go ? " after the home's WR_GO" : "");

    send_request(opcode, slice_addr(1800 + link), link, agent, cd_txn, ordered, ord_seq);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_WR_GO && msg.txn == cd_txn, {what, ": WR_GO"});
    rt_txn = msg.rtxn;
    get_msg(CH_LINK_REQ, link, msg);
    check(msg.txn == rt_txn, {what, ": request txn"});
    if (home_wr_go) begin
      send_home(link, OP_WR_GO, rt_txn, new_ht_txn(), ST_I, RESP_OK, 1'b0);
    end
    repeat (10) @(posedge clk);

    // fence with the beats still at the caching domain
    @(posedge clk);
    fence <= NP'(1) << link;
    expect_quiet(CH_DIE_RSP, 0, 100, {what, ": COMP before the beats"});
    check(free_entries == N - 1, {what, ": entry freed before its beats arrived"});

    written = die_beats_written;
    send_beats(1'b0, link, rt_txn, agent, random_data(), random_data(), coin(), '1);
    get_msg(CH_DIE_RSP, 0, msg);
    check(die_beats_written - written == 2, {what, ": COMP before both beats were written"});
    check(msg.opcode == OP_COMP && msg.txn == cd_txn, {what, ": COMP"});
    check(msg.resp == RESP_ERR, {what, ": COMP resp"});
    check(msg.ordered == ordered, {what, ": COMP ordered"});
    if (ordered) begin
      check(msg.ord_src == ORD_SRC_W'(agent) && msg.ord_seq == ord_seq, {what, ": COMP stamp"});
    end
    wait_idle();
    expect_quiet(CH_DIE_RSP, 0, 20, {what, ": second answer"});

    reset_after_fence();
  endtask

  // The home is fenced with a read outstanding. A read not yet answered ends with an error COMP.
  // A read whose GRANT came with beat 0 alone gets beat 1 made up, poisoned and zero.
  task automatic test_read_fenced(bit answered);
    acb_msg_t                   msg;
    acb_beat_t                  beat;
    acb_grant_tag_t             grant;
    logic      [     TXN_W-1:0] cd_txn;
    logic      [     TXN_W-1:0] rt_txn;
    logic      [   AGENT_W-1:0] agent;
    logic      [           1:0] got;
    data_t                      data0;
    int unsigned                link;
    string                      what;

    link   = $urandom_range(NP - 1);
    cd_txn = new_cd_txn();
    agent  = AGENT_W'($urandom);
    data0  = random_data();
    what   = $sformatf("fenced read link %0d%s", link, answered ? " after its GRANT" : "");

    send_request(OP_RD_SHARED, slice_addr(1850 + 4 * answered + link), link, agent, cd_txn);
    get_msg(CH_LINK_REQ, link, msg);
    rt_txn = msg.txn;
    if (answered) begin
      grant                = '{valid: 1'b1, state: ST_S, resp: RESP_OK, rtxn: new_ht_txn()};
      beat                 = '0;
      beat.tag.txn         = rt_txn;
      beat.tag.agent       = agent;
      beat.tag.byte_en     = '1;
      beat.data            = data0;
      home_dat_queue[link].push_back(beat);
      home_grant_queue[link].push_back(grant);
      get_msg(CH_DIE_RSP, 0, msg);
      check(msg.opcode == OP_GRANT && msg.txn == cd_txn && msg.data_follows, {what, ": GRANT"});
    end
    repeat (10) @(posedge clk);

    @(posedge clk);
    fence <= NP'(1) << link;
    if (answered) begin
      got = '0;
      for (int index = 0; index < 2; index++) begin
        get_beat(1'b0, 0, beat);
        check(beat.tag.txn == cd_txn && !got[beat.tag.beat], {what, ": beat tag"});
        got[beat.tag.beat] = 1'b1;
        if (beat.tag.beat) begin
          check(beat.tag.poison && beat.data == '0 && beat.tag.byte_en == '1,
                {what, ": missing beat not poisoned with zero data"});
        end else begin
          check(!beat.tag.poison && beat.data == data0, {what, ": beat 0"});
        end
      end
      // the packer of the fenced link drops whatever the entry still sends
      send_cd(OP_ACK, rt_txn, ST_I, 1'b0, 1'b0);
    end else begin
      get_msg(CH_DIE_RSP, 0, msg);
      check(msg.opcode == OP_COMP && msg.txn == cd_txn && msg.agent == agent, {what, ": COMP"});
      check(msg.resp == RESP_ERR && !msg.data_follows, {what, ": COMP resp"});
    end
    wait_idle();
    expect_quiet(CH_DIE_RSP, 0, 20, {what, ": second answer"});

    reset_after_fence();
  endtask

  // A read whose home never answers. Its wait expires at the third step boundary of the
  // remote-home limit and is reported once, with the home, the line and the entry's id. The bench
  // then fences the home within a few cycles, as the containment unit does.
  task automatic test_home_timeout();
    acb_msg_t                   msg;
    logic      [     TXN_W-1:0] cd_txn;
    logic      [     TXN_W-1:0] rt_txn;
    logic      [LINE_ADDR_W-1:0] addr;
    int unsigned                link;
    int unsigned                seen;

    link   = $urandom_range(NP - 1);
    cd_txn = new_cd_txn();
    addr   = slice_addr(1870 + link);
    @(posedge clk);
    steps[WAIT_HOME] <= WAIT_COUNT_W'(3);
    send_request(OP_RD_SHARED, addr, link, AGENT_W'(5), cd_txn);
    get_msg(CH_LINK_REQ, link, msg);
    rt_txn = msg.txn;
    seen   = expiries;

    for (int boundary = 1; boundary <= 3; boundary++) begin
      @(posedge clk);
      step[WAIT_HOME] <= 1'b1;
      @(posedge clk);
      step[WAIT_HOME] <= 1'b0;
      for (int waited = 0; waited < 6 && expiries == seen; waited++) begin
        @(posedge clk);
      end
      check(expiries - seen == ((boundary == 3) ? 1 : 0),
            $sformatf("home timeout: %0d expiries after %0d step boundaries", expiries - seen, boundary));
    end
    fence <= NP'(1) << link;
    check(expiry_peers == NP'(1) << link && expiry_addr == addr && expiry_txn == rt_txn,
          $sformatf("home timeout: expiry peers %b line %h txn %h, expected txn %h", expiry_peers,
                    expiry_addr, expiry_txn, rt_txn));
    for (int boundary = 0; boundary < 2; boundary++) begin
      @(posedge clk);
      step[WAIT_HOME] <= 1'b1;
      @(posedge clk);
      step[WAIT_HOME] <= 1'b0;
      repeat (6) @(posedge clk);
    end
    check(expiries - seen == 1, "home timeout: reported again after the fence");
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_COMP && msg.txn == cd_txn && msg.resp == RESP_ERR, "home timeout: COMP");
    wait_idle();
    steps <= '1;
    reset_after_fence();
  endtask

  // Beat 0 whose GRANT tag has RESP_ERR or a state the read is never granted names no waiting
  // entry. It stays at the port, nothing reaches the die, and the fence ends the read in error.
  task automatic test_grant_refused(acb_opcode_e opcode, acb_state_e state, acb_resp_e resp,
                                    bit beat1_first);
    acb_msg_t                   msg;
    acb_grant_tag_t             grant;
    logic      [     TXN_W-1:0] cd_txn;
    logic      [     TXN_W-1:0] rt_txn;
    logic      [   AGENT_W-1:0] agent;
    int unsigned                link;
    int unsigned                reports;
    string                      what;

    link   = $urandom_range(NP - 1);
    cd_txn = new_cd_txn();
    agent  = AGENT_W'($urandom);
    what   = $sformatf("%s granted state %0d resp %0d link %0d%s", opcode.name(), state, resp, link,
                       beat1_first ? " after beat 1" : "");

    send_request(opcode, slice_addr(1900 + link), link, agent, cd_txn);
    get_msg(CH_LINK_REQ, link, msg);
    rt_txn = msg.txn;

    idle_expected = 1'b1;
    reports       = idle_reports;
    grant         = '{valid: 1'b1, state: state, resp: resp, rtxn: new_ht_txn()};
    send_beats(1'b1, link, rt_txn, agent, random_data(), random_data(), beat1_first, '1, grant);
    expect_quiet(CH_DIE_RSP, 0, 100, {what, ": answer before the fence"});
    check(idle_reports != reports, {what, ": beat 0 not reported"});
    check(link_dat_valid_in[link] && !link_dat_ready_in[link]
          && (link_dat_beat_in[link].tag.beat == 1'b0), {what, ": beat 0 taken"});

    @(posedge clk);
    fence <= NP'(1) << link;
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_COMP && msg.txn == cd_txn, {what, ": COMP"});
    check(msg.resp == RESP_ERR, {what, ": COMP resp"});
    repeat (20) @(posedge clk);
    check(die_dat_seen.size() == 0, {what, ": beat on die"});
    wait_idle();

    // the unpacker would drop the beat at the fence, and reset clears the held one here
    home_dat_queue[link].delete();
    home_grant_queue[link].delete();
    reset_after_fence();
  endtask

  // A CLEAN_UNIQUE's COMP with a state other than E or M, or with a resp that is neither RESP_OK
  // nor RESP_ERR, names no waiting entry. Nothing reaches the die, and the fence ends the upgrade.
  task automatic test_comp_refused(acb_state_e state, acb_resp_e resp);
    acb_msg_t                 msg;
    logic     [  TXN_W-1:0] cd_txn;
    logic     [  TXN_W-1:0] rt_txn;
    logic     [AGENT_W-1:0] agent;
    int unsigned            link;
    int unsigned            reports;
    string                  what;

    link   = $urandom_range(NP - 1);
    cd_txn = new_cd_txn();
    agent  = AGENT_W'($urandom);
    what   = $sformatf("CLEAN_UNIQUE COMP state %0d resp %0d link %0d", state, resp, link);

    send_request(OP_CLEAN_UNIQUE, slice_addr(1950 + link), link, agent, cd_txn);
    get_msg(CH_LINK_REQ, link, msg);
    rt_txn = msg.txn;

    idle_expected = 1'b1;
    reports       = idle_reports;
    send_home(link, OP_COMP, rt_txn, new_ht_txn(), state, resp, 1'b0);
    expect_quiet(CH_DIE_RSP, 0, 100, {what, ": answer before the fence"});
    check(idle_reports == reports + 1, {what, ": COMP not reported once"});

    @(posedge clk);
    fence <= NP'(1) << link;
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_COMP && msg.txn == cd_txn, {what, ": COMP"});
    check(msg.resp == RESP_ERR, {what, ": COMP resp"});
    expect_quiet(CH_LINK_RSP, link, 20, {what, ": ack"});
    wait_idle();

    reset_after_fence();
  endtask

  // a request the requester cannot serve is completed with an error at once
  task automatic test_local_error();
    acb_msg_t             msg;
    logic     [TXN_W-1:0] cd_txn;

    cd_txn = new_cd_txn();
    send_request(OP_FENCE, slice_addr(1700), 0, 6'd4, cd_txn);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_COMP && msg.txn == cd_txn, "fence: COMP");
    check(msg.resp == RESP_ERR, "fence: COMP resp");
    expect_quiet(CH_LINK_REQ, 0, 20, "fence: request to the home");
    wait_idle();
  endtask

  // a remote snoop meets a writeback of its line
  task automatic test_writeback_snoop(bit data_late);
    acb_msg_t                      msg;
    acb_msg_t                      snp;
    logic        [      TXN_W-1:0] cd_txn;
    logic        [      TXN_W-1:0] rt_txn;
    logic        [      TXN_W-1:0] ht_txn;
    logic        [      TXN_W-1:0] home_snp_txn;
    logic        [LINE_ADDR_W-1:0] addr;
    data_t                         data0;
    data_t                         data1;
    int unsigned                   link;
    string                         what;

    what         = $sformatf("writeback crossing a snoop, data %s", data_late ? "late" : "early");
    link         = NP - 1;
    addr         = slice_addr(data_late ? 1000 : 1001);
    cd_txn       = new_cd_txn();
    ht_txn       = new_ht_txn();
    home_snp_txn = make_txn(UNIT_SNP, 1'b0, 200 + data_late);
    data0        = random_data();
    data1        = random_data();

    send_request(OP_WB_DIRTY, addr, link, 6'd5, cd_txn);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_WR_GO, {what, ": WR_GO"});
    rt_txn = msg.rtxn;
    if (!data_late) begin
      send_beats(1'b0, 0, rt_txn, 6'd5, data0, data1, 1'b0, '1);
    end
    get_msg(CH_LINK_REQ, link, msg);
    check(msg.opcode == OP_WB_DIRTY, {what, ": writeback request"});

    // the home snoops before it handles the writeback
    send_snoop(link, OP_SNP_UNIQUE, addr, home_snp_txn);
    get_msg(CH_DIE_SNP, 0, snp);
    check(snp.opcode == OP_SNP_UNIQUE, {what, ": snoop opcode"});
    check(snp.addr == addr, {what, ": snoop address"});
    check(is_rts_id(snp.txn), {what, ": snoop txn is not an RTS id"});
    send_cd(OP_SNP_RESP, snp.txn, ST_I, 1'b0, 1'b0);
    if (data_late) begin
      repeat (30) @(posedge clk);
      check(link_dat_seen[link].size() == 0, {what, ": beats before the writeback data"});
      send_beats(1'b0, 1, rt_txn, 6'd5, data0, data1, 1'b1, '1);
    end
    get_msg(CH_LINK_RSP, link, msg);
    check(msg.opcode == OP_SNP_RESP, {what, ": snoop response opcode"});
    check(msg.txn == home_snp_txn, {what, ": snoop response txn"});
    check(msg.state == ST_I, {what, ": snoop response state"});
    check(msg.dirty && msg.data_follows, {what, ": snoop response carries dirty data"});
    check_line(1'b1, link, home_snp_txn, data0, data1, {what, ": snoop data"});

    // the writeback still runs and reaches the home stale
    send_home(link, OP_WR_GO, rt_txn, ht_txn, ST_I, RESP_OK, 1'b0);
    check_line(1'b1, link, ht_txn, data0, data1, {what, ": writeback data"});
    send_home(link, OP_COMP, rt_txn, ht_txn, ST_I, RESP_OK, 1'b0);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_COMP && msg.txn == cd_txn, {what, ": writeback COMP"});
    wait_idle();
  endtask

  // two snoops meet one writeback: only the first answer takes its data
  task automatic test_writeback_two_snoops(bit together);
    acb_msg_t                      msg;
    acb_msg_t                      snp         [2];
    acb_msg_t                      answer      [2];
    logic        [      TXN_W-1:0] cd_txn;
    logic        [      TXN_W-1:0] rt_txn;
    logic        [      TXN_W-1:0] ht_txn;
    logic        [      TXN_W-1:0] home_snp_txn[2];
    logic        [LINE_ADDR_W-1:0] addr;
    data_t                         data0;
    data_t                         data1;
    int unsigned                   link;
    int unsigned                   with_data;
    string                         what;

    what   = $sformatf("writeback meeting two snoops, %s", together ? "together" : "in turn");
    link   = 0;
    addr   = slice_addr(together ? 1010 : 1011);
    cd_txn = new_cd_txn();
    ht_txn = new_ht_txn();
    data0  = random_data();
    data1  = random_data();
    for (int index = 0; index < 2; index++) begin
      home_snp_txn[index] = make_txn(UNIT_SNP, 1'b0, 210 + 2 * together + index);
    end

    send_request(OP_WB_DIRTY, addr, link, 6'd6, cd_txn);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_WR_GO, {what, ": WR_GO"});
    rt_txn = msg.rtxn;
    send_beats(1'b0, 0, rt_txn, 6'd6, data0, data1, 1'b0, '1);
    get_msg(CH_LINK_REQ, link, msg);
    check(msg.opcode == OP_WB_DIRTY, {what, ": writeback request"});

    if (together) begin
      send_snoop(link, OP_SNP_UNIQUE, addr, home_snp_txn[0]);
      send_snoop(link, OP_SNP_SHARED, addr, home_snp_txn[1]);
      get_msg(CH_DIE_SNP, 0, snp[0]);
      get_msg(CH_DIE_SNP, 0, snp[1]);
      send_cd(OP_SNP_RESP, snp[0].txn, ST_I, 1'b0, 1'b0);
      send_cd(OP_SNP_RESP, snp[1].txn, ST_I, 1'b0, 1'b0);
      get_msg(CH_LINK_RSP, link, answer[0]);
      get_msg(CH_LINK_RSP, link, answer[1]);
    end else begin
      for (int index = 0; index < 2; index++) begin
        send_snoop(link, index == 0 ? OP_SNP_UNIQUE : OP_SNP_SHARED, addr, home_snp_txn[index]);
        get_msg(CH_DIE_SNP, 0, snp[index]);
        check(snp[index].addr == addr, {what, ": snoop address"});
        send_cd(OP_SNP_RESP, snp[index].txn, ST_I, 1'b0, 1'b0);
        get_msg(CH_LINK_RSP, link, answer[index]);
        check(answer[index].txn == home_snp_txn[index], {what, ": snoop response order"});
        if (index == 0) begin
          check(answer[0].data_follows, {what, ": first snoop without the writeback data"});
          check_line(1'b1, link, home_snp_txn[0], data0, data1, {what, ": first snoop data"});
        end
      end
    end

    // exactly one answer carries the writeback data
    with_data = 0;
    for (int index = 0; index < 2; index++) begin
      check(answer[index].opcode == OP_SNP_RESP, {what, ": snoop response opcode"});
      check(answer[index].state == ST_I, {what, ": snoop response state"});
      if (answer[index].data_follows) begin
        with_data++;
        check(answer[index].dirty, {what, ": writeback data not dirty"});
        if (together) begin
          check_line(1'b1, link, answer[index].txn, data0, data1, {what, ": snoop data"});
        end
      end else begin
        check(!answer[index].dirty, {what, ": dirty answer without data"});
      end
    end
    check(with_data == 1, $sformatf("%s: %0d answers carry the writeback data", what, with_data));
    repeat (30) @(posedge clk);
    check(link_dat_seen[link].size() == 0, {what, ": beats for the second snoop"});

    send_home(link, OP_WR_GO, rt_txn, ht_txn, ST_I, RESP_OK, 1'b0);
    check_line(1'b1, link, ht_txn, data0, data1, {what, ": writeback data"});
    send_home(link, OP_COMP, rt_txn, ht_txn, ST_I, RESP_OK, 1'b0);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_COMP && msg.txn == cd_txn, {what, ": writeback COMP"});
    wait_idle();
  endtask

  // a writeback frees while a snoop of another line is still held at the caching domain
  task automatic test_writeback_unrelated_snoop();
    acb_msg_t                      msg;
    acb_msg_t                      snp;
    acb_msg_t                      held;
    logic        [      TXN_W-1:0] cd_txn;
    logic        [      TXN_W-1:0] rt_txn;
    logic        [      TXN_W-1:0] ht_txn;
    logic        [      TXN_W-1:0] home_snp_txn;
    logic        [      TXN_W-1:0] held_snp_txn;
    logic        [LINE_ADDR_W-1:0] addr;
    data_t                         data0;
    data_t                         data1;
    int unsigned                   link;
    int unsigned                   waited;
    string                         what;

    what         = "writeback beside an unrelated snoop";
    link         = 0;
    addr         = slice_addr(1020);
    cd_txn       = new_cd_txn();
    ht_txn       = new_ht_txn();
    home_snp_txn = make_txn(UNIT_SNP, 1'b0, 220);
    held_snp_txn = make_txn(UNIT_SNP, 1'b0, 221);
    data0        = random_data();
    data1        = random_data();

    send_request(OP_WB_DIRTY, addr, link, 6'd7, cd_txn);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_WR_GO, {what, ": WR_GO"});
    rt_txn = msg.rtxn;
    send_beats(1'b0, 0, rt_txn, 6'd7, data0, data1, 1'b0, '1);
    get_msg(CH_LINK_REQ, link, msg);
    check(msg.opcode == OP_WB_DIRTY, {what, ": writeback request"});

    // A snoop of the line takes the writeback data first, so the snoop slot that is reused below
    // still holds this writeback's index once it is idle again.
    send_snoop(link, OP_SNP_UNIQUE, addr, home_snp_txn);
    get_msg(CH_DIE_SNP, 0, snp);
    send_cd(OP_SNP_RESP, snp.txn, ST_I, 1'b0, 1'b0);
    get_msg(CH_LINK_RSP, link, msg);
    check(msg.txn == home_snp_txn, {what, ": first snoop response txn"});
    check(msg.dirty && msg.data_follows, {what, ": first snoop without the writeback data"});
    check_line(1'b1, link, home_snp_txn, data0, data1, {what, ": first snoop data"});

    // another line, no answer from the caching domain yet
    send_snoop(link, OP_SNP_SHARED, slice_addr(1021), held_snp_txn);
    get_msg(CH_DIE_SNP, 0, held);
    check(held.addr == slice_addr(1021), {what, ": held snoop address"});
    check(held.txn == snp.txn, {what, ": held snoop did not reuse the idle slot"});

    // the writeback completes and frees
    send_home(link, OP_WR_GO, rt_txn, ht_txn, ST_I, RESP_OK, 1'b0);
    check_line(1'b1, link, ht_txn, data0, data1, {what, ": writeback data"});
    send_home(link, OP_COMP, rt_txn, ht_txn, ST_I, RESP_OK, 1'b0);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_COMP && msg.txn == cd_txn, {what, ": writeback COMP"});
    waited = 0;
    while (free_entries != N && waited < FREE_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(free_entries == N, {what, ": writeback entry held by the unrelated snoop"});
    check(link_rsp_seen[link].size() == 0, {what, ": held snoop answered early"});

    send_cd(OP_SNP_RESP, held.txn, ST_I, 1'b0, 1'b0);
    get_msg(CH_LINK_RSP, link, msg);
    check(msg.opcode == OP_SNP_RESP && msg.txn == held_snp_txn, {what, ": held snoop response"});
    check(msg.state == ST_I && !msg.dirty && !msg.data_follows, {what, ": held snoop state"});
    repeat (30) @(posedge clk);
    check(link_dat_seen[link].size() == 0, {what, ": beats for the held snoop"});
    wait_idle();
  endtask

  // a remote snoop answered from the caching domain with data
  task automatic test_snoop_data();
    acb_msg_t             msg;
    acb_msg_t             snp;
    logic     [TXN_W-1:0] home_snp_txn;
    data_t                data0;
    data_t                data1;

    home_snp_txn = make_txn(UNIT_SNP, 1'b1, 77);
    data0        = random_data();
    data1        = random_data();
    send_snoop(0, OP_SNP_SHARED, slice_addr(1100), home_snp_txn);
    get_msg(CH_DIE_SNP, 0, snp);
    check(snp.opcode == OP_SNP_SHARED, "snoop with data: opcode");
    send_beats(1'b0, 0, snp.txn, 6'd0, data0, data1, 1'b1, '1);
    send_cd(OP_SNP_RESP, snp.txn, ST_O, 1'b1, 1'b1);
    get_msg(CH_LINK_RSP, 0, msg);
    check(msg.opcode == OP_SNP_RESP && msg.txn == home_snp_txn, "snoop with data: response");
    check(msg.state == ST_O && msg.dirty && msg.data_follows, "snoop with data: state");
    check_line(1'b1, 0, home_snp_txn, data0, data1, "snoop with data: beats");
  endtask

  // a remote snoop never waits behind a read whose grant has not arrived
  task automatic test_snoop_passes_read();
    acb_msg_t                   msg;
    acb_msg_t                   snp;
    logic     [      TXN_W-1:0] cd_txn;
    logic     [      TXN_W-1:0] rt_txn;
    logic     [      TXN_W-1:0] ht_txn;
    logic     [      TXN_W-1:0] home_snp_txn;
    logic     [LINE_ADDR_W-1:0] addr;
    data_t                      data0;
    data_t                      data1;

    addr         = slice_addr(1200);
    cd_txn       = new_cd_txn();
    ht_txn       = new_ht_txn();
    home_snp_txn = make_txn(UNIT_SNP, 1'b0, 300);
    data0        = random_data();
    data1        = random_data();

    send_request(OP_RD_UNIQUE, addr, 0, 6'd9, cd_txn);
    get_msg(CH_LINK_REQ, 0, msg);
    rt_txn = msg.txn;

    send_snoop(0, OP_SNP_INV, addr, home_snp_txn);
    get_msg(CH_DIE_SNP, 0, snp);
    check(snp.addr == addr, "snoop past a read: snoop address");
    send_cd(OP_SNP_RESP, snp.txn, ST_I, 1'b0, 1'b0);
    get_msg(CH_LINK_RSP, 0, msg);
    check(msg.opcode == OP_SNP_RESP && msg.txn == home_snp_txn, "snoop past a read: response");
    check(msg.state == ST_I && !msg.data_follows, "snoop past a read: no data");
    check(die_rsp_seen.size() == 0, "snoop past a read: read answered early");

    send_read(0, rt_txn, ht_txn, ST_M, 6'd9, data0, data1, 1'b0);
    get_msg(CH_DIE_RSP, 0, msg);
    check(msg.opcode == OP_GRANT && msg.txn == cd_txn, "snoop past a read: grant");
    check_line(1'b0, 0, cd_txn, data0, data1, "snoop past a read: data");
    send_cd(OP_ACK, rt_txn, ST_I, 1'b0, 1'b0);
    get_msg(CH_LINK_RSP, 0, msg);
    check(msg.opcode == OP_ACK && msg.txn == ht_txn, "snoop past a read: ack");
    wait_idle();
  endtask

  // two local requests to one line: the second waits for the first to free
  task automatic test_same_line();
    acb_msg_t                   msg;
    logic     [      TXN_W-1:0] cd_txn[2];
    logic     [      TXN_W-1:0] rt_txn[2];
    logic     [      TXN_W-1:0] ht_txn[2];
    logic     [LINE_ADDR_W-1:0] addr;
    data_t                      data0;
    data_t                      data1;

    addr = slice_addr(1300);
    for (int index = 0; index < 2; index++) begin
      cd_txn[index] = new_cd_txn();
      ht_txn[index] = new_ht_txn();
      send_request(OP_RD_SHARED, addr, 1 % NP, AGENT_W'(index + 1), cd_txn[index]);
    end

    for (int index = 0; index < 2; index++) begin
      data0 = random_data();
      data1 = random_data();
      get_msg(CH_LINK_REQ, 1 % NP, msg);
      check(msg.addr == addr, "same line: request address");
      rt_txn[index] = msg.txn;
      if (index == 0) begin
        expect_quiet(CH_LINK_REQ, 1 % NP, 100, "same line: second request before the first freed");
      end
      send_read(1 % NP, rt_txn[index], ht_txn[index], ST_S, AGENT_W'(index + 1), data0, data1,
                1'b0);
      get_msg(CH_DIE_RSP, 0, msg);
      check(msg.txn == cd_txn[index], "same line: grants out of order");
      check_line(1'b0, 0, cd_txn[index], data0, data1, "same line: data");
      if (index == 0) begin
        expect_quiet(CH_LINK_REQ, 1 % NP, 60, "same line: second request before the ack");
      end
      send_cd(OP_ACK, rt_txn[index], ST_I, 1'b0, 1'b0);
      get_msg(CH_LINK_RSP, 1 % NP, msg);
      check(msg.opcode == OP_ACK && msg.txn == ht_txn[index], "same line: ack");
    end
    wait_idle();
  endtask

  // snoop entries of one link run out and hold that link only
  task automatic test_snoop_full();
    acb_msg_t    snp      [$];
    acb_msg_t    msg;
    int unsigned answered;

    for (int index = 0; index <= RTS_PER_LINK; index++) begin
      send_snoop(0, OP_SNP_INV, slice_addr(1400 + index), make_txn(UNIT_SNP, 1'b0, 400 + index));
    end
    for (int index = 0; index < RTS_PER_LINK; index++) begin
      get_msg(CH_DIE_SNP, 0, msg);
      snp.push_back(msg);
    end
    expect_quiet(CH_DIE_SNP, 0, 50, "full snoop entries: a ninth snoop went out");
    check(!link_snp_ready[0], "full snoop entries: link 0 still ready");
    check(link_snp_valid[0], "full snoop entries: ninth snoop not held");
    if (NP > 1) begin
      check(link_snp_ready[1], "full snoop entries: link 1 held too");
      send_snoop(1, OP_SNP_INV, slice_addr(1500), make_txn(UNIT_SNP, 1'b0, 500));
      get_msg(CH_DIE_SNP, 0, msg);
      check(msg.addr == slice_addr(1500), "full snoop entries: other link's snoop");
      snp.push_back(msg);
    end

    msg = snp.pop_front();
    send_cd(OP_SNP_RESP, msg.txn, ST_I, 1'b0, 1'b0);
    get_msg(CH_DIE_SNP, 0, msg);
    check(msg.addr == slice_addr(1400 + RTS_PER_LINK), "full snoop entries: ninth snoop");
    snp.push_back(msg);
    while (snp.size() > 0) begin
      msg = snp.pop_front();
      send_cd(OP_SNP_RESP, msg.txn, ST_I, 1'b0, 1'b0);
    end

    answered = 0;
    for (int link = 0; link < 2 && link < NP; link++) begin
      for (int index = 0; index < (link == 0 ? RTS_PER_LINK + 1 : 1); index++) begin
        get_msg(CH_LINK_RSP, link, msg);
        check(msg.opcode == OP_SNP_RESP, "full snoop entries: response");
        answered++;
      end
    end
    check(answered == RTS_PER_LINK + 1 + (NP > 1 ? 1 : 0), "full snoop entries: answers");
  endtask

  // many requests and snoops at once against a reactive home and caching domain
  typedef struct {
    acb_opcode_e           opcode;
    logic [TXN_W-1:0]      rt_txn;
    logic [TXN_W-1:0]      ht_txn;
    logic [TXN_W-1:0]      cd_txn;
    logic [AGENT_W-1:0]    agent;
    int unsigned           link;
    data_t                 data0;
    data_t                 data1;
    logic [BEAT_BYTES-1:0] byte_en;
    logic [1:0]            beats;
    bit                    acked;
    bit                    home_started;
    bit                    home_done;
    bit                    granted;
    bit                    die_done;
  } flight_t;

  typedef struct {
    logic [TXN_W-1:0]       home_txn;
    logic [LINE_ADDR_W-1:0] addr;
    int unsigned            link;
    bit                     answered;
    bit                     with_data;
    data_t                  data0;
    data_t                  data1;
    logic [1:0]             beats;
    bit                     response_seen;
  } snoop_t;

  flight_t     flights      [$];
  snoop_t      snoops       [$];
  int unsigned flight_by_rt [logic [      TXN_W-1:0]];
  int unsigned flight_by_ht [logic [      TXN_W-1:0]];
  int unsigned flight_by_cd [logic [      TXN_W-1:0]];
  acb_opcode_e opcode_by_cd [logic [      TXN_W-1:0]];
  int unsigned link_by_cd   [logic [      TXN_W-1:0]];
  int unsigned snoop_by_home[logic [      TXN_W-1:0]];
  int unsigned snoop_by_addr[logic [LINE_ADDR_W-1:0]];
  int unsigned done_count;
  bit          reactive;
  int unsigned epoch;

  function automatic bit is_write(acb_opcode_e opcode);
    return (opcode == OP_WR_DEVICE) || (opcode == OP_WB_DIRTY);
  endfunction

  // An entry may be reused while its last message to the die still waits in an output queue: the
  // COMP of a write, or the beats of a device read.
  function automatic bit entry_finished(int unsigned serial);
    bit write_done;
    bit device_read_done;
    write_done       = is_write(flights[serial].opcode) && flights[serial].home_done;
    device_read_done = (flights[serial].opcode == OP_RD_DEVICE) && flights[serial].granted;
    return flights[serial].die_done || write_done || device_read_done;
  endfunction

  task automatic home_write(logic [TXN_W-1:0] rt_txn, int unsigned link, int unsigned fork_epoch);
    int unsigned serial;
    int unsigned waited;
    waited = 0;
    while (!(flight_by_rt.exists(
        rt_txn
    ) && !flights[flight_by_rt[rt_txn]].home_started)) begin
      @(posedge clk);
      if (fork_epoch != epoch) begin
        return;
      end
      waited++;
      if (waited > WAIT_CYCLES) begin
        $fatal(1, "tb_rt: write request without a WR_GO to the caching domain");
      end
    end
    serial = flight_by_rt[rt_txn];
    check(is_write(flights[serial].opcode), "random: write request for a read entry");
    check(flights[serial].link == link, "random: write request on the wrong link");
    flights[serial].home_started         = 1'b1;
    flights[serial].ht_txn               = new_ht_txn();
    flight_by_ht[flights[serial].ht_txn] = serial;
    repeat ($urandom_range(30)) @(posedge clk);
    if (fork_epoch == epoch) begin
      send_home(link, OP_WR_GO, rt_txn, flights[serial].ht_txn, ST_I, RESP_OK, 1'b0);
    end
  endtask

  task automatic home_reactor(int unsigned link);
    acb_msg_t    msg;
    acb_beat_t   beat;
    acb_txn_t    id;
    flight_t     flight;
    int unsigned serial;
    while (reactive) begin
      if (link_rsp_seen[link].size() > 0) begin
        msg = link_rsp_seen[link].pop_front();
        if (msg.opcode == OP_SNP_RESP) begin
          check(snoop_by_home.exists(msg.txn), "random: answer to an unknown snoop");
          if (snoop_by_home.exists(msg.txn)) begin
            serial = snoop_by_home[msg.txn];
            check(snoops[serial].answered, "random: snoop answered before the caching domain");
            check(snoops[serial].link == link, "random: snoop answer on the wrong link");
            check(msg.data_follows == snoops[serial].with_data,
                  "random: snoop answer data_follows");
            check(msg.state == (snoops[serial].with_data ? ST_O : ST_I),
                  "random: snoop answer state");
            check(!snoops[serial].response_seen, "random: snoop answered twice");
            snoops[serial].response_seen = 1'b1;
            if (!snoops[serial].with_data || snoops[serial].beats == 2'b11) begin
              done_count++;
            end
          end
        end else begin
          check(msg.opcode == OP_ACK, "random: unexpected response to the home");
          check(flight_by_ht.exists(msg.txn), "random: ack with an unknown HT id");
          if (flight_by_ht.exists(msg.txn)) begin
            serial = flight_by_ht[msg.txn];
            check(flights[serial].acked, "random: ack to the home before the caching domain ack");
            check(msg.rtxn == flights[serial].rt_txn, "random: ack rtxn");
            flight_by_ht.delete(msg.txn);
            done_count++;
          end
        end
      end else if (link_dat_seen[link].size() > 0) begin
        beat = link_dat_seen[link].pop_front();
        id   = acb_txn_t'(beat.tag.txn);
        if (id.unit == UNIT_SNP) begin
          check(snoop_by_home.exists(beat.tag.txn), "random: beat for an unknown snoop");
          if (snoop_by_home.exists(beat.tag.txn)) begin
            serial = snoop_by_home[beat.tag.txn];
            check(snoops[serial].with_data, "random: snoop beat without data");
            check(beat.data == (beat.tag.beat ? snoops[serial].data1 : snoops[serial].data0),
                  "random: snoop data");
            check(!snoops[serial].beats[beat.tag.beat], "random: snoop beat twice");
            snoops[serial].beats[beat.tag.beat] = 1'b1;
            if (snoops[serial].beats == 2'b11 && snoops[serial].response_seen) begin
              done_count++;
            end
          end
        end else begin
          check(flight_by_ht.exists(beat.tag.txn), "random: write beat with an unknown HT id");
          if (flight_by_ht.exists(beat.tag.txn)) begin
            serial = flight_by_ht[beat.tag.txn];
            check(beat.data == (beat.tag.beat ? flights[serial].data1 : flights[serial].data0),
                  "random: write data");
            check(beat.tag.byte_en == flights[serial].byte_en, "random: write byte enables");
            check(!flights[serial].beats[beat.tag.beat], "random: write beat twice");
            flights[serial].beats[beat.tag.beat] = 1'b1;
            if (flights[serial].beats == 2'b11) begin
              flight_by_ht.delete(beat.tag.txn);
              fork
                automatic int unsigned comp_serial = serial;
                automatic int unsigned delay = $urandom_range(20);
                automatic int unsigned fork_epoch = epoch;
                begin
                  repeat (delay) @(posedge clk);
                  if (fork_epoch == epoch) begin
                    flights[comp_serial].home_done = 1'b1;
                    send_home(flights[comp_serial].link, OP_COMP, flights[comp_serial].rt_txn,
                              flights[comp_serial].ht_txn, ST_I, RESP_OK, 1'b0);
                  end
                end
              join_none
            end
          end
        end
      end else if (link_req_seen[link].size() > 0) begin
        msg = link_req_seen[link].pop_front();
        check(is_rt_id(msg.txn), "random: request txn");
        if (is_write(msg.opcode)) begin
          fork
            automatic logic [TXN_W-1:0] rt_txn = msg.txn;
            automatic int unsigned write_link = link;
            automatic int unsigned fork_epoch = epoch;
            home_write(rt_txn, write_link, fork_epoch);
          join_none
        end else begin
          if (flight_by_rt.exists(msg.txn)) begin
            check(entry_finished(flight_by_rt[msg.txn]), "random: RT id reused while busy");
          end
          flight.opcode       = msg.opcode;
          flight.rt_txn       = msg.txn;
          flight.ht_txn       = new_ht_txn();
          flight.cd_txn       = '0;
          flight.agent        = msg.agent;
          flight.link         = link;
          flight.data0        = random_data();
          flight.data1        = random_data();
          flight.byte_en      = '1;
          flight.beats        = '0;
          flight.acked        = 1'b0;
          flight.home_started = 1'b1;
          flight.home_done    = 1'b0;
          flight.granted      = 1'b0;
          flight.die_done     = 1'b0;
          serial              = flights.size();
          flights.push_back(flight);
          flight_by_rt[msg.txn] = serial;
          if (msg.opcode != OP_RD_DEVICE) begin
            flight_by_ht[flight.ht_txn] = serial;
          end
          fork
            automatic flight_t f = flight;
            automatic int unsigned delay = $urandom_range(40);
            automatic int unsigned fork_epoch = epoch;
            begin
              repeat (delay) @(posedge clk);
              if (fork_epoch == epoch) begin
                send_read(f.link, f.rt_txn, f.ht_txn, random_grant_state(f.opcode), f.agent,
                          f.data0, f.data1, coin());
              end
            end
          join_none
        end
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic die_answer_snoop(acb_msg_t snp);
    int unsigned serial;
    int unsigned fork_epoch;
    fork_epoch = epoch;
    check(snoop_by_addr.exists(snp.addr), "random: caching domain snooped an unknown line");
    check(is_rts_id(snp.txn), "random: snoop txn is not an RTS id");
    if (snoop_by_addr.exists(snp.addr)) begin
      serial = snoop_by_addr[snp.addr];
      repeat ($urandom_range(20)) @(posedge clk);
      if (fork_epoch != epoch) begin
        return;
      end
      snoops[serial].answered = 1'b1;
      if (snoops[serial].with_data) begin
        send_beats(1'b0, $urandom_range(NP - 1), snp.txn, 6'd0, snoops[serial].data0,
                   snoops[serial].data1, coin(), '1);
        send_cd(OP_SNP_RESP, snp.txn, ST_O, 1'b1, 1'b1);
      end else begin
        send_cd(OP_SNP_RESP, snp.txn, ST_I, 1'b0, 1'b0);
      end
    end
  endtask

  task automatic die_reactor();
    acb_msg_t    msg;
    acb_beat_t   beat;
    flight_t     flight;
    int unsigned serial;
    while (reactive) begin
      if (die_snp_seen.size() > 0) begin
        msg = die_snp_seen.pop_front();
        fork
          automatic acb_msg_t snp = msg;
          die_answer_snoop(snp);
        join_none
      end else if (die_rsp_seen.size() > 0) begin
        msg = die_rsp_seen.pop_front();
        case (msg.opcode)
          OP_GRANT: begin
            check(flight_by_rt.exists(msg.rtxn), "random: grant for an unknown entry");
            if (flight_by_rt.exists(msg.rtxn)) begin
              flight_by_cd[msg.txn] = flight_by_rt[msg.rtxn];
              flights[flight_by_rt[msg.rtxn]].granted = 1'b1;
            end
          end
          OP_WR_GO: begin
            check(opcode_by_cd.exists(msg.txn), "random: WR_GO for an unknown request");
            check(is_rt_id(msg.rtxn), "random: WR_GO rtxn");
            if (flight_by_rt.exists(msg.rtxn)) begin
              check(entry_finished(flight_by_rt[msg.rtxn]), "random: RT id reused while busy");
            end
            flight.opcode       = opcode_by_cd[msg.txn];
            flight.rt_txn       = msg.rtxn;
            flight.ht_txn       = '0;
            flight.cd_txn       = msg.txn;
            flight.agent        = msg.agent;
            flight.link         = link_by_cd[msg.txn];
            flight.data0        = random_data();
            flight.data1        = random_data();
            flight.byte_en      = (flight.opcode == OP_WR_DEVICE) ? BEAT_BYTES'($urandom) : '1;
            flight.beats        = '0;
            flight.acked        = 1'b0;
            flight.home_started = 1'b0;
            flight.home_done    = 1'b0;
            flight.granted      = 1'b0;
            flight.die_done     = 1'b0;
            serial              = flights.size();
            flights.push_back(flight);
            flight_by_rt[msg.rtxn] = serial;
            flight_by_cd[msg.txn]  = serial;
            fork
              automatic flight_t f = flight;
              automatic int unsigned delay = $urandom_range(20);
              automatic int unsigned fork_epoch = epoch;
              begin
                repeat (delay) @(posedge clk);
                if (fork_epoch == epoch) begin
                  send_beats(1'b0, $urandom_range(NP - 1), f.rt_txn, f.agent, f.data0, f.data1,
                             coin(), f.byte_en);
                end
              end
            join_none
          end
          OP_COMP: begin
            check(flight_by_cd.exists(msg.txn), "random: COMP for an unknown request");
            if (flight_by_cd.exists(msg.txn)) begin
              serial = flight_by_cd[msg.txn];
              check(is_write(flights[serial].opcode), "random: COMP for a read");
              check(flights[serial].beats == 2'b11, "random: COMP before the home had the data");
              check(msg.resp == RESP_OK, "random: COMP resp");
              flights[serial].die_done = 1'b1;
              flight_by_cd.delete(msg.txn);
              done_count++;
            end
          end
          default: check(1'b0, "random: unexpected response to the caching domain");
        endcase
      end else if (die_dat_seen.size() > 0) begin
        beat = die_dat_seen.pop_front();
        check(flight_by_cd.exists(beat.tag.txn), "random: beat before its grant");
        if (flight_by_cd.exists(beat.tag.txn)) begin
          serial = flight_by_cd[beat.tag.txn];
          check(beat.data == (beat.tag.beat ? flights[serial].data1 : flights[serial].data0),
                "random: read data");
          check(!flights[serial].beats[beat.tag.beat], "random: beat twice");
          flights[serial].beats[beat.tag.beat] = 1'b1;
          if (flights[serial].beats == 2'b11) begin
            flight_by_cd.delete(beat.tag.txn);
            flights[serial].die_done = 1'b1;
            if (flights[serial].opcode == OP_RD_DEVICE) begin
              done_count++;
            end else begin
              fork
                automatic int unsigned ack_serial = serial;
                automatic int unsigned delay = $urandom_range(20);
                automatic int unsigned fork_epoch = epoch;
                begin
                  repeat (delay) @(posedge clk);
                  if (fork_epoch == epoch) begin
                    flights[ack_serial].acked = 1'b1;
                    send_cd(OP_ACK, flights[ack_serial].rt_txn, ST_I, 1'b0, 1'b0);
                  end
                end
              join_none
            end
          end
        end
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic start_random(int unsigned requests, int unsigned snoop_count);
    acb_opcode_e             opcode;
    logic        [TXN_W-1:0] cd_txn;
    int unsigned             link;
    snoop_t                  snoop;
    snoops.delete();
    snoop_by_home.delete();
    snoop_by_addr.delete();
    done_count   = 0;
    reactive     = 1'b1;
    backpressure = 1'b1;
    fork
      die_reactor();
    join_none
    for (int unsigned link = 0; link < NP; link++) begin
      fork
        automatic int unsigned reactor_link = link;
        home_reactor(reactor_link);
      join_none
    end

    for (int index = 0; index < snoop_count; index++) begin
      snoop.home_txn                = make_txn(UNIT_SNP, 1'b1, index);
      snoop.addr                    = slice_addr(5000 + index);
      snoop.link                    = $urandom_range(NP - 1);
      snoop.answered                = 1'b0;
      snoop.with_data               = coin();
      snoop.data0                   = random_data();
      snoop.data1                   = random_data();
      snoop.beats                   = '0;
      snoop.response_seen           = 1'b0;
      snoop_by_home[snoop.home_txn] = snoops.size();
      snoop_by_addr[snoop.addr]     = snoops.size();
      snoops.push_back(snoop);
    end

    fork
      automatic int unsigned fork_epoch = epoch;
      begin
        for (int index = 0; index < snoop_count; index++) begin
          repeat ($urandom_range(6)) @(posedge clk);
          if (fork_epoch != epoch) begin
            break;
          end
          send_snoop(snoops[index].link, OP_SNP_UNIQUE, snoops[index].addr, snoops[index].home_txn);
        end
      end
    join_none

    for (int index = 0; index < requests; index++) begin
      case ($urandom_range(
          4
      ))
        0: opcode = OP_RD_SHARED;
        1: opcode = OP_RD_UNIQUE;
        2: opcode = OP_RD_DEVICE;
        3: opcode = OP_WR_DEVICE;
        default: opcode = OP_WB_DIRTY;
      endcase
      cd_txn               = new_cd_txn();
      link                 = $urandom_range(NP - 1);
      opcode_by_cd[cd_txn] = opcode;
      link_by_cd[cd_txn]   = link;
      send_request(opcode, slice_addr(2000 + $urandom_range(requests / 2)), link,
                   AGENT_W'($urandom), cd_txn);
    end
  endtask

  task automatic test_random(int unsigned requests, int unsigned snoop_count);
    start_random(requests, snoop_count);
    while (done_count < requests + snoop_count) begin
      @(posedge clk);
    end
    wait_idle();
    reactive     = 1'b0;
    backpressure = 1'b0;
    repeat (5) @(posedge clk);
    check(flight_by_ht.size() == 0, "random: home traffic left over");
    check(flight_by_cd.size() == 0, "random: caching-domain traffic left over");
  endtask

  // reset in the middle of traffic, with a request waiting in the first cycle after it
  task automatic test_reset_in_traffic();
    start_random(RANDOM_REQUESTS / 2, RANDOM_SNOOPS / 2);
    repeat (400) @(posedge clk);
    reactive     = 1'b0;
    backpressure = 1'b0;
    epoch++;
    rst_n = 1'b0;
    request_queue.delete();
    request_peer_queue.delete();
    for (int port = 0; port < NP; port++) begin
      home_rsp_queue[port].delete();
      home_dat_queue[port].delete();
      home_grant_queue[port].delete();
      cd_rsp_queue[port].delete();
      cd_dat_queue[port].delete();
      snoop_queue[port].delete();
      link_req_seen[port].delete();
      link_rsp_seen[port].delete();
      link_dat_seen[port].delete();
    end
    die_snp_seen.delete();
    die_rsp_seen.delete();
    die_dat_seen.delete();
    flights.delete();
    snoops.delete();
    flight_by_rt.delete();
    flight_by_ht.delete();
    flight_by_cd.delete();
    snoop_by_home.delete();
    snoop_by_addr.delete();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    run_read(OP_RD_UNIQUE, 0, slice_addr(3000), ST_M, 1'b0, RESP_OK, 5);
    test_reads();
    test_writes();
    test_snoop_full();
    test_random(RANDOM_REQUESTS / 2, RANDOM_SNOOPS / 2);
  endtask

  always @(negedge clk) begin
    if (rst_n && expire_valid) begin
      expiries++;
      expiry_peers = expire_peers;
      expiry_addr  = expire_addr;
      expiry_txn   = expire_txn;
    end
  end

  initial begin
    rst_n         = 1'b0;
    fence         <= '0;
    step          <= '0;
    steps         <= '1;
    expiries      = 0;
    cycle         = 0;
    last_progress = 0;
    errors        = 0;
    backpressure  = 1'b0;
    reactive      = 1'b0;
    next_cd_txn   = 0;
    next_ht_txn   = 0;
    epoch         = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    test_reads();
    test_ack_order();
    test_writes();
    test_write_error();
    test_local_error();
    test_writeback_snoop(1'b0);
    test_writeback_snoop(1'b1);
    test_writeback_two_snoops(1'b0);
    test_writeback_two_snoops(1'b1);
    test_writeback_unrelated_snoop();
    test_snoop_data();
    test_snoop_passes_read();
    test_same_line();
    test_snoop_full();
    backpressure = 1'b1;
    test_reads();
    test_writes();
    backpressure = 1'b0;
    test_random(RANDOM_REQUESTS, RANDOM_SNOOPS);
    repeat (20) @(posedge clk);
    if (die_beats_written != die_beats_in) begin
      errors++;
      $error("%0d die beats in, %0d written into the banks", die_beats_in, die_beats_written);
    end
    test_reset_in_traffic();
    for (int home_wr_go = 0; home_wr_go < 2; home_wr_go++) begin
      test_write_fenced(OP_WR_DEVICE, 1'b1, home_wr_go != 0);
      test_write_fenced(OP_WR_DEVICE, 1'b0, home_wr_go != 0);
      test_write_fenced(OP_WB_DIRTY, 1'b0, home_wr_go != 0);
    end
    test_read_fenced(1'b0);
    test_read_fenced(1'b1);
    test_home_timeout();
    test_grant_refused(OP_RD_SHARED, ST_I, RESP_OK, 1'b0);
    test_grant_refused(OP_RD_UNIQUE, ST_S, RESP_OK, 1'b1);
    test_grant_refused(OP_CLEAN_UNIQUE, ST_O, RESP_OK, 1'b0);
    test_grant_refused(OP_RD_DEVICE, ST_E, RESP_OK, 1'b1);
    test_grant_refused(OP_RD_UNIQUE, ST_M, RESP_ERR, 1'b0);
    test_grant_refused(OP_RD_SHARED, acb_state_e'(3'd6), RESP_OK, 1'b0);
    test_comp_refused(ST_S, RESP_OK);
    test_comp_refused(acb_state_e'(3'd5), RESP_OK);
    test_comp_refused(ST_E, acb_resp_e'(2'd2));

    repeat (20) @(posedge clk);
    if (errors != 0) begin
      $fatal(1, "tb_rt: %0d checks failed", errors);
    end
    $display("PASS rt");
    $finish;
  end

endmodule
