class acb_link_req;
  acb_opcode_e opcode;
  longint la;
  int requester;
  int home;
  int rt_txn;
endclass

// a link message of a watched line
class acb_link_seen;
  int src;
  int dst;
  acb_msg_t msg;
endclass

// an ordered write accepted on die after an order grant, kept for the check against waiting records
class acb_ord_accept;
  int src;
  int stamp;
  longint grant_cycle;
  longint resend_cycle;
endclass

class acb_scoreboard;
  int num_sockets;
  acb_cfg cfg;
  acb_route_model route;

  // reference: line values in global write order, states per socket
  int latest[longint];
  int stores[longint];
  bit poisoned[longint];
  acb_state_e cd_state[SOCKETS_MAX][longint];

  // device lines, and the writes of each line not yet seen at its HN
  acb_line_t dev_versions[longint][$];
  int dev_committed[longint];
  acb_line_t dev_open_data[longint][$];
  logic [63:0] dev_open_mask[longint][$];
  longint hn_device_writes;

  // transactions issued by the die agents
  int open_txns[longint];
  longint next_txn;
  longint issued;
  longint completed;
  longint aborted;
  longint error_resps;

  // link protocol tracking, keyed by socket * 4096 + id
  acb_link_req link_reqs[longint];
  // line of each link request id, kept after the request ends
  longint link_req_line[longint];
  acb_link_req link_acks[longint];
  acb_link_req link_snoops[longint];
  int cd_acks[longint];
  longint stale_writebacks;
  longint snoops_to_cd;
  longint back_invalidations;
  longint retries;
  longint hn_snoops;

  // on-die retry rule, keyed by socket, agent, home and slice
  int die_retries_open[longint];
  int die_grants_unused[longint];
  int die_retries_held_max;
  longint die_granted_resends;

  // grant bound of retried requests, counted in the ordinary grants of a home and slice
  localparam int GRANT_BOUND_BASE = 64;
  localparam int GRANT_BOUND_STEP = 64;
  int die_class_grants[SOCKETS_MAX][SOCKETS_MAX][NUM_SLICES];
  int die_class_waiting[SOCKETS_MAX][SOCKETS_MAX][NUM_SLICES];
  int die_class_waiting_max;
  int die_home_waiting[SOCKETS_MAX][SOCKETS_MAX];
  int die_home_waiting_max;
  int die_grant_wait_max;
  int die_wait_start[longint][$];
  int die_wait_left[longint][$];
  int die_wait_place[longint][$];
  longint die_wait_cycle[longint][$];
  longint die_grant_cycles_max;

  // Responses reach the die in an order the lanes choose, so two of them are taken as ordered
  // at the bridge only when they arrive at least this many cycles apart.
  localparam int LANE_SKEW = 100;
  acb_ord_accept ord_accepts[int][$];

  longint progress;
  int errors;
  bit allow_poison_any;
  acb_ord_ref ord;

  // cut-off sockets and fenced pairs
  bit broken[SOCKETS_MAX];
  bit cut[SOCKETS_MAX][SOCKETS_MAX];
  // lines whose requests may end with an error, such as a timed-out wait on the HN
  bit error_lines[longint];
  bit suspect[longint];
  bit owner_lost[longint];
  bit strict_hn_poison;

  // peers a home may still list as owner, from the grants and answers on the links
  bit owner_grant[SOCKETS_MAX][longint];

  // link messages of the lines a directed test watches, in the order the bridges send them
  bit watched[longint];
  acb_link_seen seen[longint][$];

  // eviction rounds per home: first SNP_INV, or the writeback, to the HN's COMP
  bit evict_window;
  longint evict_start[SOCKETS_MAX][longint];
  longint evict_wb[SOCKETS_MAX][int];
  longint evict_lives[SOCKETS_MAX][$];
  longint evict_life_sum[SOCKETS_MAX][NUM_SLICES];

  function new(acb_cfg cfg, acb_route_model route);
    this.cfg = cfg;
    this.route = route;
    ord = new(this);
    num_sockets = cfg.num_sockets;
    void'($value$plusargs("TRACE=%h", trace_line));
  endfunction

  longint trace_line = -1;

  // callers test traced() first, so that no text is formatted for the other lines
  function bit traced(longint la);
    return la == trace_line;
  endfunction

  function void trace(longint la, string text);
    if (traced(la)) $display("[trace %0t] %h %s", $time, la, text);
  endfunction

  function void fail(string text);
    errors++;
    $error("[sb] %s", text);
    if (errors >= cfg.max_errors) $fatal(1, "[sb] too many errors");
  endfunction

  function void kick();
    progress++;
  endfunction

  // transactions
  function longint open_txn(int socket, string what);
    longint id;
    id = next_txn++;
    open_txns[id] = socket;
    issued++;
    return id;
  endfunction

  function void close_txn(longint id, bit was_aborted = 0);
    if (!open_txns.exists(id)) begin
      fail($sformatf("transaction %0d completed twice or never issued", id));
      return;
    end
    open_txns.delete(id);
    if (was_aborted) aborted++;
    else completed++;
    progress++;
  endfunction

  // coherence state and single writer or many readers
  function acb_state_e state_of(int socket, longint la);
    if (cd_state[socket].exists(la)) return cd_state[socket][la];
    return ST_I;
  endfunction

  function void set_state(int socket, longint la, acb_state_e state);
    int writers;
    int owners;
    int holders;
    string text;
    if (state == ST_I) cd_state[socket].delete(la);
    else cd_state[socket][la] = state;
    if (traced(la)) trace(la, $sformatf("s%0d CD -> %s", socket, state_name(state)));
    for (int s = 0; s < num_sockets; s++) begin
      acb_state_e st;
      st = broken[s] ? ST_I : state_of(s, la);
      if (st != ST_I) holders++;
      if (st inside {ST_M, ST_E}) writers++;
      if (st inside {ST_M, ST_E, ST_O}) owners++;
    end
    if ((writers > 0 && holders > 1) || owners > 1) begin
      text = "";
      for (int s = 0; s < num_sockets; s++) begin
        text = {text, $sformatf(" s%0d=%s", s, state_name(broken[s] ? ST_I : state_of(s, la)))};
      end
      fail($sformatf("line %h: more than one writer or a writer beside readers:%s", la, text));
    end
  endfunction

  function int latest_of(longint la);
    if (latest.exists(la)) return latest[la];
    return 0;
  endfunction

  function int store(int socket, longint la);
    if (state_of(socket, la) != ST_M) begin
      fail($sformatf("s%0d stores line %h in state %s", socket, la, state_name(state_of(socket, la))));
    end
    if (broken[socket]) return latest_of(la) + 1;
    latest[la] = latest_of(la) + 1;
    if (stores.exists(la)) stores[la]++;
    else stores[la] = 1;
    progress++;
    return latest[la];
  endfunction

  function void check_value(int socket, longint la, int value, bit poison, string where);
    if (broken[socket]) return;
    if (poison && error_allowed(socket, la)) return;

    // a suspect line keeps the last value the others wrote, or is poisoned when a fenced peer may own it
    if (suspect.exists(la) && !poisoned.exists(la)) begin
      if (poison && !owner_lost.exists(la) && !allow_poison_any) begin
        fail($sformatf("s%0d %s line %h: poisoned, but no fenced peer may own it", socket, where, la));
      end
      if (!poison && value != latest_of(la)) begin
        fail($sformatf("s%0d %s line %h: value %0d, latest write %0d, neither poisoned", socket, where, la, value,
                       latest_of(la)));
      end
      return;
    end
    if (poisoned.exists(la)) begin
      if (!poison) fail($sformatf("s%0d %s line %h: poison lost", socket, where, la));
      return;
    end
    if (poison) begin
      if (!allow_poison_any) fail($sformatf("s%0d %s line %h: poison on a clean line", socket, where, la));
      return;
    end
    if (value != latest_of(la)) begin
      fail($sformatf("s%0d %s line %h: value %0d, latest write %0d", socket, where, la, value,
                     latest_of(la)));
    end
  endfunction

  function void poison(longint la);
    if (suspect.exists(la)) return;
    poisoned[la] = 1;
  endfunction

  // device lines: one writer socket per line, so the versions of a line form a list
  function void dev_touch(longint la);
    if (!dev_versions.exists(la)) begin
      dev_versions[la].push_back(device_init(la));
      dev_committed[la] = 0;
    end
  endfunction

  function int dev_read_begin(longint la);
    dev_touch(la);
    return dev_committed[la];
  endfunction

  function void dev_write_begin(longint la, acb_line_t data, logic [63:0] mask);
    acb_line_t line;
    dev_touch(la);
    dev_open_data[la].push_back(data);
    dev_open_mask[la].push_back(mask);
    line = dev_versions[la][dev_versions[la].size() - 1];
    for (int k = 0; k < 64; k++) begin
      if (mask[k]) line[8*k +: 8] = data[8*k +: 8];
    end
    dev_versions[la].push_back(line);
  endfunction

  function void dev_rebase(longint la, acb_line_t line);
    dev_versions[la].delete();
    dev_versions[la].push_back(line);
    dev_committed[la] = 0;
  endfunction

  function void dev_write_end(longint la);
    dev_committed[la]++;
  endfunction

  // Beat n holds bytes 32n to 32n+31 of the line with their byte enables. With report set,
  // every beat that differs from the expected one fails.
  function bit beats_differ(acb_line_t line, logic [63:0] byte_en, acb_line_t data, logic [63:0] mask, bit report,
                            string what);
    bit differ;
    differ = 0;
    for (int n = 0; n < 2; n++) begin
      int first_byte;
      first_byte = -1;
      for (int b = 32 * n; b < 32 * n + 32 && first_byte < 0; b++) begin
        if (mask[b] && line[8*b +: 8] != data[8*b +: 8]) first_byte = b;
      end
      if (byte_en[32*n +: 32] != mask[32*n +: 32]) begin
        differ = 1;
        if (report) fail($sformatf("%s: beat %0d byte enables %h, expected %h", what, n, byte_en[32*n +: 32],
                                   mask[32*n +: 32]));
      end else if (first_byte >= 0) begin
        differ = 1;
        if (report) fail($sformatf("%s: beat %0d byte %0d is %h, expected %h", what, n, first_byte % 32,
                                   line[8*first_byte +: 8], data[8*first_byte +: 8]));
      end
    end
    return differ;
  endfunction

  // an unordered device write as the HN gathered it, matched to one open write of its line
  function void hn_device_write(int socket, longint la, acb_line_t line, logic [63:0] byte_en);
    string what;
    hn_device_writes++;
    what = $sformatf("s%0d HN: device write %h", socket, la);
    if (!dev_open_data.exists(la) || dev_open_data[la].size() == 0) begin
      fail($sformatf("%s, which no caching domain has open", what));
      return;
    end
    for (int i = 0; i < dev_open_data[la].size(); i++) begin
      if (beats_differ(line, byte_en, dev_open_data[la][i], dev_open_mask[la][i], 0, what)) continue;
      dev_open_data[la].delete(i);
      dev_open_mask[la].delete(i);
      return;
    end
    if (dev_open_data[la].size() > 1) what = $sformatf("%s, compared with the oldest of %0d open writes", what,
                                                       dev_open_data[la].size());
    void'(beats_differ(line, byte_en, dev_open_data[la][0], dev_open_mask[la][0], 1, what));
  endfunction

  // a read may see any version current at some time while it was outstanding
  function void dev_check(int socket, longint la, acb_line_t data, int first);
    dev_touch(la);
    for (int k = first; k < dev_versions[la].size(); k++) begin
      if (data == dev_versions[la][k]) return;
    end
    fail($sformatf("s%0d device read %h: %h matches no version written since the read was issued", socket, la,
                   data));
  endfunction

  // the GRANT carried in the flit of a read's beat 0, as a message
  function acb_msg_t beat_grant_msg(int src, int dst, acb_beat_tag_t tag, acb_grant_tag_t grant);
    acb_msg_t m;
    longint key;
    m = '0;
    m.opcode = OP_GRANT;
    m.resp = grant.resp;
    m.state = grant.state;
    m.data_follows = 1'b1;
    m.src_socket = SOCKET_W'(src);
    m.dst_socket = SOCKET_W'(dst);
    m.agent = tag.agent;
    m.txn = tag.txn;
    m.rtxn = grant.rtxn;
    key = longint'(dst) * 4096 + tag.txn;
    if (link_req_line.exists(key)) m.addr = LINE_ADDR_W'(link_req_line[key]);
    return m;
  endfunction

  // link messages, checked as the sending bridge puts them on the link
  function void link_msg(int src, int dst, acb_msg_t m);
    longint key;
    acb_opcode_e opcode;
    acb_link_req r;
    opcode = m.opcode;
    if (traced(m.addr)) begin
      trace(m.addr, $sformatf("link %0d->%0d %s txn %h rtxn %h state %s", src, dst, opcode.name(), m.txn, m.rtxn,
                              state_name(m.state)));
    end
    if (watched.exists(longint'(m.addr))) begin
      acb_link_seen item;
      item = new();
      item.src = src;
      item.dst = dst;
      item.msg = m;
      seen[longint'(m.addr)].push_back(item);
    end
    if (cut[src][dst]) return;
    if (m.src_socket != src || m.dst_socket != dst) begin
      fail($sformatf("link %0d->%0d: %s with src %0d dst %0d", src, dst, opcode.name(), m.src_socket,
                     m.dst_socket));
    end
    if (is_request(opcode)) begin
      if (m.ordered || opcode == OP_FENCE) ord.link_request(src, dst, m);
      if (opcode == OP_FENCE) return;
      key = longint'(src) * 4096 + m.txn;
      if (link_reqs.exists(key)) fail($sformatf("link %0d->%0d: request id %h reused while open", src, dst, m.txn));
      if (route.home(m.addr) != dst) fail($sformatf("link %0d->%0d: %s %h sent to a socket that is not its home",
                                                    src, dst, opcode.name(), m.addr));
      r = new();
      r.opcode = opcode;
      r.la = m.addr;
      r.requester = src;
      r.home = dst;
      r.rt_txn = m.txn;
      link_reqs[key] = r;
      link_req_line[key] = longint'(m.addr);
      return;
    end
    // one gather slot snoops every peer with the same id, so snoops are keyed by target too
    if (is_snoop(opcode)) begin
      key = (longint'(src) * 4096 + m.txn) * 4 + dst;
      if (link_snoops.exists(key)) fail($sformatf("link %0d->%0d: snoop id %h reused while open", src, dst, m.txn));
      if (route.home(m.addr) != src) fail($sformatf("link %0d->%0d: snoop %h from a socket that is not its home",
                                                    src, dst, m.addr));
      r = new();
      r.opcode = opcode;
      r.la = m.addr;
      r.requester = dst;
      r.home = src;
      link_snoops[key] = r;
      if (opcode == OP_SNP_INV) back_invalidations++;
      return;
    end
    case (opcode)
      OP_GRANT, OP_COMP, OP_WR_GO: begin
        key = longint'(dst) * 4096 + m.txn;
        if (!link_reqs.exists(key)) begin
          fail($sformatf("link %0d->%0d: %s for no open request (txn %h)", src, dst, opcode.name(), m.txn));
          return;
        end
        r = link_reqs[key];
        if (r.home != src) fail($sformatf("link %0d->%0d: %s from a socket that is not the home", src, dst,
                                          opcode.name()));
        if (opcode == OP_WR_GO) begin
          if (!(r.opcode inside {OP_WR_DEVICE, OP_WB_DIRTY})) fail($sformatf("link: WR_GO for %s", r.opcode.name()));
          return;
        end
        link_reqs.delete(key);
        if (opcode == OP_COMP && m.resp == RESP_ERR) return;
        if (opcode == OP_COMP && r.opcode inside {OP_WB_DIRTY, OP_WB_CLEAN}) owner_grant[dst].delete(r.la);
        if ((opcode == OP_GRANT && r.opcode != OP_RD_DEVICE && m.state inside {ST_E, ST_M, ST_O}) ||
            (opcode == OP_COMP && r.opcode == OP_CLEAN_UNIQUE)) begin
          owner_grant[dst][r.la] = 1;
        end
        if (opcode == OP_GRANT) begin
          if (!(r.opcode inside {OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE, OP_RD_DEVICE})) begin
            fail($sformatf("link: GRANT for %s", r.opcode.name()));
          end
          if (r.opcode == OP_RD_DEVICE) return;
        end else if (r.opcode != OP_CLEAN_UNIQUE) begin
          if (!(r.opcode inside {OP_WR_DEVICE, OP_WB_DIRTY, OP_WB_CLEAN})) fail($sformatf("link: COMP for %s", r.opcode.name()));
          return;
        end
        key = longint'(src) * 4096 + m.rtxn;
        if (link_acks.exists(key)) fail($sformatf("link %0d->%0d: grant id %h reused before its ACK", src, dst, m.rtxn));
        link_acks[key] = r;
      end
      OP_ACK: begin
        key = longint'(dst) * 4096 + m.txn;
        if (!link_acks.exists(key)) begin
          fail($sformatf("link %0d->%0d: ACK for no open grant (txn %h)", src, dst, m.txn));
          return;
        end
        r = link_acks[key];
        link_acks.delete(key);
        if (r.requester != src) fail($sformatf("link %0d->%0d: ACK from a socket that was not granted", src, dst));
        key = longint'(src) * 4096 + r.rt_txn;
        if (!cd_acks.exists(key)) begin
          fail($sformatf("s%0d acknowledged line %h to its home before its caching domain did", src, r.la));
        end else if (--cd_acks[key] == 0) begin
          cd_acks.delete(key);
        end
      end
      OP_SNP_RESP: begin
        key = (longint'(dst) * 4096 + m.txn) * 4 + src;
        if (!link_snoops.exists(key)) begin
          fail($sformatf("link %0d->%0d: SNP_RESP for no open snoop (txn %h)", src, dst, m.txn));
          return;
        end
        r = link_snoops[key];
        link_snoops.delete(key);
        if (r.requester != src) fail($sformatf("link %0d->%0d: SNP_RESP from a socket not snooped", src, dst));
        if (m.state inside {ST_I, ST_S}) owner_grant[src].delete(r.la);
      end
      default: fail($sformatf("link %0d->%0d: opcode %h not allowed on the link", src, dst, m.opcode));
    endcase
  endfunction

  function void cd_ack(int socket, int rt_txn);
    longint key;
    key = longint'(socket) * 4096 + rt_txn;
    if (cd_acks.exists(key)) cd_acks[key]++;
    else cd_acks[key] = 1;
  endfunction

  // retry and credit grant on die, as the die consumes them and sends its requests
  function longint die_key(int socket, int agent, int home, int slice);
    return ((longint'(socket) * 64 + agent) * 4 + home) * NUM_SLICES + slice;
  endfunction

  function void die_retry(int socket, acb_msg_t m, longint cycle = 0);
    longint key;
    int slice;
    slice = slice_of(m.addr);
    key = die_key(socket, int'(m.agent), int'(m.dst_socket), slice);
    if (die_retries_open.exists(key)) die_retries_open[key]++;
    else die_retries_open[key] = 1;
    if (die_retries_open[key] > die_retries_held_max) die_retries_held_max = die_retries_open[key];
    if (die_retries_open[key] > 0) begin
      die_wait_start[key].push_back(die_class_grants[socket][m.dst_socket][slice]);
      die_wait_left[key].push_back(die_retries_open[key]);
      die_wait_place[key].push_back(die_retries_open[key]);
      die_wait_cycle[key].push_back(cycle);
    end
    die_home_waiting[socket][m.dst_socket]++;
    if (die_home_waiting[socket][m.dst_socket] > die_home_waiting_max) begin
      die_home_waiting_max = die_home_waiting[socket][m.dst_socket];
    end
    die_class_waiting[socket][m.dst_socket][slice]++;
    if (die_class_waiting[socket][m.dst_socket][slice] > die_class_waiting_max) begin
      die_class_waiting_max = die_class_waiting[socket][m.dst_socket][slice];
    end
  endfunction

  function void die_credit_grant(int socket, acb_msg_t m, longint cycle = 0);
    acb_txn_t txn;
    longint key;
    txn = acb_txn_t'(m.txn);
    key = die_key(socket, int'(m.agent), int'(m.dst_socket), txn.slice);
    if (die_retries_open.exists(key)) die_retries_open[key]--;
    else die_retries_open[key] = -1;
    if (die_grants_unused.exists(key)) die_grants_unused[key]++;
    else die_grants_unused[key] = 1;
    die_class_grants[socket][m.dst_socket][txn.slice]++;
    if (die_home_waiting[socket][m.dst_socket] > 0) die_home_waiting[socket][m.dst_socket]--;
    if (die_class_waiting[socket][m.dst_socket][txn.slice] > 0) die_class_waiting[socket][m.dst_socket][txn.slice]--;
    if (die_wait_left.exists(key)) begin
      for (int i = 0; i < die_wait_left[key].size(); i++) die_wait_left[key][i]--;
      while (die_wait_left[key].size() != 0 && die_wait_left[key][0] <= 0) begin
        int waited;
        int place;
        longint retried_at;
        waited = die_class_grants[socket][m.dst_socket][txn.slice] - die_wait_start[key].pop_front();
        place = die_wait_place[key].pop_front();
        retried_at = die_wait_cycle[key].pop_front();
        void'(die_wait_left[key].pop_front());
        if (waited > die_grant_wait_max) die_grant_wait_max = waited;
        if (cycle - retried_at > die_grant_cycles_max) die_grant_cycles_max = cycle - retried_at;
        check_ord_accepts(socket, int'(m.dst_socket), retried_at, cycle);
        if (waited > GRANT_BOUND_BASE + GRANT_BOUND_STEP * place) begin
          fail($sformatf("s%0d agent %0d: retried request for home %0d slice %0d granted as grant %0d of its class, bound %0d",
                         socket, m.agent, m.dst_socket, txn.slice, waited, GRANT_BOUND_BASE + GRANT_BOUND_STEP * place));
        end
      end
    end
  endfunction

  // age of the oldest retried request of a home still waiting for its grant
  function longint die_oldest_wait(int socket, int home, longint cycle);
    longint oldest;
    oldest = 0;
    foreach (die_wait_cycle[key]) begin
      if (key / (256 * NUM_SLICES) != socket || (key / NUM_SLICES) % 4 != home || die_wait_cycle[key].size() == 0) continue;
      if (cycle - die_wait_cycle[key][0] > oldest) oldest = cycle - die_wait_cycle[key][0];
    end
    return oldest;
  endfunction

  function void ord_accept(int socket, int home, int src, int stamp, longint grant_cycle, longint resend_cycle);
    acb_ord_accept a;
    a = new();
    a.src = src;
    a.stamp = stamp;
    a.grant_cycle = grant_cycle;
    a.resend_cycle = resend_cycle;
    ord_accepts[socket * SOCKETS_MAX + home].push_back(a);
  endfunction

  // An order grant reserves no entry while a retried request of its home waits, and its resend
  // is then taken like a new request. A write accepted from such a resend passed the record.
  function void check_ord_accepts(int socket, int home, longint retried_at, longint granted_at);
    int k;
    k = socket * SOCKETS_MAX + home;
    if (!ord_accepts.exists(k)) return;
    for (int i = 0; i < ord_accepts[k].size(); i++) begin
      acb_ord_accept a;
      a = ord_accepts[k][i];
      if (retried_at <= a.grant_cycle - LANE_SKEW && granted_at >= a.resend_cycle + LANE_SKEW) begin
        fail($sformatf("s%0d source %0d: stamp %0d to home %0d accepted from an order grant (grant at cycle %0d, resend at %0d) while a request retried at %0d waited until %0d",
                       socket, a.src, a.stamp, home, a.grant_cycle, a.resend_cycle, retried_at, granted_at));
      end
    end
  endfunction

  function void die_request(int socket, acb_msg_t m);
    longint key;
    key = die_key(socket, int'(m.agent), int'(m.dst_socket), slice_of(m.addr));
    if (m.granted) begin
      if ((m.ordered || m.opcode == OP_FENCE) && ord.use_order_grant(socket, m)) begin
        die_granted_resends++;
        return;
      end
      if (!die_grants_unused.exists(key) || die_grants_unused[key] <= 0) begin
        fail($sformatf("s%0d agent %0d: granted %s of %h without a CREDIT_GRANT for home %0d slice %0d", socket,
                       m.agent, m.opcode.name(), m.addr, m.dst_socket, slice_of(m.addr)));
        return;
      end
      die_grants_unused[key]--;
      die_granted_resends++;
      return;
    end
    if (die_retries_open.exists(key) && die_retries_open[key] > 0) begin
      fail($sformatf("s%0d agent %0d: %s of %h sent while it holds a retried request for home %0d slice %0d", socket,
                     m.agent, m.opcode.name(), m.addr, m.dst_socket, slice_of(m.addr)));
    end
  endfunction

  function void die_reset(int socket);
    longint first;
    longint keys[$];
    first = die_key(socket, 0, 0, 0);
    foreach (die_retries_open[key]) if (key >= first && key < first + 256 * NUM_SLICES) keys.push_back(key);
    foreach (keys[i]) die_retries_open.delete(keys[i]);
    keys.delete();
    foreach (die_grants_unused[key]) if (key >= first && key < first + 256 * NUM_SLICES) keys.push_back(key);
    foreach (keys[i]) die_grants_unused.delete(keys[i]);
    keys.delete();
    foreach (die_wait_left[key]) if (key >= first && key < first + 256 * NUM_SLICES) keys.push_back(key);
    foreach (keys[i]) begin
      die_wait_start.delete(keys[i]);
      die_wait_left.delete(keys[i]);
      die_wait_place.delete(keys[i]);
      die_wait_cycle.delete(keys[i]);
    end
    for (int h = 0; h < SOCKETS_MAX; h++) begin
      die_home_waiting[socket][h] = 0;
      for (int s = 0; s < NUM_SLICES; s++) die_class_waiting[socket][h][s] = 0;
    end
  endfunction

  // errors allowed by a fence
  function bit error_allowed(int socket, longint la);
    int home;
    if (broken[socket] || error_lines.exists(la)) return 1;
    home = route.home(la);
    return home >= 0 && cut[socket][home];
  endfunction

  // link tracking ends between fenced sockets
  function void cut_pair(int a, int b);
    longint keys[$];
    cut[a][b] = 1;
    cut[b][a] = 1;
    foreach (link_reqs[key]) begin
      if ((link_reqs[key].requester == a && link_reqs[key].home == b) ||
          (link_reqs[key].requester == b && link_reqs[key].home == a)) keys.push_back(key);
    end
    foreach (keys[i]) link_reqs.delete(keys[i]);
    keys.delete();
    foreach (link_acks[key]) begin
      if ((link_acks[key].requester == a && link_acks[key].home == b) ||
          (link_acks[key].requester == b && link_acks[key].home == a)) keys.push_back(key);
    end
    foreach (keys[i]) link_acks.delete(keys[i]);
    keys.delete();
    foreach (link_snoops[key]) begin
      if ((link_snoops[key].requester == a && link_snoops[key].home == b) ||
          (link_snoops[key].requester == b && link_snoops[key].home == a)) keys.push_back(key);
    end
    foreach (keys[i]) link_snoops.delete(keys[i]);
  endfunction

  // socket p dropped from the checks
  function void isolate(int p);
    broken[p] = 1;
    for (int s = 0; s < num_sockets; s++) if (s != p) cut_pair(s, p);
  endfunction

  function void mark_suspect(longint la);
    if (!poisoned.exists(la)) suspect[la] = 1;
  endfunction

  // the record may name a fenced peer as owner, so a reader may get poison
  function void mark_lost(longint la);
    if (poisoned.exists(la)) return;
    suspect[la] = 1;
    owner_lost[la] = 1;
  endfunction

  // a fenced peer was the only holder and the listed owner, so every later reader gets poison
  function void mark_poisoned(longint la);
    suspect.delete(la);
    owner_lost.delete(la);
    poisoned[la] = 1;
  endfunction

  function bit poison_allowed(longint la);
    return owner_lost.exists(la) || poisoned.exists(la) || allow_poison_any;
  endfunction

  // everything that crosses the bridges is lost in a reset of all sockets
  function void reset_links();
    link_reqs.delete();
    link_acks.delete();
    link_snoops.delete();
    cd_acks.delete();
  endfunction

  function void evict_snoop(int home, longint la, longint cycle);
    if (!evict_start[home].exists(la)) evict_start[home][la] = cycle;
  endfunction

  // an eviction's writeback carries the engine entry's id
  function void evict_writeback(int home, acb_msg_t m, longint cycle);
    if (!(m.opcode inside {OP_WB_CLEAN, OP_WB_DIRTY}) || txn_unpack(m.txn).unit != UNIT_SNP) return;
    evict_snoop(home, longint'(m.addr), cycle);
    evict_wb[home][int'(m.txn)] = longint'(m.addr);
  endfunction

  function void evict_comp(int home, acb_msg_t m, longint cycle);
    longint la;
    if (m.opcode != OP_COMP || !evict_wb[home].exists(int'(m.txn))) return;
    la = evict_wb[home][int'(m.txn)];
    if (evict_window) begin
      evict_lives[home].push_back(cycle - evict_start[home][la]);
      evict_life_sum[home][slice_of(la[LINE_ADDR_W-1:0])] += cycle - evict_start[home][la];
    end
    evict_start[home].delete(la);
    evict_wb[home].delete(int'(m.txn));
  endfunction

  function void final_check(string test);
    if (open_txns.size() != 0) fail($sformatf("%0d transactions never completed", open_txns.size()));
    if (link_reqs.size() != 0) fail($sformatf("%0d link requests never completed", link_reqs.size()));
    if (link_acks.size() != 0) fail($sformatf("%0d link grants never acknowledged", link_acks.size()));
    if (link_snoops.size() != 0) fail($sformatf("%0d link snoops never answered", link_snoops.size()));
    ord.final_check();
    $display("[sb] %s: issued %0d completed %0d aborted %0d error responses %0d retries %0d", test, issued,
             completed, aborted, error_resps, retries);
    $display("[sb] %s: snoops to caching domains %0d, back-invalidations %0d, HN snoops %0d, stale writebacks %0d",
             test, snoops_to_cd, back_invalidations, hn_snoops, stale_writebacks);
    $display("[sb] %s: device writes matched at the HNs %0d", test, hn_device_writes);
    $display("[sb] %s: granted resends %0d, retried requests held per agent, home and slice at most %0d", test,
             die_granted_resends, die_retries_held_max);
    $display("[sb] %s: retried requests waiting per home at most %0d, per home and slice at most %0d",
             test, die_home_waiting_max, die_class_waiting_max);
    $display("[sb] %s: retried requests granted within %0d grants of their home and slice and %0d cycles",
             test, die_grant_wait_max, die_grant_cycles_max);
  endfunction
endclass
