typedef class acb_ord_source;

localparam int OP_LOAD = 0;
localparam int OP_STORE = 1;
localparam int OP_EVICT = 2;
localparam int OP_DEV_READ = 3;
localparam int OP_DEV_WRITE = 4;

class acb_caching_domain;
  acb_die die;
  acb_cfg cfg;
  acb_scoreboard sb;
  acb_route_model route;
  int socket;

  acb_state_e state[longint];
  int value[longint];
  bit poison[longint];
  bit busy[longint];
  bit awaiting_ack[longint];
  int wb_value[longint];
  bit wb_poison[longint];
  int valid_count;
  int filling;

  acb_ord_source sources[int];
  acb_slot retry_wait[int][$];
  int pending_grants[int];
  int retry_held[int];

  // stimulus
  longint lines[$];
  longint device_lines[$];
  longint device_write_lines[$];
  bit stream;
  longint stream_count;
  bit running;
  int outstanding[int];
  int active_ops;
  int agents_live;
  int epoch;
  longint last_round_trip;
  longint round_trip_sum;
  longint round_trips;
  longint fills[SOCKETS_MAX];
  longint written[SOCKETS_MAX];
  longint reads_answered[SOCKETS_MAX];
  longint reads_retried[SOCKETS_MAX];
  bit dropped_home[SOCKETS_MAX];
  int wb_open[longint];
  longint snooped_at[longint];

  // next ordering stamp per agent, each agent being its own ordering source
  int ord_stamp[int];

  function new(acb_die die);
    this.die = die;
    cfg = die.cfg;
    sb = die.sb;
    route = die.route;
    socket = die.socket;
  endfunction

  function acb_state_e state_of(longint la);
    if (state.exists(la)) return state[la];
    return ST_I;
  endfunction

  function void set_line(longint la, acb_state_e next, int data, bit bad);
    acb_state_e prev;
    prev = state_of(la);
    if (prev != ST_I) valid_count--;
    if (next == ST_I) begin
      state.delete(la);
      value.delete(la);
      poison.delete(la);
    end else begin
      valid_count++;
      state[la] = next;
      value[la] = data;
      if (bad) poison[la] = 1;
      else poison.delete(la);
    end
    sb.set_state(socket, la, next);
  endfunction

  function int value_of(longint la);
    if (value.exists(la)) return value[la];
    return 0;
  endfunction

  function bit idle();
    foreach (sources[src]) if (!sources[src].idle()) return 0;
    return active_ops == 0;
  endfunction

  // ordering sources, each on an agent of its own
  function acb_ord_source source(int src, int agent);
    if (!sources.exists(src)) sources[src] = new(die, src, agent);
    return sources[src];
  endfunction

  function void receive_order_grant(acb_msg_t m);
    if (!sources.exists(int'(m.ord_src))) begin
      sb.fail($sformatf("s%0d: order grant for source %0d, which has issued nothing", socket, m.ord_src));
      return;
    end
    sources[int'(m.ord_src)].receive_grant(m);
  endfunction

  function void request_sent(acb_msg_t m);
    if ((m.ordered || m.opcode == OP_FENCE) && sources.exists(int'(m.ord_src))) sources[int'(m.ord_src)].request_sent(m);
  endfunction

  // the bridge reset ends every transaction; a system reset also empties the cache
  function void on_reset();
    epoch++;
    retry_wait.delete();
    pending_grants.delete();
    retry_held.delete();
    wb_value.delete();
    wb_poison.delete();
    awaiting_ack.delete();
    busy.delete();
    filling = 0;
  endfunction

  function void clear_cache();
    foreach (state[la]) sb.set_state(socket, la, ST_I);
    state.delete();
    value.delete();
    poison.delete();
    valid_count = 0;
  endfunction

  task automatic lock(longint la, output bit ok);
    int start_epoch;
    start_epoch = epoch;
    while (busy.exists(la)) begin
      @(posedge die.vif.clk);
      if (epoch != start_epoch) begin
        ok = 0;
        return;
      end
    end
    busy[la] = 1;
    ok = 1;
  endtask

  function void unlock(longint la);
    busy.delete(la);
  endfunction

  // snoops from the own HN for own-homed lines
  function void internal_snoop(longint la, bit exclusive, output bit dirty, output int data, output bit bad);
    acb_state_e prev;
    acb_state_e next;
    prev = state_of(la);
    next = snoop_next(exclusive ? OP_SNP_UNIQUE : OP_SNP_SHARED, prev, dirty);
    data = value_of(la);
    bad = poison.exists(la);
    if (next != prev) set_line(la, next, data, bad);
  endfunction

  function void local_install(longint la, acb_opcode_e opcode, acb_state_e grant, int data, bit bad, bit write);
    acb_state_e prev;
    prev = state_of(la);
    if (opcode != OP_RD_SHARED && prev != ST_I) begin
      set_line(la, prev inside {ST_O, ST_M} ? ST_M : ST_E, value_of(la), poison.exists(la));
    end else begin
      sb.check_value(socket, la, data, bad, "local fill");
      set_line(la, grant, data, bad);
    end
    if (write) store_now(la);
  endfunction

  // a store is performed as the grant is installed, before anything can snoop the line
  function void store_now(longint la);
    if (!(state_of(la) inside {ST_M, ST_E})) begin
      sb.fail($sformatf("s%0d CD: line %h is %s after a unique request", socket, la, state_name(state_of(la))));
      return;
    end
    // a store issued before its line was poisoned is dropped when the fill comes poisoned,
    // as a store to a line known to be poisoned is turned into a load
    if (poison.exists(la)) return;
    set_line(la, ST_M, value_of(la), 0);
    value[la] = sb.store(socket, la);
  endfunction

  // snoops from remote homes through the bridge
  function void receive_snoop(acb_msg_t m);
    fork
      handle_snoop(m);
    join_none
  endfunction

  task automatic handle_snoop(acb_msg_t m);
    acb_msg_t r;
    acb_state_e prev;
    acb_state_e next;
    longint la;
    int home;
    int start_epoch;
    bit data;
    start_epoch = epoch;
    repeat (rand_range(0, cfg.snoop_delay_max)) @(posedge die.vif.clk);
    if (epoch != start_epoch) return;
    la = m.addr;
    home = route.home(la);
    if (home == socket || home < 0) sb.fail($sformatf("s%0d CD: %s for line %h homed at %0d", socket,
                                                      m.opcode.name(), la, home));
    if (m.agent != 0) sb.fail($sformatf("s%0d CD: snoop with agent %0d", socket, m.agent));
    if (awaiting_ack.exists(la)) sb.fail($sformatf("s%0d CD: %s of %h before the CD acknowledged its grant",
                                                   socket, m.opcode.name(), la));
    prev = state_of(la);
    next = snoop_next(m.opcode, prev, data);
    snooped_at[la] = die.port.cycle;
    r = new_msg(OP_SNP_RESP, m.txn, la, SNOOP_AGENT);
    r.state = next;
    r.data_follows = data;
    r.dirty = data;

    // the snoop answer could overtake a WB_DIRTY still on its way to the bridge, so the CD
    // gives the data itself until it has sent the beats. It gives it once, because that answer
    // hands the line to the home, and the writeback still sends its own copy.
    if (prev == ST_I && wb_value.exists(la)) begin
      r.data_follows = 1;
      r.dirty = 1;
      die.send(CH_RSP, r);
      die.send_line(m.txn, SNOOP_AGENT, die.coherent_line(la, wb_value[la]), wb_poison[la]);
      wb_value.delete(la);
      wb_poison.delete(la);
      sb.snoops_to_cd++;
      return;
    end
    die.send(CH_RSP, r);
    if (data) die.send_line(m.txn, SNOOP_AGENT, die.coherent_line(la, value_of(la)), poison.exists(la));
    if (next != prev) set_line(la, next, value_of(la), poison.exists(la));
    sb.snoops_to_cd++;
  endtask

  // retried requests are kept per agent, home and slice
  function int retry_key(int agent, int home, int slice);
    return (agent * 4 + home) * NUM_SLICES + slice;
  endfunction

  function void note_retry(acb_msg_t m);
    int key;
    key = retry_key(int'(m.agent), int'(m.dst_socket), slice_of(m.addr));
    if (retry_held.exists(key)) retry_held[key]++;
    else retry_held[key] = 1;
  endfunction

  // an agent holding a retried request sends nothing new for that home and slice until
  // the CREDIT_GRANT, so the port passes over such requests and keeps them queued
  function bit request_held(acb_msg_t m);
    int key;
    if (m.granted) return 0;
    if ((m.ordered || m.opcode == OP_FENCE) && sources.exists(int'(m.ord_src)) &&
        sources[int'(m.ord_src)].holds_back()) return 1;
    key = retry_key(int'(m.agent), int'(m.dst_socket), slice_of(m.addr));
    return retry_held.exists(key) && retry_held[key] > 0;
  endfunction

  function void park_retry(int key, acb_slot slot);
    retry_wait[key].push_back(slot);
  endfunction

  function void receive_credit_grant(acb_msg_t m);
    acb_txn_t txn;
    int key;
    txn = acb_txn_t'(m.txn);
    key = retry_key(int'(m.agent), int'(m.dst_socket), txn.slice);
    if (retry_held.exists(key)) retry_held[key]--;
    else retry_held[key] = -1;
    if (retry_wait.exists(key) && retry_wait[key].size() != 0) begin
      acb_slot slot;
      slot = retry_wait[key].pop_front();
      void'(slot.msgs.try_put(m));
    end else begin
      if (pending_grants.exists(key)) pending_grants[key]++;
      else pending_grants[key] = 1;
    end
  endfunction

  // one request to the bridge, through retry and credit grant, up to its response
  task automatic bridge_txn(int agent, acb_opcode_e opcode, longint la, bit expect_err, acb_line_t wdata,
                            logic [63:0] wmask, bit wpoison, output acb_msg_t resp, output acb_line_t rdata,
                            output bit rpoison, output int status, input bit release_at_wr_go = 0,
                            input bit ordered = 0, input int ord_seq = 0);
    acb_slot slot;
    acb_msg_t m;
    acb_msg_t r;
    logic [63:0] byte_en;
    int id;
    int home;
    int key;
    bit granted;
    slot = new(OWNER_CD, la);
    id = die.alloc_id(slot);
    home = route.home(la);
    m = new_msg(opcode, id, la, agent);
    m.src_socket = SOCKET_W'(socket);
    m.dst_socket = SOCKET_W'(home < 0 ? 0 : home);
    m.device = opcode inside {OP_RD_DEVICE, OP_WR_DEVICE};
    m.state = ST_I;
    m.ordered = ordered;
    if (ordered || opcode == OP_FENCE) m.ord_src = ORD_SRC_W'(agent);
    m.ord_seq = ORD_SEQ_W'(ord_seq);
    if (opcode == OP_FENCE) m.dst_socket = SOCKET_W'(socket);
    granted = 0;
    status = 0;
    rpoison = 0;
    rdata = '0;
    forever begin
      longint sent_cycle;
      m.granted = granted;
      sent_cycle = die.port.cycle;
      die.send(CH_REQ, m);
      slot.msgs.get(r);
      last_round_trip = die.port.cycle - sent_cycle;
      if (r.opcode == OP_GRANT) begin
        round_trip_sum += last_round_trip;
        round_trips++;
      end
      if (slot.aborted) begin
        status = 2;
        return;
      end

      // first answers of reads, taken at one event so that a window holds whole pairs
      if (!granted && home >= 0 && opcode inside {OP_RD_SHARED, OP_RD_UNIQUE}) begin
        reads_answered[home]++;
        if (r.opcode == OP_RETRY) reads_retried[home]++;
      end
      if (r.opcode != OP_RETRY) break;
      sb.retries++;
      if (granted) sb.fail($sformatf("s%0d CD: granted resend of %h retried", socket, la));
      if (r.agent != agent || int'(r.dst_socket) != int'(m.dst_socket)) begin
        sb.fail($sformatf("s%0d CD: RETRY of %h with agent %0d home %0d", socket, la, r.agent, r.dst_socket));
      end
      if (ordered) check_ordered(r, agent, ord_seq);
      key = retry_key(agent, int'(m.dst_socket), slice_of(la[LINE_ADDR_W-1:0]));
      if (pending_grants.exists(key) && pending_grants[key] > 0) begin
        pending_grants[key]--;
      end else begin
        retry_wait[key].push_back(slot);
        slot.msgs.get(r);
        if (slot.aborted) begin
          status = 2;
          return;
        end
      end
      granted = 1;
    end
    resp = r;
    if (ordered) check_ordered(r, agent, ord_seq);
    if (r.agent != agent) sb.fail($sformatf("s%0d CD: %s for %h with agent %0d, expected %0d", socket,
                                            r.opcode.name(), la, r.agent, agent));
    if (r.opcode == OP_COMP && r.resp == RESP_ERR) begin
      sb.error_resps++;
      if (!expect_err && !sb.error_allowed(socket, la)) begin
        sb.fail($sformatf("s%0d CD: %s of %h ended with an error", socket, opcode.name(), la));
      end
      status = 1;
      die.free_id(id);
      return;
    end
    if (expect_err) sb.fail($sformatf("s%0d CD: %s of %h did not end with an error", socket, opcode.name(), la));
    case (opcode)
      OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE, OP_RD_DEVICE: begin
        if (r.opcode == OP_GRANT) begin
          if (!r.data_follows) sb.fail($sformatf("s%0d CD: GRANT of %h without data_follows", socket, la));
          die.get_line(slot, id, agent, 1, rdata, rpoison, byte_en);
          if (slot.aborted) begin
            status = 2;
            return;
          end
        end else if (!(r.opcode == OP_COMP && opcode == OP_CLEAN_UNIQUE)) begin
          sb.fail($sformatf("s%0d CD: %s answered %s", socket, opcode.name(), r.opcode.name()));
        end
      end
      OP_WR_DEVICE, OP_WB_DIRTY: begin
        if (r.opcode != OP_WR_GO) begin
          sb.fail($sformatf("s%0d CD: %s of %h answered %s", socket, opcode.name(), la, r.opcode.name()));
        end else begin
          acb_beat_t b;
          for (int n = 0; n < 2; n++) begin
            b = new_beat(r.rtxn, agent, n, wdata[BEAT_W*n +: BEAT_W], wpoison);
            b.tag.byte_en = wmask[32*n +: 32];
            die.send_beat(b);
          end
          if (release_at_wr_go) unlock(la);
          if (opcode == OP_WB_DIRTY) begin
            wb_value.delete(la);
            wb_poison.delete(la);
            written[home]++;
          end
          slot.msgs.get(r);
          if (slot.aborted) begin
            status = 2;
            return;
          end
          if (r.opcode == OP_COMP && r.resp == RESP_ERR && sb.error_allowed(socket, la)) begin
            sb.error_resps++;
            status = 1;
          end else if (r.opcode != OP_COMP || r.resp != RESP_OK) begin
            sb.fail($sformatf("s%0d CD: %s of %h ended with %s", socket, opcode.name(), la, r.opcode.name()));
          end
          if (ordered) check_ordered(r, agent, ord_seq);
        end
      end
      default: begin
        if (r.opcode != OP_COMP) sb.fail($sformatf("s%0d CD: %s of %h answered %s", socket, opcode.name(), la,
                                                   r.opcode.name()));
      end
    endcase
    die.free_id(id);
  endtask

  // a cacheable read or upgrade through the bridge, installed and acknowledged
  task automatic remote_read(int agent, acb_opcode_e opcode, longint la, bit write, output int status);
    acb_msg_t r;
    acb_msg_t a;
    acb_line_t line;
    acb_state_e prev;
    acb_state_e next;
    int data;
    int start_epoch;
    bit bad;
    start_epoch = epoch;
    bridge_txn(agent, opcode, la, 0, '0, '0, 0, r, line, bad, status);
    if (status != 0) return;
    prev = state_of(la);
    if (r.opcode == OP_GRANT) begin
      if (opcode == OP_RD_SHARED && r.state == ST_I) sb.fail($sformatf("s%0d CD: RD_SHARED of %h granted I", socket, la));
      if (opcode != OP_RD_SHARED && !(r.state inside {ST_E, ST_M})) begin
        sb.fail($sformatf("s%0d CD: %s of %h granted %s", socket, opcode.name(), la, state_name(r.state)));
      end
      data = 0;
      if (!bad && !die.decode_line(la, line, data)) sb.fail($sformatf("s%0d CD: fill data of %h corrupt: %s", socket, la,
                                                                                    describe_line(line)));
      sb.check_value(socket, la, data, bad, "fill");
      set_line(la, r.state, data, bad);
      fills[route.home(la)]++;
    end else begin
      if (!(r.state inside {ST_E, ST_M})) sb.fail($sformatf("s%0d CD: CLEAN_UNIQUE of %h completed %s", socket, la,
                                                            state_name(r.state)));
      if (!(prev inside {ST_S, ST_O})) begin
        sb.fail($sformatf("s%0d CD: CLEAN_UNIQUE of %h completed without data while the line is %s", socket, la,
                          state_name(prev)));
      end
      next = (prev == ST_O || r.state == ST_M) ? ST_M : ST_E;
      set_line(la, next, value_of(la), poison.exists(la));
    end
    if (write) store_now(la);

    // acknowledge after install
    awaiting_ack[la] = 1;
    repeat (rand_range(0, cfg.ack_delay_max)) @(posedge die.vif.clk);
    if (epoch != start_epoch) begin
      status = 2;
      return;
    end
    awaiting_ack.delete(la);
    a = new_msg(OP_ACK, r.rtxn, la, agent);
    die.send(CH_RSP, a);
    if (dropped_home[route.home(la)]) set_line(la, ST_I, 0, 0);
  endtask

  // copies dropped by fence software
  function void drop_homed(int home);
    longint copies[$];
    dropped_home[home] = 1;
    foreach (state[la]) if (route.home(la) == home) copies.push_back(la);
    foreach (copies[i]) set_line(copies[i], ST_I, 0, 0);
  endfunction

  // stream evictions come from the agent that needs the room, so that the retried writebacks
  // of one agent do not hold back the evictions of all the others
  task automatic make_room(longint la, int agent);
    int start_epoch;
    start_epoch = epoch;
    while (valid_count + filling >= cfg.cache_lines && epoch == start_epoch) begin
      longint victims[$];
      longint victim;
      foreach (state[line]) begin
        if (!busy.exists(line) && line != la) victims.push_back(line);
      end
      if (victims.size() == 0) begin
        @(posedge die.vif.clk);
        continue;
      end
      victim = victims[$urandom % victims.size()];
      busy[victim] = 1;
      if (!evict_line(stream ? agent : SNOOP_AGENT + 1, victim)) unlock(victim);
    end
  endtask

  // the caller holds the line; a writeback keeps it until the bridge has accepted it, because a
  // later request for the line could otherwise overtake it on another lane
  function bit evict_line(int agent, longint la);
    acb_state_e prev;
    int data;
    bit bad;
    bit local_home;
    prev = state_of(la);
    data = value_of(la);
    bad = poison.exists(la);
    local_home = route.home(la) == socket;
    if (prev == ST_I) return 0;
    set_line(la, ST_I, 0, 0);
    if (prev inside {ST_M, ST_O}) begin
      if (local_home) begin
        die.hn.local_writeback(la, data, bad);
        return 0;
      end
      wb_value[la] = data;
      wb_poison[la] = bad;
      fork
        automatic int fork_epoch = epoch;
        writeback(agent, OP_WB_DIRTY, la, data, bad, fork_epoch);
      join_none
      return 1;
    end
    if (!local_home && !chance(cfg.silent_drop_pct)) begin
      fork
        automatic int fork_epoch = epoch;
        writeback(agent, OP_WB_CLEAN, la, data, bad, fork_epoch);
      join_none
      return 1;
    end
    return 0;
  endfunction

  task automatic writeback(int agent, acb_opcode_e opcode, longint la, int data, bit bad, int start_epoch);
    longint t;
    acb_msg_t r;
    acb_line_t line;
    bit rbad;
    int status;
    if (epoch != start_epoch) return;
    active_ops++;
    t = sb.open_txn(socket, opcode.name());

    // the line is unlocked at WR_GO while its beats are still on their way
    if (wb_open.exists(la)) wb_open[la]++;
    else wb_open[la] = 1;
    bridge_txn(agent, opcode, la, 0, die.coherent_line(la, data), '1, bad, r, line, rbad, status, 1);
    if (--wb_open[la] == 0) wb_open.delete(la);
    if (epoch == start_epoch && (opcode == OP_WB_CLEAN || status == 1)) unlock(la);
    if (status != 0 && opcode == OP_WB_DIRTY) begin
      wb_value.delete(la);
      wb_poison.delete(la);
    end
    sb.close_txn(t, status == 2);
    active_ops--;
  endtask

  // agent operations
  task automatic do_op(int agent, int kind, longint la);
    longint t;
    int status;
    int home;
    bit ok;
    bit handed;
    active_ops++;
    handed = 0;
    lock(la, ok);
    if (!ok) begin
      active_ops--;
      return;
    end
    t = sb.open_txn(socket, "op");
    home = route.home(la);
    status = 0;
    case (kind)
      OP_LOAD: load(agent, la, home, status);
      OP_STORE: begin
        if (sb.poisoned.exists(la)) load(agent, la, home, status);
        else store(agent, la, home, status);
      end
      OP_EVICT: handed = evict_line(agent, la);
      OP_DEV_READ: device_read(agent, la, home, status);
      OP_DEV_WRITE: device_write(agent, la, home, status);
      default: ;
    endcase
    if (!handed) unlock(la);
    sb.close_txn(t, status == 2);
    active_ops--;
  endtask

  // one request of a directed case, skipped when the line state does not allow it
  task automatic request(int agent, acb_opcode_e opcode, longint la, output bit skipped);
    longint t;
    acb_state_e prev;
    int status;
    int home;
    bit ok;
    bit handed;
    active_ops++;
    skipped = 0;
    handed = 0;
    status = 0;
    lock(la, ok);
    if (!ok) begin
      active_ops--;
      return;
    end
    t = sb.open_txn(socket, opcode.name());
    home = route.home(la);
    prev = state_of(la);
    case (opcode)
      OP_RD_SHARED: begin
        if (prev == ST_I) load(agent, la, home, status);
        else skipped = 1;
      end
      OP_RD_UNIQUE, OP_CLEAN_UNIQUE: begin
        if (opcode == OP_RD_UNIQUE ? prev inside {ST_E, ST_M, ST_O} : !(prev inside {ST_S, ST_O})) begin
          skipped = 1;
        end else begin
          if (prev == ST_I) make_room(la, agent);
          filling++;
          if (home == socket) die.hn.local_request(opcode, la, 0, status);
          else remote_read(agent, opcode, la, 0, status);
          if (filling > 0) filling--;
        end
      end
      OP_WB_DIRTY: begin
        if (prev inside {ST_M, ST_O}) handed = evict_line(agent, la);
        else skipped = 1;
      end
      OP_WB_CLEAN: begin
        if (prev inside {ST_S, ST_E}) handed = evict_line(agent, la);
        else skipped = 1;
      end
      default: skipped = 1;
    endcase
    if (!handed) unlock(la);
    sb.close_txn(t, status == 2);
    active_ops--;
  endtask

  // a write to a line already held E or M, without a request
  task automatic write_held(longint la, output bit skipped);
    bit ok;
    skipped = 0;
    lock(la, ok);
    if (!ok) return;
    if (state_of(la) inside {ST_E, ST_M}) store_now(la);
    else skipped = 1;
    unlock(la);
  endtask

  task automatic load(int agent, longint la, int home, output int status);
    int start_epoch;
    status = 0;
    start_epoch = epoch;
    if (state_of(la) != ST_I) begin
      sb.check_value(socket, la, value_of(la), poison.exists(la), "load");
      return;
    end
    make_room(la, agent);
    if (epoch != start_epoch) begin
      status = 2;
      return;
    end
    filling++;
    if (home == socket) die.hn.local_request(OP_RD_SHARED, la, 0, status);
    else remote_read(agent, OP_RD_SHARED, la, 0, status);
    if (filling > 0) filling--;
    if (status == 0 && state_of(la) != ST_I) sb.check_value(socket, la, value_of(la), poison.exists(la), "load");
  endtask

  task automatic store(int agent, longint la, int home, output int status);
    acb_state_e prev;
    acb_opcode_e opcode;
    int start_epoch;
    status = 0;
    start_epoch = epoch;
    prev = state_of(la);
    if (prev inside {ST_M, ST_E}) begin
      store_now(la);
      return;
    end
    // an owner upgrades, because a unique grant would replace its dirty copy
    if (prev == ST_O) begin
      opcode = OP_CLEAN_UNIQUE;
    end else if (prev == ST_S) begin
      opcode = chance(cfg.rd_unique_upgrade_pct) ? OP_RD_UNIQUE : OP_CLEAN_UNIQUE;
    end else begin
      opcode = OP_RD_UNIQUE;
      make_room(la, agent);
      if (epoch != start_epoch) begin
        status = 2;
        return;
      end
    end
    filling++;
    if (home == socket) die.hn.local_request(opcode, la, 1, status);
    else remote_read(agent, opcode, la, 1, status);
    if (filling > 0) filling--;
  endtask

  task automatic device_read(int agent, longint la, int home, output int status);
    acb_msg_t r;
    acb_line_t line;
    bit bad;
    int first;
    status = 0;
    first = sb.dev_read_begin(la);
    if (home == socket) begin
      sb.dev_check(socket, la, die.hn.device(la), first);
      return;
    end
    bridge_txn(agent, OP_RD_DEVICE, la, 0, '0, '0, 0, r, line, bad, status);
    if (status != 0) return;
    if (r.state != ST_I) sb.fail($sformatf("s%0d CD: RD_DEVICE of %h granted %s", socket, la, state_name(r.state)));
    if (bad && !sb.error_allowed(socket, la)) sb.fail($sformatf("s%0d CD: RD_DEVICE of %h poisoned", socket, la));
    if (!bad) sb.dev_check(socket, la, line, first);
  endtask

  task automatic device_write(int agent, longint la, int home, output int status);
    acb_msg_t r;
    acb_line_t line;
    acb_line_t data;
    logic [63:0] mask;
    bit bad;
    status = 0;
    data = {random_beat(), random_beat()};
    mask = {$urandom, $urandom};
    sb.dev_write_begin(la, data, mask);
    if (home == socket) die.hn.write_device(la, data, mask);
    else bridge_txn(agent, OP_WR_DEVICE, la, 0, data, mask, 0, r, line, bad, status);
    if (status == 0) sb.dev_write_end(la);
  endtask

  // an entry retry of an ordered write carries ordered 0, with the source and stamp
  function void check_ordered(acb_msg_t r, int agent, int ord_seq);
    if ((!r.ordered && r.opcode != OP_RETRY) || int'(r.ord_src) != agent || int'(r.ord_seq) != ord_seq) begin
      sb.fail($sformatf("s%0d CD: %s for stamp %0d of source %0d carries ordered %0b source %0d stamp %0d", socket,
                        r.opcode.name(), ord_seq, agent, r.ordered, r.ord_src, r.ord_seq));
    end
  endfunction

  function int next_stamp(int agent);
    int stamp;
    if (!ord_stamp.exists(agent)) ord_stamp[agent] = 0;
    stamp = ord_stamp[agent];
    ord_stamp[agent] = (stamp + 1) % 256;
    return stamp;
  endfunction

  // an ordered device write, its stamp taken at issue
  task automatic ordered_write(int agent, longint la);
    longint t;
    acb_msg_t r;
    acb_line_t line;
    acb_line_t data;
    logic [63:0] mask;
    bit bad;
    bit ok;
    int status;
    int stamp;
    active_ops++;
    lock(la, ok);
    if (!ok) begin
      active_ops--;
      return;
    end
    t = sb.open_txn(socket, "ordered write");
    data = {random_beat(), random_beat()};
    mask = {$urandom, $urandom};
    stamp = next_stamp(agent);
    sb.dev_write_begin(la, data, mask);
    bridge_txn(agent, OP_WR_DEVICE, la, 0, data, mask, 0, r, line, bad, status, 0, 1, stamp);
    if (status == 0) sb.dev_write_end(la);
    unlock(la);
    sb.close_txn(t, status == 2);
    active_ops--;
  endtask

  // a FENCE, complete once the agent's earlier ordered writes are
  task automatic fence(int agent);
    longint t;
    acb_msg_t r;
    acb_line_t line;
    bit bad;
    int status;
    active_ops++;
    t = sb.open_txn(socket, "fence");
    bridge_txn(agent, OP_FENCE, 0, 0, '0, '0, 0, r, line, bad, status, 0, 1, next_stamp(agent));
    sb.close_txn(t, status == 2);
    active_ops--;
  endtask

  // a request the bridge must end with an error
  task automatic error_request(int agent, acb_opcode_e opcode, longint la);
    longint t;
    acb_msg_t r;
    acb_line_t line;
    bit bad;
    int status;
    active_ops++;
    t = sb.open_txn(socket, "error");
    bridge_txn(agent, opcode, la, 1, '0, '1, 0, r, line, bad, status);
    sb.close_txn(t, status == 2);
    active_ops--;
  endtask

  // random traffic from one agent
  function longint next_stream_line();
    int home;
    int low;
    longint index;
    do begin
      low = $urandom % 16;
      home = route.intlv[low];
    end while (home == socket);

    // an odd multiplier scrambles the count and keeps every line of the stream distinct
    stream_count++;
    index = (stream_count * 64'h9E37_79B1) & ((longint'(1) << 30) - 1);
    return (longint'(1) << 38) | (longint'(socket) << 34) | (index << 4) | longint'(low);
  endfunction

  function void pick(output int kind, output longint la);
    int roll;
    roll = $urandom % 100;
    if (stream) begin
      kind = roll < cfg.store_pct ? OP_STORE : OP_LOAD;
      la = next_stream_line();
      return;
    end
    la = lines[$urandom % lines.size()];
    if (roll < cfg.store_pct) kind = OP_STORE;
    else if (roll < cfg.store_pct + cfg.evict_pct) kind = OP_EVICT;
    else if (roll < cfg.store_pct + cfg.evict_pct + cfg.dev_read_pct && device_lines.size() != 0) begin
      kind = OP_DEV_READ;
      la = device_lines[$urandom % device_lines.size()];
    end else if (roll < cfg.store_pct + cfg.evict_pct + cfg.dev_read_pct + cfg.dev_write_pct &&
                 device_write_lines.size() != 0) begin
      kind = OP_DEV_WRITE;
      la = device_write_lines[$urandom % device_write_lines.size()];
    end else kind = OP_LOAD;
  endfunction

  task automatic agent_loop(int agent, int ops);
    outstanding[agent] = 0;
    for (int n = 0; n < ops && running; n++) begin
      int kind;
      longint la;
      while (outstanding[agent] >= cfg.agent_outstanding) @(posedge die.vif.clk);
      if (!running) break;
      pick(kind, la);
      outstanding[agent]++;
      fork
        automatic int op_agent = agent;
        automatic int op_kind = kind;
        automatic longint op_line = la;
        begin
          do_op(op_agent, op_kind, op_line);
          outstanding[op_agent]--;
        end
      join_none
      repeat (rand_range(0, cfg.issue_gap_max)) @(posedge die.vif.clk);
    end
    while (outstanding[agent] != 0) @(posedge die.vif.clk);
  endtask

  task automatic traffic(int ops);
    running = 1;
    for (int a = 0; a < cfg.num_agents; a++) begin
      agents_live++;
      fork
        automatic int agent = a + 1;
        begin
          agent_loop(agent, ops);
          agents_live--;
        end
      join_none
    end
    while (agents_live != 0) @(posedge die.vif.clk);
  endtask
endclass
