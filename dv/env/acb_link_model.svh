class acb_link_entry;
  acb_flit_t flit;
  longint due;
endclass

// one message or beat of a split flit, kept in the queue of its VC
class acb_link_item;
  int vc;
  longint seq;
  acb_msg_t msg;
  acb_beat_tag_t tag;
  acb_grant_tag_t grant;
  logic [BEAT_W-1:0] data;
  longint due;
endclass

class acb_link_credit;
  int ret[4];
  longint due;
endclass

// one message kept on the link by a directed test, and the rest of its VC behind it
class acb_link_hold;
  acb_opcode_e opcode;
  longint la;
  acb_link_item item;
  int passed;
endclass

class acb_link_model;
  virtual acb_link_if vif;
  virtual acb_die_if src_die;
  virtual acb_die_if dst_die;
  acb_cfg cfg;
  acb_scoreboard sb;
`ifdef ACB_COVERAGE
  acb_coverage cov;
`endif
  acb_link_model reverse;
  int src;
  int dst;

  acb_link_entry pipe[$];
  longint cycle;

  // split flits, queued per VC
  acb_link_item vc_queue[4][$];
  acb_link_credit credit_queue[$];
  acb_link_hold holds[$];
  int lag[4];
  longint lag_until[4];
  longint last_due[4];
  int owed[4];
  longint credit_hold_until[4];
  longint taken_items;
  longint passed_older;
  longint requests_passed_responses;
  longint credit_empty_cycles;
  int stall_left;
  int blocked_run;
  int blocked_max;
  int credits[4];
  int credit_limit[4];
  bit up;
  bit forced_down;
  // the flits of a silent sender are taken from it and lost
  bit silent;

  // flits injected toward the receiver
  acb_flit_t inject[$];
  longint injected;

  // reads whose beat 1 a directed test sends ahead of beat 0, as a peer may
  int beat_swaps;
  longint beats_swapped;

  // throughput window
  bit window;
  longint window_cycles;
  longint data_flits;
  longint msg_flits;
  longint data_flit_msgs;
  longint back_invalidations;
  longint data_credit_empty;
  longint total_data_flits;
  longint total_data_flit_msgs;
  longint total_msgs;

  function new(virtual acb_link_if vif, virtual acb_die_if src_die, virtual acb_die_if dst_die, acb_cfg cfg,
               acb_scoreboard sb, int src, int dst);
    this.vif = vif;
    this.src_die = src_die;
    this.dst_die = dst_die;
    this.cfg = cfg;
    this.sb = sb;
    this.src = src;
    this.dst = dst;
    credit_limit[VC_REQ] = LINK_CREDITS_REQ;
    credit_limit[VC_SNP] = LINK_CREDITS_SNP;
    credit_limit[VC_RSP] = LINK_CREDITS_RSP;
    credit_limit[VC_DAT] = LINK_CREDITS_DAT;
  endfunction

  function void clear_stats();
    window_cycles = 0;
    data_flits = 0;
    msg_flits = 0;
    data_flit_msgs = 0;
    back_invalidations = 0;
    data_credit_empty = 0;
  endfunction

  function real data_slot_figure();
    if (window_cycles == 0) return 0.0;
    return real'(data_flits) / real'(window_cycles);
  endfunction

  task run();
    vif.tx_ready = 1'b0;
    vif.rx_valid = 1'b0;
    vif.rx_flit = '0;
    vif.up = 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (window) begin
        window_cycles++;
        if (credits[VC_DAT] == 0) data_credit_empty++;
      end
      if (src_die.rst_status === 1'b1 && vif.tx_valid === 1'b1) begin
        sb.fail($sformatf("link %0d->%0d: flit valid while the sender is in reset or sweep", src, dst));
      end
      if (up && vif.tx_ready && vif.tx_valid === 1'b1 && !silent) take(vif.tx_flit);
      if (up && !vif.tx_ready && vif.tx_valid === 1'b1) blocked_run++;
      else blocked_run = 0;
      if (blocked_run > blocked_max) blocked_max = blocked_run;
      if (up && (credits[VC_REQ] == 0 || credits[VC_SNP] == 0 || credits[VC_RSP] == 0 || credits[VC_DAT] == 0)) begin
        credit_empty_cycles++;
      end

      @(negedge vif.clk);
      if (src_die.rst_status !== 1'b0 || dst_die.rst_status !== 1'b0 || !src_die.rst_n || !dst_die.rst_n ||
          forced_down) begin
        if (up || !empty()) clear();
        up = 0;
      end else begin
        up = 1;
      end
      vif.up = up;
      if (!up) begin
        vif.tx_ready = 1'b0;
      end else if (stall_left > 0) begin
        stall_left--;
        vif.tx_ready = 1'b0;
      end else begin
        vif.tx_ready = !chance(cfg.link_stall_pct);
        if (!vif.tx_ready && cfg.link_stall_run > 1) stall_left = rand_range(1, cfg.link_stall_run) - 1;
      end
      vif.rx_valid = 1'b0;
      if (up) send();
    end
  endtask

  function bit split_mode();
    if (cfg.link_reorder > 0 || cfg.link_credit_hold > 0 || holds.size() != 0 || beat_swaps > 0) return 1;
    foreach (vc_queue[vc]) if (vc_queue[vc].size() != 0) return 1;
    return 0;
  endfunction

  function bit empty();
    foreach (vc_queue[vc]) if (vc_queue[vc].size() != 0) return 0;
    return pipe.size() == 0;
  endfunction

  function void clear();
    pipe.delete();
    foreach (vc_queue[vc]) vc_queue[vc].delete();
    credit_queue.delete();
    foreach (holds[i]) holds[i].item = null;
    for (int vc = 0; vc < 4; vc++) begin
      credits[vc] = 0;
      owed[vc] = 0;
      last_due[vc] = 0;
      credit_hold_until[vc] = 0;
    end
  endfunction

  // one flit toward the receiver per cycle
  function void send();
    acb_flit_t flit;
    bit ready;
    ready = 0;
    while (credit_queue.size() != 0 && credit_queue[0].due <= cycle) begin
      acb_link_credit c;
      c = credit_queue.pop_front();
      for (int vc = 0; vc < 4; vc++) owed[vc] += c.ret[vc];
    end
    if (cfg.link_credit_hold > 0) start_credit_holds();

    // flits taken before the split keep their place ahead of it
    if (pipe.size() != 0) begin
      if (pipe[0].due <= cycle) begin
        acb_link_entry e;
        e = pipe.pop_front();
        flit = e.flit;
        owed[VC_REQ] += flit.hdr.credit.req;
        owed[VC_SNP] += flit.hdr.credit.snp;
        owed[VC_RSP] += flit.hdr.credit.rsp;
        owed[VC_DAT] += flit.hdr.credit.dat;
        ready = 1;
      end
    end else begin
      ready = pack(flit);
    end

    if (!ready && inject.size() != 0) begin
      vif.rx_valid = 1'b1;
      vif.rx_flit = inject.pop_front();
      injected++;
      return;
    end
    if (!ready) begin
      flit = '0;
      flit.hdr.kind = FLIT_MSG;
      for (int vc = 0; vc < 4; vc++) ready |= owed[vc] != 0 && cycle >= credit_hold_until[vc];
    end
    if (!ready) return;
    add_credits(flit);
    vif.rx_valid = 1'b1;
    vif.rx_flit = flit;
    deliver(flit);
  endfunction

  function void add_credits(ref acb_flit_t flit);
    int n[4];
    for (int vc = 0; vc < 4; vc++) begin
      n[vc] = 0;
      if (cycle >= credit_hold_until[vc]) n[vc] = owed[vc] > 7 ? 7 : owed[vc];
      owed[vc] -= n[vc];
    end
    flit.hdr.credit.req = 3'(n[VC_REQ]);
    flit.hdr.credit.snp = 3'(n[VC_SNP]);
    flit.hdr.credit.rsp = 3'(n[VC_RSP]);
    flit.hdr.credit.dat = 3'(n[VC_DAT]);
  endfunction

  // a VC's returned credits are kept back now and then, long enough to run the sender dry
  function void start_credit_holds();
    for (int vc = 0; vc < 4; vc++) begin
      if (cycle < credit_hold_until[vc]) continue;
      if ($urandom_range(2 * cfg.link_credit_hold - 1) == 0) begin
        credit_hold_until[vc] = cycle + rand_range(cfg.link_credit_hold / 2, cfg.link_credit_hold);
      end
    end
  endfunction

  // a directed test keeps a VC's returned credits until it lets them go
  function void hold_credit_returns(int vc, bit on);
    credit_hold_until[vc] = on ? 64'h3fff_ffff_ffff_ffff : cycle;
  endfunction

  function bit vc_ready(int vc);
    acb_link_item head;
    if (vc_queue[vc].size() == 0) return 0;
    head = vc_queue[vc][0];
    if (head.due > cycle) return 0;
    if (vc == VC_DAT && beat_swaps > 0 && head.grant.valid) return swap_beats();
    foreach (holds[i]) begin
      if (holds[i].item == head) return 0;
      if (holds[i].item == null && vc != VC_DAT && head.msg.opcode == holds[i].opcode &&
          longint'(head.msg.addr) == holds[i].la) begin
        holds[i].item = head;
        return 0;
      end
    end
    return 1;
  endfunction

  // beat 0 with its GRANT waits until beat 1 of the same read is queued, which then goes first
  function bit swap_beats();
    acb_link_item head;
    head = vc_queue[VC_DAT][0];
    for (int i = 1; i < vc_queue[VC_DAT].size(); i++) begin
      acb_link_item item;
      item = vc_queue[VC_DAT][i];
      if (item.tag.txn != head.tag.txn || item.tag.beat != 1'b1) continue;
      vc_queue[VC_DAT].delete(i);
      vc_queue[VC_DAT].push_front(item);
      beat_swaps--;
      beats_swapped++;
      return item.due <= cycle;
    end
    return 0;
  endfunction

  // due beats first, then due messages of the VCs in random order, slots from the front
  function bit pack(output acb_flit_t flit);
    int slots;
    int limit;
    flit = '0;
    flit.hdr.kind = FLIT_MSG;
    limit = FLIT_SLOTS;
    if (vc_ready(VC_DAT)) begin
      acb_link_item beat;
      beat = vc_queue[VC_DAT].pop_front();
      flit.hdr.kind = FLIT_DATA;
      flit.hdr.grant = beat.grant;
      flit.hdr.tag = beat.tag;
      flit.body = beat.data;
      limit = HDR_SLOTS;
    end

    slots = 0;
    while (slots < limit) begin
      int ready[$];
      int vc;
      acb_link_item item;
      for (int v = VC_REQ; v <= VC_RSP; v++) if (vc_ready(v)) ready.push_back(v);
      if (ready.size() == 0) break;
      vc = ready[$urandom % ready.size()];
      item = vc_queue[vc].pop_front();
      count_passes(item);
      if (vc == VC_REQ) begin
        foreach (holds[i]) if (holds[i].item != null && longint'(item.msg.addr) == holds[i].la) holds[i].passed++;
      end
      flit = flit_with_msg(flit, slots, item.msg);
      slots++;
    end
    return flit.hdr.kind == FLIT_DATA || slots != 0;
  endfunction

  function void count_passes(acb_link_item item);
    bit older;
    older = 0;
    foreach (vc_queue[v]) older |= vc_queue[v].size() != 0 && vc_queue[v][0].seq < item.seq;
    if (older) passed_older++;
    if (item.vc == VC_REQ && vc_queue[VC_RSP].size() != 0 && vc_queue[VC_RSP][0].seq < item.seq) begin
      requests_passed_responses++;
    end
  endfunction

  function acb_link_hold hold(acb_opcode_e opcode, longint la);
    acb_link_hold h;
    h = new();
    h.opcode = opcode;
    h.la = la;
    holds.push_back(h);
    return h;
  endfunction

  function void release_hold(acb_link_hold h);
    foreach (holds[i]) begin
      if (holds[i] == h) begin
        holds.delete(i);
        return;
      end
    end
  endfunction

  function void queue_item(acb_link_item item);
    if (cfg.link_reorder > 0 && cycle >= lag_until[item.vc]) begin
      lag[item.vc] = rand_range(0, cfg.link_reorder);
      lag_until[item.vc] = cycle + rand_range(8, 64);
    end
    item.seq = taken_items++;
    item.due = cycle + cfg.link_latency + lag[item.vc];
    if (item.due < last_due[item.vc]) item.due = last_due[item.vc];
    last_due[item.vc] = item.due;
    vc_queue[item.vc].push_back(item);
  endfunction

  // the receiver sees each VC in send order, and no order between VCs
  function void split(acb_flit_t flit);
    acb_link_credit c;
    c = new();
    c.due = cycle + cfg.link_latency;
    c.ret[VC_REQ] = flit.hdr.credit.req;
    c.ret[VC_SNP] = flit.hdr.credit.snp;
    c.ret[VC_RSP] = flit.hdr.credit.rsp;
    c.ret[VC_DAT] = flit.hdr.credit.dat;
    credit_queue.push_back(c);
    for (int i = 0; i < FLIT_SLOTS; i++) begin
      acb_link_item item;
      if (!flit_slot_valid(flit, i)) continue;
      item = new();
      item.msg = flit_slot_msg(flit, i);
      item.vc = int'(vc_of(item.msg.opcode));
      queue_item(item);
    end
    if (flit.hdr.kind == FLIT_DATA) begin
      acb_link_item beat;
      beat = new();
      beat.vc = VC_DAT;
      beat.grant = flit.hdr.grant;
      beat.tag = flit.hdr.tag;
      beat.data = flit.body;
      queue_item(beat);
    end
  endfunction

  function void spend(int vc, string what);
    credits[vc]--;
    if (credits[vc] < 0) begin
      sb.fail($sformatf("link %0d->%0d: %s sent without a credit", src, dst, what));
      credits[vc] = 0;
    end
  endfunction

  function void observe(acb_msg_t m);
    sb.link_msg(src, dst, m);
`ifdef ACB_COVERAGE
    if (cov != null) cov.link_message(src, dst, m);
`endif
    if (window && m.opcode == OP_SNP_INV) back_invalidations++;
    if (m.opcode == OP_SNP_INV) sb.evict_snoop(src, longint'(m.addr), cycle);
  endfunction

  function void take(acb_flit_t flit);
    acb_link_entry e;
    int msgs;
    msgs = 0;
    if (split_mode()) begin
      split(flit);
    end else begin
      e = new();
      e.flit = flit;
      e.due = cycle + cfg.link_latency;
      pipe.push_back(e);
    end

    // message slots in send order
    for (int i = 0; i < HDR_SLOTS; i++) begin
      if (flit.hdr.hdr_valid[i]) begin
        msgs++;
        spend(int'(vc_of(flit.hdr.hdr_msg[i].opcode)), flit.hdr.hdr_msg[i].opcode.name());
        observe(flit.hdr.hdr_msg[i]);
      end
    end
    if (flit.hdr.kind == FLIT_MSG) begin
      if (flit.hdr.tag != '0 || flit.hdr.grant != '0) begin
        sb.fail($sformatf("link %0d->%0d: message flit with a tag", src, dst));
      end
      for (int i = 0; i < BODY_SLOTS; i++) begin
        if (flit.hdr.body_valid[i]) begin
          acb_msg_t m;
          m = flit.body[MSG_W*i +: MSG_W];
          msgs++;
          spend(int'(vc_of(m.opcode)), m.opcode.name());
          observe(m);
        end
      end
      if (window) msg_flits++;
    end else begin
      if (flit.hdr.body_valid != '0) sb.fail($sformatf("link %0d->%0d: data flit with body slots valid", src, dst));
      spend(VC_DAT, "beat");
`ifdef ACB_COVERAGE
      if (cov != null) cov.link_beat(src, dst, flit.hdr.tag);
`endif
      // a read's GRANT rides with its beat 0 and is checked as the message it stands for
      if (flit.hdr.grant.valid) observe(sb.beat_grant_msg(src, dst, flit.hdr.tag, flit.hdr.grant));
      total_data_flits++;
      total_data_flit_msgs += msgs;
      if (window) begin
        data_flits++;
        data_flit_msgs += msgs;
      end
    end
    total_msgs += msgs;
  endfunction

  // credits in a flit to dst are for dst's own sends back to src
  function void deliver(acb_flit_t flit);
    int ret[4];
    ret[VC_REQ] = flit.hdr.credit.req;
    ret[VC_SNP] = flit.hdr.credit.snp;
    ret[VC_RSP] = flit.hdr.credit.rsp;
    ret[VC_DAT] = flit.hdr.credit.dat;
    for (int vc = 0; vc < 4; vc++) begin
      reverse.credits[vc] += ret[vc];
      if (reverse.credits[vc] > credit_limit[vc]) begin
        sb.fail($sformatf("link %0d->%0d: more than %0d credits returned on VC %0d", dst, src, credit_limit[vc], vc));
        reverse.credits[vc] = credit_limit[vc];
      end
    end
  endfunction
endclass
