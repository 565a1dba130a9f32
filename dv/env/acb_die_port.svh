typedef class acb_die;

class acb_rx_item;
  acb_msg_t msg;
  acb_beat_t beat;
  int lane;
endclass

// one message kept back at the die port by a directed test, with the beats of its id
class acb_hold;
  int socket;
  int ch;
  acb_opcode_e opcode;
  bit any_opcode;
  bit inbound;
  longint la;
  bit caught;
  int txn;
  acb_msg_t msg;
  acb_beat_t beats[$];

  function bit selects(int channel, acb_msg_t m);
    if (caught || channel != ch || longint'(m.addr) != la) return 0;
    if (!any_opcode) return m.opcode == opcode;
    return channel == CH_REQ ? is_request(m.opcode) : is_snoop(m.opcode);
  endfunction

  function void catch_msg(acb_msg_t m);
    caught = 1;
    txn = int'(m.txn);
    msg = m;
  endfunction
endclass

class acb_die_port;
  virtual acb_die_if vif;
  acb_cfg cfg;
  acb_scoreboard sb;
  acb_die die;
`ifdef ACB_COVERAGE
  acb_coverage cov;
`endif
  int socket;
  int lanes;

  // die to bridge
  acb_msg_t tx_queue[3][$];
  acb_beat_t tx_beats[$];
  int tx_credit[4][PEERS_MAX];
  int tx_limit[4];

  // bridge to die
  acb_rx_item rx_queue[4][$];
  int rx_room[4][PEERS_MAX];
  int rx_owed[4][PEERS_MAX];

  bit ready;
  bit in_reset;
  longint cycle;
  longint sent[4];
  longint received[4];
  bit hold_rx[4];
  acb_hold holds[$];
  longint rsp_pairs_sent;
  longint rsp_pairs_received;
  longint rsp_credit_pairs;
  int held_comps;

  // beats of one agent kept back by a directed test until it queues them itself
  int keep_agent = -1;
  acb_beat_t kept_beats[$];

  // requests whose first answer is due within a bound, by id
  int answer_bound[int];
  longint answer_start[int];
  int answer_uncounted[int];
  longint answer_max;

  function new(virtual acb_die_if vif, acb_cfg cfg, acb_scoreboard sb, int socket);
    this.vif = vif;
    this.cfg = cfg;
    this.sb = sb;
    this.socket = socket;
    lanes = cfg.num_sockets - 1;
    tx_limit[CH_REQ] = ODP_CREDITS_REQ;
    tx_limit[CH_SNP] = ODP_CREDITS_SNP;
    tx_limit[CH_RSP] = ODP_CREDITS_RSP;
    tx_limit[CH_DAT] = ODP_CREDITS_DAT;
    in_reset = 1;
    clear();
  endfunction

  function void clear();
    for (int ch = 0; ch < 4; ch++) begin
      if (ch < 3) tx_queue[ch].delete();
      rx_queue[ch].delete();
      for (int l = 0; l < PEERS_MAX; l++) begin
        tx_credit[ch][l] = 0;
        rx_room[ch][l] = 0;
        rx_owed[ch][l] = 0;
      end
    end
    tx_beats.delete();
    kept_beats.delete();
    holds.delete();
    answer_bound.delete();
    answer_start.delete();
    answer_uncounted.delete();
  endfunction

  // The bound counts the cycles from the one in which the request is on die_req_valid_i to the
  // one in which its answer is on die_rsp_valid_o, leaving out those in which the bridge holds
  // no response credit on some lane.
  function void expect_answer(int txn, int bound);
    answer_bound[txn] = bound;
    answer_start.delete(txn);
    answer_uncounted[txn] = 0;
  endfunction

  function void check_answer(acb_msg_t m);
    int txn;
    longint counted;
    txn = int'(m.txn);
    if (!answer_start.exists(txn)) return;
    counted = cycle - answer_start[txn] - answer_uncounted[txn];
    if (counted > answer_bound[txn]) begin
      sb.fail($sformatf("s%0d: %s for id %h on the response channel %0d counted cycles after its request, bound %0d",
                        socket, m.opcode.name(), txn, counted, answer_bound[txn]));
    end
    if (counted > answer_max) answer_max = counted;
    answer_bound.delete(txn);
    answer_start.delete(txn);
    answer_uncounted.delete(txn);
  endfunction

  function void send(int ch, acb_msg_t m);
    foreach (holds[i]) begin
      acb_hold h;
      h = holds[i];
      if (h.inbound || !h.selects(ch, m)) continue;
      h.catch_msg(m);
      if (sb.traced(m.addr)) sb.trace(m.addr, $sformatf("s%0d port holds %s txn %h", socket, m.opcode.name(), m.txn));
      return;
    end
    tx_queue[ch].push_back(m);
  endfunction

  // an inbound message kept back before the die sees it
  function bit hold_inbound(int ch, acb_msg_t m);
    foreach (holds[i]) begin
      if (!holds[i].inbound || !holds[i].selects(ch, m)) continue;
      holds[i].catch_msg(m);
      if (sb.traced(m.addr)) sb.trace(m.addr, $sformatf("s%0d port holds inbound %s txn %h", socket, m.opcode.name(), m.txn));
      return 1;
    end
    return 0;
  endfunction

  function void send_beat(acb_beat_t b);
    if (int'(b.tag.agent) == keep_agent) begin
      kept_beats.push_back(b);
      return;
    end
    foreach (holds[i]) begin
      if (holds[i].caught && !holds[i].inbound && int'(b.tag.txn) == holds[i].txn) begin
        holds[i].beats.push_back(b);
        return;
      end
    end
    tx_beats.push_back(b);
  endfunction

  // directed holds: the first matching message is kept until its release
  function acb_hold hold(int ch, acb_opcode_e opcode, longint la, bit any_opcode = 0, bit inbound = 0);
    acb_hold h;
    h = new();
    h.socket = socket;
    h.ch = ch;
    h.opcode = opcode;
    h.any_opcode = any_opcode;
    h.inbound = inbound;
    h.la = la;
    holds.push_back(h);
    return h;
  endfunction

  function void release_hold(acb_hold h);
    foreach (holds[i]) begin
      if (holds[i] == h) begin
        holds.delete(i);
        break;
      end
    end
    if (!h.caught) return;
    if (sb.traced(h.la)) sb.trace(h.la, $sformatf("s%0d port releases %s txn %h", socket, h.msg.opcode.name(), h.txn));
    if (h.inbound && h.ch == CH_REQ) begin
      die.hn.receive_request(h.msg);
      return;
    end
    if (h.inbound) begin
      die.receive(h.ch, h.msg);
      return;
    end
    tx_queue[h.ch].push_back(h.msg);
    foreach (h.beats[i]) tx_beats.push_back(h.beats[i]);
  endfunction

  function bit idle();
    for (int ch = 0; ch < 4; ch++) begin
      if (rx_queue[ch].size() != 0) return 0;
      if (ch < 3 && tx_queue[ch].size() != 0) return 0;
    end
    foreach (holds[i]) if (holds[i].caught) return 0;
    return tx_beats.size() == 0 && kept_beats.size() == 0;
  endfunction

  task run();
    vif.tx_valid = '0;
    vif.tx_rsp_valid = '0;
    vif.tx_dat_valid = '0;
    vif.rx_credit = '0;
    vif.rx_rsp_credit = '0;
    vif.rx_dat_credit = '0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      sample();
      @(negedge vif.clk);
      drive();
    end
  endtask

  // one credit return from the bridge, a count for the response channel and a pulse for the others
  function void take_credits(int ch, int l, logic [DIE_RSP_CREDIT_W-1:0] count, bit status);
    if ($isunknown(count)) begin
      if (!status) sb.fail($sformatf("s%0d lane %0d: credit return unknown on channel %0d", socket, l, ch));
      return;
    end
    if (count == 0) return;

    // the first edge samples flops that the level reset holds clear in silicon but that a
    // random-start simulation only clears at that edge, so checking starts one edge later
    if (status) begin
      if (cycle > 1) sb.fail($sformatf("s%0d lane %0d: credit returned on channel %0d during reset or sweep", socket, l,
                                       ch));
    end else if (count > (ch == CH_RSP ? DIE_RSP_SLOTS : 1)) begin
      sb.fail($sformatf("s%0d lane %0d: %0d credits returned in one cycle on channel %0d", socket, l, count, ch));
    end else if (tx_credit[ch][l] + int'(count) > tx_limit[ch]) begin
      sb.fail($sformatf("s%0d lane %0d: bridge returned %0d credits on channel %0d with %0d outstanding", socket, l,
                        count, ch, tx_limit[ch] - tx_credit[ch][l]));
    end else begin
      tx_credit[ch][l] += int'(count);
      if (count == DIE_RSP_SLOTS) rsp_credit_pairs++;
    end
  endfunction

  // one transfer from the bridge, taken only against a credit the die gave
  function void take_arrival(int ch, int l, int slot, logic valid, acb_msg_t msg, acb_beat_t beat, bit status);
    acb_rx_item item;
    if (valid === 1'b0) return;
    if (valid !== 1'b1) begin
      if (!status) sb.fail($sformatf("s%0d lane %0d: valid unknown on channel %0d slot %0d", socket, l, ch, slot));
      return;
    end
    if (status) begin
      if (cycle > 1) sb.fail($sformatf("s%0d lane %0d: valid on channel %0d during reset or sweep", socket, l, ch));
      return;
    end
    if (rx_room[ch][l] == 0) begin
      sb.fail($sformatf("s%0d lane %0d: bridge sent on channel %0d slot %0d without a credit", socket, l, ch, slot));
      return;
    end
    rx_room[ch][l]--;
`ifdef ACB_COVERAGE
    if (cov != null) begin
      cov.bridge_message(socket, ch, l, msg, ch == CH_DAT && die.slots.exists(int'(beat.tag.txn)) &&
                         die.slots[int'(beat.tag.txn)].owner == OWNER_HN);
    end
`endif
    item = new();
    item.lane = l;
    item.msg = msg;
    item.beat = beat;
    if (ch == CH_RSP) check_answer(msg);
    if (ch == CH_REQ) sb.evict_writeback(socket, msg, cycle);

    // the reference model tells a COMP held in the commit buffer from the at-once error COMP
    // of a stamp too far ahead
    if (ch == CH_RSP && sb.ord.port_response(socket, msg)) held_comps++;
    rx_queue[ch].push_back(item);
    received[ch]++;
  endfunction

  function void sample();
    bit status;
    status = vif.rst_status || !vif.rst_n;

    // reset entry and exit
    if (status && !in_reset) begin
`ifdef ACB_COVERAGE
      if (cov != null) cov.bridge_reset(socket, die.slots.size() != 0);
`endif
      in_reset = 1;
      ready = 0;
      clear();
      die.on_reset();
    end else if (!status && in_reset) begin
      in_reset = 0;
      ready = 1;
      for (int ch = 0; ch < 4; ch++) begin
        for (int l = 0; l < lanes; l++) rx_owed[ch][l] = cfg.die_credits;
      end
    end

    // credits from the bridge
    for (int l = 0; l < lanes; l++) begin
      take_credits(CH_REQ, l, DIE_RSP_CREDIT_W'(vif.tx_credit[CH_REQ][l]), status);
      take_credits(CH_SNP, l, DIE_RSP_CREDIT_W'(vif.tx_credit[CH_SNP][l]), status);
      take_credits(CH_RSP, l, vif.tx_rsp_credit[l], status);
      take_credits(CH_DAT, l, DIE_RSP_CREDIT_W'(vif.tx_dat_credit[l]), status);
    end

    // cycles without a response credit on some lane do not count toward an answer bound
    foreach (answer_start[txn]) begin
      for (int l = 0; l < lanes; l++) begin
        if (rx_room[CH_RSP][l] == 0) begin
          answer_uncounted[txn]++;
          break;
        end
      end
    end

    // arrivals from the bridge, slot 0 of a lane ahead of slot 1
    held_comps = 0;
    for (int l = 0; l < lanes; l++) begin
      int both;
      both = 0;
      take_arrival(CH_REQ, l, 0, vif.rx_valid[CH_REQ][l], vif.rx_msg[CH_REQ][l], '0, status);
      take_arrival(CH_SNP, l, 0, vif.rx_valid[CH_SNP][l], vif.rx_msg[CH_SNP][l], '0, status);
      for (int k = 0; k < DIE_RSP_SLOTS; k++) begin
        take_arrival(CH_RSP, l, k, vif.rx_rsp_valid[l][k], vif.rx_rsp_msg[l][k], '0, status);
        if (vif.rx_rsp_valid[l][k] === 1'b1) both++;
      end
      if (!status && both == DIE_RSP_SLOTS) rsp_pairs_received++;
      take_arrival(CH_DAT, l, 0, vif.rx_dat_valid[l], '0, vif.rx_dat_beat[l], status);
    end

    if (held_comps > 1) sb.fail($sformatf("s%0d: %0d held COMPs of ordered writes or fences in one cycle", socket,
                                          held_comps));

    // hand arrivals to the die, freeing their credits
    for (int ch = 0; ch < 4; ch++) begin
      int most;
      most = ch == CH_RSP ? lanes * DIE_RSP_SLOTS : lanes;
      for (int n = 0; n < most && rx_queue[ch].size() != 0; n++) begin
        acb_rx_item item;
        if (chance(cfg.die_rx_stall_pct)) break;
        item = rx_queue[ch].pop_front();
        rx_owed[ch][item.lane]++;
`ifdef ACB_COVERAGE
        if (ch == CH_SNP && cov != null) begin
          longint la;
          la = longint'(item.msg.addr);
          cov.cd_snoop(item.msg, die.cd.state.exists(la) ? die.cd.state[la] : ST_I);
        end
`endif
        if (ch == CH_DAT) die.receive_beat(item.beat);
        else die.receive(ch, item.msg);
      end
    end
  endfunction

  // requests an agent must hold back stay queued while later ones pass
  function int next_to_send(int ch);
    if (ch != CH_REQ) return tx_queue[ch].size() != 0 ? 0 : -1;
    for (int i = 0; i < tx_queue[ch].size(); i++) begin
      if (!die.cd.request_held(tx_queue[ch][i])) return i;
    end
    return -1;
  endfunction

  function void note_sent(int ch, acb_msg_t m);
    if (ch == CH_REQ) begin
      if (answer_bound.exists(int'(m.txn)) && !answer_start.exists(int'(m.txn))) answer_start[int'(m.txn)] = cycle + 1;
      sb.die_request(socket, m);
      die.cd.request_sent(m);
    end

    // the ack counts when it leaves the die, so a held ack is not yet given
    if (ch == CH_RSP && m.opcode == OP_ACK) sb.cd_ack(socket, int'(m.txn));
    if (ch == CH_RSP) sb.evict_comp(socket, m, cycle);
    sent[ch]++;
  endfunction

  // responses for this cycle, either one per lane before any second slot or both slots of a lane
  // before the next lane, so that single and paired slots both occur at any load
  function void drive_responses(int start);
    acb_msg_t picked[PEERS_MAX][$];
    bit pack;
    pack = chance(cfg.die_rsp_pack_pct);
    for (int pass = 0; pass < DIE_RSP_SLOTS; pass++) begin
      for (int n = 0; n < lanes; n++) begin
        int l;
        l = (start + n) % lanes;
        for (int k = 0; k < (pack ? DIE_RSP_SLOTS : 1); k++) begin
          if (picked[l].size() >= DIE_RSP_SLOTS || tx_queue[CH_RSP].size() == 0 || tx_credit[CH_RSP][l] == 0) break;
          if (chance(cfg.die_tx_stall_pct)) break;
          picked[l].push_back(tx_queue[CH_RSP].pop_front());
          tx_credit[CH_RSP][l]--;
        end
      end
      if (pack) break;
    end

    // a lone message takes either slot
    for (int l = 0; l < lanes; l++) begin
      int first;
      first = picked[l].size() == 1 ? $urandom % DIE_RSP_SLOTS : 0;
      for (int i = 0; i < picked[l].size(); i++) begin
        vif.tx_rsp_valid[l][first + i] = 1'b1;
        vif.tx_rsp_msg[l][first + i] = picked[l][i];
        note_sent(CH_RSP, picked[l][i]);
`ifdef ACB_COVERAGE
        if (cov != null) cov.die_message(socket, CH_RSP, l, picked[l][i]);
`endif
      end
      if (picked[l].size() == DIE_RSP_SLOTS) rsp_pairs_sent++;
    end
  endfunction

  function void drive();
    acb_msg_t m;
    int start;
    logic [1:0][PEERS_MAX-1:0] valid;
    logic [PEERS_MAX-1:0] dat_valid;
    logic [1:0][PEERS_MAX-1:0] credit;
    logic [PEERS_MAX-1:0][DIE_RSP_CREDIT_W-1:0] rsp_credit;
    logic [PEERS_MAX-1:0] dat_credit;
    valid = '0;
    dat_valid = '0;
    credit = '0;
    rsp_credit = '0;
    dat_credit = '0;
    vif.tx_rsp_valid = '0;
    if (ready) begin
      start = $urandom % lanes;
      for (int n = 0; n < lanes; n++) begin
        int l;
        l = (start + n) % lanes;
        for (int ch = 0; ch < 2; ch++) begin
          int pick;
          pick = next_to_send(ch);
          if (pick >= 0 && tx_credit[ch][l] > 0 && !chance(cfg.die_tx_stall_pct)) begin
            valid[ch][l] = 1'b1;
            m = tx_queue[ch][pick];
            tx_queue[ch].delete(pick);
            vif.tx_msg[ch][l] = m;
            tx_credit[ch][l]--;
            note_sent(ch, m);
`ifdef ACB_COVERAGE
            if (cov != null) cov.die_message(socket, ch, l, m);
`endif
          end
        end
        if (tx_beats.size() != 0 && tx_credit[CH_DAT][l] > 0 && !chance(cfg.die_tx_stall_pct)) begin
          acb_beat_t b;
          b = tx_beats.pop_front();
          dat_valid[l] = 1'b1;
          vif.tx_dat_beat[l] = b;
`ifdef ACB_COVERAGE
          if (cov != null) cov.die_beat(socket, l, b);
`endif
          tx_credit[CH_DAT][l]--;
          sent[CH_DAT]++;
        end

        // credit returns, up to two a cycle on the response channel
        for (int ch = 0; ch < 4; ch++) begin
          int most;
          most = ch == CH_RSP ? DIE_RSP_SLOTS : 1;
          for (int k = 0; k < most; k++) begin
            if (rx_owed[ch][l] == 0 || hold_rx[ch] || (ch == CH_REQ && cfg.hold_rx_req)) break;
            rx_owed[ch][l]--;
            rx_room[ch][l]++;
            case (ch)
              CH_RSP: rsp_credit[l]++;
              CH_DAT: dat_credit[l] = 1'b1;
              default: credit[ch][l] = 1'b1;
            endcase
          end
        end
      end
      drive_responses(start);
    end
    vif.tx_valid = valid;
    vif.tx_dat_valid = dat_valid;
    vif.rx_credit = credit;
    vif.rx_rsp_credit = rsp_credit;
    vif.rx_dat_credit = dat_credit;
  endfunction
endclass
