// one ordering source of a die
class acb_ord_source;
  acb_die die;
  acb_scoreboard sb;
  int socket;
  int src;
  int agent;

  int stamp;
  int open;
  int retried;
  int order_retries;
  longint resent_cycle;
  acb_slot grant_wait[int];
  int grant_early[int];
  longint rand_fence_ops;
  realtime first_sent[int];
  longint grant_cycle[int];

  // completions, and the delay of order grants once every earlier stamp had completed
  longint last_done_cycle;
  longint grant_delay_max;
  int grant_delay_stamp;

  // stamps with write data held back
  bit data_held[int];

  function new(acb_die die, int src, int agent);
    this.die = die;
    sb = die.sb;
    socket = die.socket;
    this.src = src;
    this.agent = agent;
    resent_cycle = -1;
  endfunction

  function bit idle();
    return open == 0;
  endfunction

  // nothing later of the source leaves the die while a retried one waits for its resend
  function bit holds_back();
    return retried != 0 || resent_cycle == die.port.cycle;
  endfunction

  function void request_sent(acb_msg_t m);
    if (!first_sent.exists(int'(m.ord_seq))) first_sent[int'(m.ord_seq)] = $realtime;
    if (!m.granted) return;
    retried--;
    resent_cycle = die.port.cycle;
  endfunction

  function void receive_grant(acb_msg_t m);
    int seq;
    seq = int'(m.ord_seq);
    grant_cycle[seq] = die.port.cycle;
    sb.ord.accepted_below(socket, src, seq, 0, "order grant");
    if (grant_wait.exists(seq)) begin
      void'(grant_wait[seq].msgs.try_put(m));
      grant_wait.delete(seq);
    end else if (grant_early.exists(seq)) begin
      grant_early[seq]++;
    end else begin
      grant_early[seq] = 1;
    end
  endfunction

  // an ordered write (fence 0) or a FENCE, issued in stamp order and run to its COMP
  task automatic issue(bit fence, longint la, acb_line_t data, logic [63:0] mask, bit hn_err = 0,
                       bit wait_done = 0);
    acb_ord_write w;
    int home;
    bit device;
    bit route_err;
    while (open >= ORD_WINDOW) @(posedge die.vif.clk);
    home = fence ? socket : die.route.home_of(la, device);
    route_err = !fence && (home < 0 || home == socket || !device || sb.ord.home_fenced(socket, home));
    w = sb.ord.issue(socket, src, fence, home, la, data, mask, route_err, hn_err);
    if (hn_err) sb.ord.hn_fail[la] = 1;
    open++;
    if (wait_done) begin
      run(w);
    end else begin
      fork
        run(w);
      join_none
    end
  endtask

  task automatic run(acb_ord_write w);
    acb_slot slot;
    acb_msg_t m;
    acb_msg_t r;
    int id;
    int start_epoch;
    bit order_granted;
    longint order_grant_at;
    start_epoch = die.epoch;
    order_granted = 0;
    slot = new(OWNER_CD, w.la);
    id = die.alloc_id(slot);
    w.txn = id;
    m = new_msg(w.fence ? OP_FENCE : OP_WR_DEVICE, id, w.fence ? 0 : w.la, agent);
    m.src_socket = SOCKET_W'(socket);
    m.dst_socket = SOCKET_W'(w.home < 0 ? 0 : w.home);
    m.device = !w.fence;
    m.ordered = w.fence ? chance(50) : 1'b1;
    m.ord_src = ORD_SRC_W'(src);
    m.ord_seq = ORD_SEQ_W'(w.stamp);
    forever begin
      die.send(CH_REQ, m);
      slot.msgs.get(r);
      if (slot.aborted) break;
      if (r.opcode != OP_RETRY) break;
      retried++;
      if (int'(r.ord_src) != src || int'(r.ord_seq) != w.stamp % ORD_STAMPS) begin
        sb.fail($sformatf("s%0d source %0d: RETRY of stamp %0d carries ord_src %0d ord_seq %0d", socket, src, w.stamp,
                          r.ord_src, r.ord_seq));
      end
      if (r.ordered) begin
        longint retried_at;
        retried_at = die.port.cycle;
        sb.ord.order_retries++;
        order_retries++;
        wait_order_grant(w, slot, r);
        order_granted = 1;
        order_grant_at = grant_cycle[w.stamp % ORD_STAMPS];
        note_grant_delay(w, retried_at, order_grant_at);
      end else begin
        order_granted = 0;
        sb.ord.entry_retries++;
        sb.ord.accepted_below(socket, src, w.stamp % ORD_STAMPS, 0, "entry retry");
        if (w.fence) sb.fail($sformatf("s%0d source %0d: FENCE stamp %0d got an entry retry", socket, src, w.stamp));
        wait_entry_grant(w, slot, r);
      end
      if (slot.aborted) break;
      m.granted = 1;
    end
    if (slot.aborted || die.epoch != start_epoch) begin
      open--;
      return;
    end

    // write data after WR_GO, unless the request ended at once
    if (!w.fence && r.opcode == OP_WR_GO) begin
      acb_beat_t b;
      if (!r.ordered || int'(r.ord_src) != src || int'(r.ord_seq) != w.stamp % ORD_STAMPS) begin
        sb.fail($sformatf("s%0d source %0d: WR_GO of stamp %0d with ordered %0d ord_src %0d ord_seq %0d", socket, src,
                          w.stamp, r.ordered, r.ord_src, r.ord_seq));
      end
      if (w.route_err) sb.fail($sformatf("s%0d source %0d: WR_GO for write %h with a routing error", socket, src, w.la));
      sb.ord.accepted(w, first_sent[w.stamp % ORD_STAMPS]);
      if (order_granted && m.granted) sb.ord_accept(socket, w.home, src, w.stamp, order_grant_at, resent_cycle);
      // an early COMP ends the hold, so the COMPs keep their order in the reference model
      while (data_held.exists(w.stamp) && die.epoch == start_epoch && slot.msgs.num() == 0) @(posedge die.vif.clk);
      for (int n = 0; n < 2; n++) begin
        b = new_beat(r.rtxn, agent, n, w.data[BEAT_W*n +: BEAT_W], 0);
        b.tag.byte_en = w.mask[32*n +: 32];
        die.send_beat(b);
      end
      slot.msgs.get(r);
      if (slot.aborted) begin
        open--;
        return;
      end
    end
    if (r.opcode != OP_COMP) begin
      sb.fail($sformatf("s%0d source %0d: stamp %0d answered %s", socket, src, w.stamp, r.opcode.name()));
    end else begin
      if (r.agent != agent) sb.fail($sformatf("s%0d source %0d: COMP with agent %0d", socket, src, r.agent));
      sb.ord.accepted_below(socket, src, w.stamp % ORD_STAMPS, 1, "COMP");
      sb.ord.complete(w, r, die.port.cycle);
      if (r.resp == RESP_ERR) sb.error_resps++;
      last_done_cycle = die.port.cycle;
    end
    first_sent.delete(w.stamp % ORD_STAMPS);
    die.free_id(id);
    sb.kick();
    open--;
  endtask

  task automatic wait_order_grant(acb_ord_write w, acb_slot slot, acb_msg_t retry);
    acb_msg_t g;
    acb_txn_t txn;
    int seq;
    txn = '0;
    txn.slice = slice_of(w.la[LINE_ADDR_W-1:0]);
    seq = w.stamp % ORD_STAMPS;
    if (grant_early.exists(seq) && grant_early[seq] > 0) begin
      grant_early[seq]--;
      if (grant_early[seq] == 0) grant_early.delete(seq);
      return;
    end
    grant_wait[seq] = slot;
    slot.msgs.get(g);
    if (slot.aborted) return;
    if (g.opcode != OP_CREDIT_GRANT) begin
      sb.fail($sformatf("s%0d source %0d: %s while stamp %0d waits for its grant", socket, src, g.opcode.name(),
                        w.stamp));
      return;
    end
    if (g.agent != agent) sb.fail($sformatf("s%0d source %0d: order grant with agent %0d", socket, src, g.agent));
    // a write whose home was fenced after its order retry may be granted either way
    if (w.home_fenced && int'(g.dst_socket) == socket && g.txn == '0) return;
    if (w.fence || w.route_err) begin
      if (int'(g.dst_socket) != socket || g.txn != '0) begin
        sb.fail($sformatf("s%0d source %0d: order grant of stamp %0d names home %0d txn %h, expected own socket, txn 0",
                          socket, src, w.stamp, g.dst_socket, g.txn));
      end
    end else if (int'(g.dst_socket) != w.home || g.txn != txn) begin
      sb.fail($sformatf("s%0d source %0d: order grant of stamp %0d names home %0d txn %h, expected home %0d slice %0d",
                        socket, src, w.stamp, g.dst_socket, g.txn, w.home, slice_of(w.la[LINE_ADDR_W-1:0])));
    end
  endtask

  // With every earlier stamp complete, the grant waits only for a slot.
  function void note_grant_delay(acb_ord_write w, longint retried_at, longint granted_at);
    int k;
    longint ready_at;
    longint delay;
    k = sb.ord.key(socket, src);
    if (sb.ord.issued[k].size() == 0 || sb.ord.issued[k][0] != w) return;
    ready_at = last_done_cycle > retried_at ? last_done_cycle : retried_at;
    delay = granted_at - ready_at;
    if (delay > grant_delay_max) begin
      grant_delay_max = delay;
      grant_delay_stamp = w.stamp;
    end
  endfunction

  task automatic wait_entry_grant(acb_ord_write w, acb_slot slot, acb_msg_t retry);
    acb_msg_t g;
    int key;
    key = die.cd.retry_key(agent, w.home, slice_of(w.la[LINE_ADDR_W-1:0]));
    if (die.cd.pending_grants.exists(key) && die.cd.pending_grants[key] > 0) begin
      die.cd.pending_grants[key]--;
      return;
    end
    die.cd.park_retry(key, slot);
    slot.msgs.get(g);
  endtask
endclass
