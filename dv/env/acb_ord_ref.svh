typedef class acb_scoreboard;

localparam int ORD_WINDOW = 32;
localparam int ORD_STAMPS = 256;

class acb_ord_write;
  int socket;
  int src;
  int stamp;
  int home;
  longint la;
  bit fence;
  bit route_err;
  bit hn_err;
  bit expect_err;
  int txn = -1;
  acb_line_t data;
  logic [63:0] mask;
  bit done;
  longint done_cycle;

  // the previous and next write of the source to the same home, and when each was seen
  acb_ord_write prev_write;
  acb_ord_write next_write;
  bit crossed;
  realtime link_time;
  bit accepted;
  bit wr_go;
  realtime sent_time;

  // the previous and next write of the source to any home, and the first answer at the die
  // port showing that the write had passed its check against the previous one
  acb_ord_write source_prev;
  acb_ord_write source_next;
  bit cleared;
  realtime clear_time;
  string clear_seen;

  // the home was fenced while the write was open
  bit home_fenced;
  bit either_resp;
endclass

// reference model of ordered writes and fences, per socket and ordering source
class acb_ord_ref;
  acb_scoreboard sb;

  acb_ord_write issued[int][$];
  int next_stamp[int];
  bit error_since_fence[int];
  int line_owner[longint];
  acb_ord_write link_queue[int][$];
  int link_number[int];
  acb_ord_write hn_queue[int][$];
  acb_ord_write hn_expect[longint];
  longint hn_device_line[longint];
  int order_grants[longint];
  bit hn_fail[longint];
  bit fenced[int];
  acb_ord_write early[$];
  acb_ord_write last_write[int];
  acb_ord_write last_source_write[int];

  // the model checks only tests that issue through the ordering sources
  bit active;

  longint writes;
  longint fences;
  longint order_retries;
  longint entry_retries;
  longint completed;
  longint hn_released;
  longint held_behind_link;
  longint slice_changes;
  longint accepts_before_wr_go;
  realtime closest_accept = -1;

  function new(acb_scoreboard sb);
    this.sb = sb;
  endfunction

  function int key(int socket, int src);
    return socket * 64 + src;
  endfunction

  function int home_key(int socket, int src, int home);
    return key(socket, src) * 4 + home;
  endfunction

  // a new stamp of a source, in issue order
  function acb_ord_write issue(int socket, int src, bit fence, int home, longint la, acb_line_t data,
                               logic [63:0] mask, bit route_err, bit hn_err);
    acb_ord_write w;
    int k;
    active = 1;
    k = key(socket, src);
    if (!next_stamp.exists(k)) begin
      next_stamp[k] = 0;
      error_since_fence[k] = 0;
    end
    w = new();
    w.socket = socket;
    w.src = src;
    w.stamp = next_stamp[k]++;
    w.fence = fence;
    w.home = home;
    w.la = la;
    w.data = data;
    w.mask = mask;
    w.route_err = route_err;
    w.hn_err = hn_err;
    if (fence) begin
      w.expect_err = error_since_fence[k];
      error_since_fence[k] = 0;
      fences++;
    end else begin
      w.expect_err = route_err || hn_err;
      if (w.expect_err) error_since_fence[k] = 1;
      writes++;
    end
    issued[k].push_back(w);
    if (!fence && !route_err) begin
      int hk;
      hk = home_key(socket, src, home);
      if (line_owner.exists(la) && line_owner[la] != hk) sb.fail($sformatf("ordered line %h shared by two sources", la));
      line_owner[la] = hk;
      link_queue[hk].push_back(w);
      hn_queue[hk].push_back(w);
      if (last_write.exists(hk)) begin
        w.prev_write = last_write[hk];
        last_write[hk].next_write = w;
      end
      last_write[hk] = w;
      if (last_source_write.exists(k)) begin
        w.source_prev = last_source_write[k];
        last_source_write[k].source_next = w;
      end
      last_source_write[k] = w;
    end
    return w;
  endfunction

  function bit home_fenced(int socket, int home);
    return home >= 0 && fenced.exists(socket * 4 + home);
  endfunction

  function bit is_ordered_line(longint la);
    return line_owner.exists(la);
  endfunction

  // numbered requests leave the requester in number order per source and home
  function void link_request(int src_socket, int dst, acb_msg_t m);
    int hk;
    acb_ord_write w;
    if (!active) return;
    if (m.opcode == OP_FENCE) begin
      sb.fail($sformatf("link %0d->%0d: FENCE on the link", src_socket, dst));
      return;
    end
    if (m.opcode != OP_WR_DEVICE) begin
      sb.fail($sformatf("link %0d->%0d: %s with ordered set", src_socket, dst, m.opcode.name()));
      return;
    end
    hk = home_key(src_socket, int'(m.ord_src), dst);
    if (link_queue[hk].size() == 0) begin
      sb.fail($sformatf("link %0d->%0d: ordered write %h of source %0d that was never issued", src_socket, dst, m.addr,
                        m.ord_src));
      return;
    end
    w = link_queue[hk].pop_front();
    if (!link_number.exists(hk)) link_number[hk] = 0;
    if (longint'(m.addr) != w.la || int'(m.ord_seq) != link_number[hk] % ORD_STAMPS) begin
      sb.fail($sformatf("link %0d->%0d source %0d: write %h number %0d, expected %h number %0d (stamp %0d)", src_socket,
                        dst, m.ord_src, m.addr, m.ord_seq, w.la, link_number[hk] % ORD_STAMPS, w.stamp));
    end
    link_number[hk]++;
    w.crossed = 1;
    w.link_time = $realtime;
    if (w.prev_write != null && slice_of(w.prev_write.la[LINE_ADDR_W-1:0]) != slice_of(w.la[LINE_ADDR_W-1:0])) begin
      slice_changes++;
    end
    if (w.source_next != null && w.source_next.cleared) check_clear(w.source_next);
  endfunction

  // Outputs change only at a clock edge, so an answer on the port in the cycle of the
  // predecessor's transfer was decided before that transfer.
  function void check_clear(acb_ord_write w);
    acb_ord_write p;
    p = w.source_prev;
    if (p == null || !p.crossed) return;
    if (p.link_time >= w.clear_time) begin
      sb.fail($sformatf("s%0d source %0d: stamp %0d passed its previous write by %0t (%s), but stamp %0d, its previous write, entered the link to home %0d at %0t",
                        w.socket, w.src, w.stamp, w.clear_time, w.clear_seen, p.stamp, p.home, p.link_time));
    end else if (closest_accept < 0 || w.clear_time - p.link_time < closest_accept) begin
      closest_accept = w.clear_time - p.link_time;
    end
  endfunction

  // Every response to the die, as it is on the port. A WR_GO or COMP of a stamp shows that the
  // stamp was accepted, and an entry retry or order grant that it was at distance 0 and had
  // passed the table rows on its previous write. Either shows every earlier stamp accepted.
  // Returns whether the message is a COMP released from the commit buffer.
  function bit port_response(int socket, acb_msg_t m);
    acb_opcode_e opcode;
    acb_ord_write w;
    int k;
    int last;
    string seen;
    opcode = m.opcode;
    if (!active || !(opcode inside {OP_WR_GO, OP_COMP, OP_RETRY, OP_CREDIT_GRANT})) begin
      return opcode == OP_COMP && m.ordered && m.resp == RESP_OK;
    end
    if (opcode == OP_CREDIT_GRANT && !m.ordered) return 0;
    k = key(socket, int'(m.ord_src));
    last = -1;
    if (issued.exists(k)) begin
      for (int i = 0; i < issued[k].size(); i++) begin
        w = issued[k][i];
        if (w.done || w.stamp % ORD_STAMPS != int'(m.ord_seq)) continue;
        if (opcode == OP_CREDIT_GRANT || w.txn == int'(m.txn)) last = i;
        break;
      end
    end

    // an error COMP of a request the model did not issue may be the one of a stamp too far ahead
    if (last < 0) return opcode == OP_COMP && m.ordered && m.resp == RESP_OK;
    if (opcode == OP_RETRY && m.ordered) return 0;
    if (opcode == OP_RETRY) seen = "entry retry";
    else if (opcode == OP_CREDIT_GRANT) seen = "order grant";
    else seen = opcode.name();
    seen = $sformatf("%s of stamp %0d", seen, m.ord_seq);
    for (int i = 0; i <= last; i++) begin
      w = issued[k][i];
      if (w.cleared) continue;
      w.cleared = 1;
      w.clear_time = $realtime;
      w.clear_seen = seen;
      check_clear(w);
    end
    return opcode == OP_COMP;
  endfunction

  // An answer the die takes shows that every stamp of the source below seq, and seq itself when
  // inclusive, was accepted: the WR_GO or COMP of seq, or an entry retry or order grant of seq.
  function void accepted_below(int socket, int src, int seq, bit inclusive, string what);
    int k;
    int last;
    k = key(socket, src);
    if (!issued.exists(k)) return;
    last = -1;
    for (int i = 0; i < issued[k].size(); i++) begin
      if (issued[k][i].stamp % ORD_STAMPS == seq && !issued[k][i].done) begin
        last = inclusive ? i : i - 1;
        break;
      end
    end
    for (int i = 0; i <= last; i++) begin
      acb_ord_write w;
      w = issued[k][i];
      if (w.accepted) continue;
      w.accepted = 1;
      if (what != "WR_GO" || i != last) accepts_before_wr_go++;
    end
  endfunction

  function void accepted(acb_ord_write w, realtime sent_time);
    w.wr_go = 1;
    w.sent_time = sent_time;
    accepted_below(w.socket, w.src, w.stamp % ORD_STAMPS, 1, "WR_GO");
    if (w.prev_write != null && w.prev_write.crossed && w.sent_time < w.prev_write.link_time) held_behind_link++;
  endfunction

  // A fence of a home ends the socket's open writes to it with an error, and so does the next
  // FENCE of their source. Writes that have not crossed the link never will. With crossed_open,
  // a write already on the link may still complete, and so may a FENCE behind it.
  function void fence_home(int socket, int home, bit crossed_open = 0);
    fenced[socket * 4 + home] = 1;
    foreach (issued[k]) begin
      bit failed;
      bit unsure;
      if (k / 64 != socket) continue;
      failed = 0;
      unsure = 0;
      for (int i = 0; i < issued[k].size(); i++) begin
        acb_ord_write w;
        w = issued[k][i];
        if (w.done) continue;
        if (w.fence) begin
          if (failed) w.expect_err = 1;
          if (unsure) w.either_resp = 1;
          failed = 0;
          unsure = 0;
          continue;
        end
        if (w.route_err || w.home != home) continue;
        if (crossed_open) w.home_fenced = 1;
        if (w.crossed && crossed_open) begin
          w.either_resp = 1;
          unsure = 1;
          continue;
        end
        w.expect_err = 1;
        failed = 1;
        if (!w.crossed) begin
          int hk;
          hk = home_key(socket, w.src, home);
          for (int j = 0; j < link_queue[hk].size(); j++) begin
            if (link_queue[hk][j] != w) continue;
            link_queue[hk].delete(j);
            break;
          end
          for (int j = 0; j < hn_queue[hk].size(); j++) begin
            if (hn_queue[hk][j] != w) continue;
            hn_queue[hk].delete(j);
            break;
          end
        end
      end
      if (failed) error_since_fence[k] = 1;
    end
  endfunction

  // the HN sees the writes of a source in stamp order, checked as they reach its port
  function void hn_request(int socket, acb_msg_t m);
    int hk;
    acb_ord_write w;
    if (m.opcode != OP_WR_DEVICE) return;
    if (!active || !line_owner.exists(m.addr)) begin
      hn_device_line[longint'(socket) * 4096 + m.txn] = longint'(m.addr);
      return;
    end
    hk = line_owner[m.addr];
    if (m.ordered) sb.fail($sformatf("s%0d HN: WR_DEVICE %h with ordered set", socket, m.addr));
    if (hn_queue[hk].size() == 0) begin
      sb.fail($sformatf("s%0d HN: ordered line %h written with no write outstanding", socket, m.addr));
      return;
    end
    w = hn_queue[hk].pop_front();
    if (w.la != longint'(m.addr) || w.home != socket) begin
      sb.fail($sformatf("s%0d HN: write of %h released before %h (socket %0d source %0d stamp %0d)", socket, m.addr,
                        w.la, w.socket, w.src, w.stamp));
    end
    hn_expect[longint'(socket) * 4096 + m.txn] = w;
    hn_released++;
  endfunction

  // the data at the HN is the CD's data under the CD's byte enables
  function void hn_data(int socket, int txn, acb_line_t line, logic [63:0] byte_en);
    longint k;
    acb_ord_write w;
    k = longint'(socket) * 4096 + txn;
    if (hn_device_line.exists(k)) begin
      sb.hn_device_write(socket, hn_device_line[k], line, byte_en);
      hn_device_line.delete(k);
      return;
    end
    if (!active || !hn_expect.exists(k)) return;
    w = hn_expect[k];
    hn_expect.delete(k);
    void'(sb.beats_differ(line, byte_en, w.data, w.mask, 1, $sformatf("s%0d HN: write %h stamp %0d", socket, w.la,
                                                                      w.stamp)));
  endfunction

  // the HN ends the next write of a marked line with an error COMP
  function bit take_hn_fail(longint la);
    if (!hn_fail.exists(la)) return 0;
    hn_fail.delete(la);
    return 1;
  endfunction

  function void order_grant(int socket, acb_msg_t m);
    longint k;
    if (!active) return;
    k = longint'(key(socket, int'(m.ord_src))) * ORD_STAMPS + m.ord_seq;
    if (order_grants.exists(k)) order_grants[k]++;
    else order_grants[k] = 1;
  endfunction

  // a granted resend after an order retry uses the order grant that named it
  function bit use_order_grant(int socket, acb_msg_t m);
    longint k;
    if (!active) return 0;
    k = longint'(key(socket, int'(m.ord_src))) * ORD_STAMPS + m.ord_seq;
    if (!order_grants.exists(k) || order_grants[k] == 0) return 0;
    order_grants[k]--;
    return 1;
  endfunction

  // two completions in one cycle may come in either order
  function void complete(acb_ord_write w, acb_msg_t m, longint cycle);
    int k;
    k = key(w.socket, w.src);
    if (m.resp != (w.expect_err ? RESP_ERR : RESP_OK) && !w.either_resp) begin
      sb.fail($sformatf("s%0d source %0d: %s stamp %0d ended %s, expected %s", w.socket, w.src,
                        w.fence ? "FENCE" : "write", w.stamp, m.resp.name(), w.expect_err ? "RESP_ERR" : "RESP_OK"));
    end
    if (!m.ordered || int'(m.ord_src) != w.src || int'(m.ord_seq) != w.stamp % ORD_STAMPS) begin
      sb.fail($sformatf("s%0d source %0d: COMP of stamp %0d with ordered %0d ord_src %0d ord_seq %0d", w.socket, w.src,
                        w.stamp, m.ordered, m.ord_src, m.ord_seq));
    end
    w.done = 1;
    w.done_cycle = cycle;
    completed++;
    for (int i = 0; i < issued[k].size(); i++) begin
      if (issued[k][i] == w) break;
      if (!issued[k][i].done) begin
        early.push_back(w);
        break;
      end
    end
    for (int i = early.size() - 1; i >= 0; i--) begin
      if (early[i].socket == w.socket && early[i].src == w.src && early[i].stamp > w.stamp) begin
        if (early[i].done_cycle != cycle) begin
          sb.fail($sformatf("s%0d source %0d: stamp %0d completed before stamp %0d", w.socket, w.src, early[i].stamp,
                            w.stamp));
        end
      end
    end
    while (issued[k].size() != 0 && issued[k][0].done) void'(issued[k].pop_front());
    for (int i = early.size() - 1; i >= 0; i--) begin
      int ek;
      ek = key(early[i].socket, early[i].src);
      if (issued[ek].size() == 0 || issued[ek][0].stamp > early[i].stamp) early.delete(i);
    end
  endfunction

  function int outstanding();
    int total;
    total = 0;
    foreach (issued[k]) total += issued[k].size();
    return total;
  endfunction

  function void final_check();
    if (!active) return;
    foreach (issued[k]) begin
      if (issued[k].size() != 0) sb.fail($sformatf("socket %0d source %0d: %0d ordered requests never completed", k / 64,
                                                   k % 64, issued[k].size()));
    end
    foreach (link_queue[k]) if (link_queue[k].size() != 0) sb.fail($sformatf("%0d ordered writes never crossed the link",
                                                                               link_queue[k].size()));
    foreach (hn_queue[k]) if (hn_queue[k].size() != 0) sb.fail($sformatf("%0d ordered writes never reached the HN",
                                                                           hn_queue[k].size()));
    if (writes + fences != 0) begin
      $display("[sb] ordered writes %0d, fences %0d, completed %0d, order retries %0d, entry retries %0d", writes, fences,
               completed, order_retries, entry_retries);
      $display("[sb] ordered writes sent on die before their predecessor entered the link %0d, slice changes on the link %0d",
               held_behind_link, slice_changes);
      $display("[sb] ordered writes and fences seen accepted before their own WR_GO %0d, closest answer after the previous write's flit %0t",
               accepts_before_wr_go, closest_accept);
    end
  endfunction
endclass
