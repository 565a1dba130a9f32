    task automatic order_fence_test();
      cfg.watchdog = 10000;
      env.add_device_ranges(8);
      env.configure();
      fork
        watch_ports();
      join_none
      case (name)
        "r6_1": r6_1();
        "r6_2": r6_2();
        "r6_5": r6_5();
        default: $fatal(1, "unknown test %s", name);
      endcase
      wait_sources(20000);
    endtask

    localparam int RESEND_CYCLES = 8;

    typedef struct {
      longint cycle;
      int from;
      int to;
      acb_msg_t msg;
    } port_msg_t;

    // port and link events
    port_msg_t to_die[$];
    port_msg_t from_die[$];
    port_msg_t to_hn[$];
    port_msg_t on_link[$];
    port_msg_t beats_in[$];

    function longint port_cycle();
      return env.die[0].port.cycle;
    endfunction

    task automatic watch_ports();
      int np;
      np = n - 1;
      forever begin
        @(posedge die_vif[0].clk);
        for (int s = 0; s < n; s++) begin
          if (die_vif[s].rst_status !== 1'b0) continue;
          for (int l = 0; l < np; l++) begin
            for (int k = 0; k < DIE_RSP_SLOTS; k++) begin
              if (die_vif[s].rx_rsp_valid[l][k] === 1'b1) to_die.push_back('{port_cycle(), s, s, die_vif[s].rx_rsp_msg[l][k]});
            end
            if (die_vif[s].rx_valid[CH_REQ][l] === 1'b1) begin
              to_hn.push_back('{port_cycle(), s, s, die_vif[s].rx_msg[CH_REQ][l]});
            end
            if (die_vif[s].tx_valid[CH_REQ][l] === 1'b1) begin
              from_die.push_back('{port_cycle(), s, s, die_vif[s].tx_msg[CH_REQ][l]});
            end
          end
        end
        foreach (link_vif[k]) begin
          int src;
          int dst;
          acb_flit_t flit;
          src = k / np;
          dst = (src + 1 + k % np) % n;
          if (link_vif[k].up === 1'b1 && link_vif[k].tx_valid === 1'b1 && link_vif[k].tx_ready === 1'b1) begin
            flit = link_vif[k].tx_flit;
            for (int i = 0; i < HDR_SLOTS; i++) begin
              if (flit.hdr.hdr_valid[i]) on_link.push_back('{port_cycle(), src, dst, flit.hdr.hdr_msg[i]});
            end
            for (int i = 0; i < BODY_SLOTS; i++) begin
              if (flit.hdr.kind == FLIT_MSG && flit.hdr.body_valid[i]) begin
                on_link.push_back('{port_cycle(), src, dst, acb_msg_t'(flit.body[MSG_W*i +: MSG_W])});
              end
            end
          end

          // a beat's tag txn rides in an otherwise empty message
          if (link_vif[k].rx_valid === 1'b1) begin
            flit = link_vif[k].rx_flit;
            if (flit.hdr.kind == FLIT_DATA) begin
              acb_msg_t m;
              m = '0;
              m.txn = flit.hdr.tag.txn;
              beats_in.push_back('{port_cycle(), src, dst, m});
            end
          end
        end
      end
    endtask

    // first match from a cycle on, -1 matching any value
    function longint seen_at(ref port_msg_t events[$], input int from, int to, acb_opcode_e opcode, longint after,
                             longint la = -1, int txn = -1, int agent = -1, int ord_seq = -1, int ordered = -1,
                             int granted = -1, output acb_msg_t found);
      foreach (events[i]) begin
        acb_msg_t m;
        m = events[i].msg;
        if (events[i].cycle < after || events[i].from != from || events[i].to != to || m.opcode != opcode) continue;
        if (la >= 0 && longint'(m.addr) != la) continue;
        if (txn >= 0 && int'(m.txn) != txn) continue;
        if (agent >= 0 && int'(m.agent) != agent) continue;
        if (ord_seq >= 0 && int'(m.ord_seq) != ord_seq % ORD_STAMPS) continue;
        if (ordered >= 0 && m.ordered != ordered[0]) continue;
        if (granted >= 0 && m.granted != granted[0]) continue;
        found = m;
        return events[i].cycle;
      end
      return -1;
    endfunction

    // beats of a write at its home, -1 before the WR_GO
    function int beats_at_home(int requester, int home, longint la, longint after);
      acb_msg_t request;
      acb_msg_t go;
      longint sent;
      int count;
      if (seen_at(on_link, requester, home, OP_WR_DEVICE, after, la, , , , , , request) < 0) return -1;
      sent = seen_at(on_link, home, requester, OP_WR_GO, after, , int'(request.txn), , , , , go);
      if (sent < 0) return -1;
      count = 0;
      foreach (beats_in[i]) begin
        if (beats_in[i].cycle > sent && beats_in[i].to == home && beats_in[i].from == requester &&
            beats_in[i].msg.txn == go.rtxn) count++;
      end
      return count;
    endfunction

    function bit hn_saw(int home, longint la);
      acb_msg_t m;
      return seen_at(to_hn, home, home, OP_WR_DEVICE, 0, la, , , , , , m) >= 0;
    endfunction

    function longint ord_line_in_slice(int home, int socket, int src, int slice, int index);
      longint la;
      for (int k = index; k < index + 16; k++) begin
        la = ord_line(home, socket, src, k);
        if (slice_of(la[LINE_ADDR_W-1:0]) == SLICE_W'(slice)) return la;
      end
      return la;
    endfunction

    function int next_stamp_of(int socket, int src);
      int k;
      k = env.sb.ord.key(socket, src);
      return env.sb.ord.next_stamp.exists(k) ? env.sb.ord.next_stamp[k] : 0;
    endfunction

    task automatic wait_caught(acb_hold hold, int limit, string step, output bit ok);
      for (int c = 0; c < limit && !hold.caught; c++) env.wait_cycles(1);
      ok = hold.caught;
      if (!ok) env.sb.fail($sformatf("%s: not seen at the die port within %0d cycles", step, limit));
    endtask

    task automatic wait_order_retry(longint count, string step, output bit ok);
      for (int c = 0; c < 2000 && env.sb.ord.order_retries == count; c++) env.wait_cycles(1);
      ok = env.sb.ord.order_retries != count;
      if (!ok) env.sb.fail($sformatf("%s: no order retry", step));
    endtask

    // reads under retry
    int reads_open;

    task automatic start_read(int socket, longint la, int agent);
      reads_open++;
      fork
        begin
          op(socket, OP_LOAD, la, agent);
          reads_open--;
        end
      join_none
    endtask

    task automatic wait_retried(int socket, int agent, int home, int slice, string step, output bit ok);
      int key;
      acb_caching_domain cd;
      cd = env.die[socket].cd;
      key = cd.retry_key(agent, home, slice);
      for (int c = 0; c < 2000 && !(cd.retry_held.exists(key) && cd.retry_held[key] > 0); c++) env.wait_cycles(1);
      ok = cd.retry_held.exists(key) && cd.retry_held[key] > 0;
      if (!ok) env.sb.fail($sformatf("%s: agent %0d was not retried", step, agent));
    endtask

    task automatic wait_reads(int limit, string step);
      for (int c = 0; c < limit && reads_open != 0; c++) env.wait_cycles(1);
      if (reads_open != 0) env.sb.fail($sformatf("%s: %0d reads still open after %0d cycles", step, reads_open, limit));
    endtask

    // write ended by its fenced home
    function void expect_fenced_end(int socket, int src, int stamp);
      int k;
      int hk;
      acb_ord_write w;
      acb_ord_write queue[$];
      k = env.sb.ord.key(socket, src);
      w = null;
      for (int i = 0; i < env.sb.ord.issued[k].size(); i++) begin
        if (env.sb.ord.issued[k][i].stamp == stamp) w = env.sb.ord.issued[k][i];
      end
      if (w == null) begin
        env.sb.fail($sformatf("s%0d source %0d: stamp %0d is not open", socket, src, stamp));
        return;
      end
      w.expect_err = 1;
      env.sb.ord.error_since_fence[k] = 1;
      hk = env.sb.ord.home_key(socket, src, w.home);

      // edit copies, because a queue inside another object's associative array is read-only to some simulators
      if (env.sb.ord.hn_queue.exists(hk)) begin
        queue = env.sb.ord.hn_queue[hk];
        for (int i = 0; i < queue.size(); i++) begin
          if (queue[i] == w) begin
            queue.delete(i);
            break;
          end
        end
        env.sb.ord.hn_queue[hk] = queue;
      end
      if (env.sb.ord.link_queue.exists(hk)) begin
        queue = env.sb.ord.link_queue[hk];
        for (int i = 0; i < queue.size(); i++) begin
          if (queue[i] == w) begin
            queue.delete(i);
            break;
          end
        end
        env.sb.ord.link_queue[hk] = queue;
      end
    endfunction

    task automatic read_device_within(int socket, longint la, int limit, string step);
      bit done;
      done = 0;
      fork
        begin
          op(socket, OP_DEV_READ, la, 3);
          done = 1;
        end
      join_none
      for (int c = 0; c < limit && !done; c++) env.wait_cycles(1);
      if (!done) env.sb.fail($sformatf("%s: s%0d's read of %h not complete after %0d cycles", step, socket, la, limit));
    endtask

    // peer fenced while its writes wait at the home
    task automatic r6_1();
      int h;
      int r;
      int q;
      int first;
      longint x;
      longint y;
      longint start;
      longint released;
      longint ended;
      acb_msg_t m;
      acb_ord_source from;
      h = 0;
      r = 1;
      q = 2;
      from = source(r, 0);
      for (int k = 0; k < 3; k++) write(r, 0, ord_line(h, r, 0, k));
      wait_source(r, 0, 3000, "writes ahead of the case");

      // data of W(n) held at the CD
      x = ord_line(h, r, 0, 3);
      y = ord_line(h, r, 0, 4);
      first = next_stamp_of(r, 0);
      start = port_cycle();
      from.data_held[first] = 1;
      write(r, 0, x);
      write(r, 0, y);
      for (int c = 0; c < 3000 && beats_at_home(r, h, y, start) < 2; c++) env.wait_cycles(1);
      if (beats_at_home(r, h, y, start) < 2) begin
        env.sb.fail("W(n+1) has not brought its beats to the home");
        return;
      end
      if (beats_at_home(r, h, x, start) != 0) begin
        env.sb.fail($sformatf("W(n) at the home with %0d beats, expected its WR_GO and no beat",
                              beats_at_home(r, h, x, start)));
        return;
      end
      env.wait_cycles(100);
      if (hn_saw(h, x) || hn_saw(h, y)) env.sb.fail("an ordered write went to the HN ahead of its number");

      // fence at the home
      env.sb.cut_pair(h, r);
      env.apb_write(h, REG_FENCE, 1 << index_of(h, r));
      env.wait_cycles(300);
      if (hn_saw(h, x)) env.sb.fail("W(n) went to the HN after its peer was fenced");
      if (hn_saw(h, y)) env.sb.fail("W(n+1) went to the HN after its peer was fenced");

      // third peer's reads
      read_device_within(q, y, 2000, "third peer after the fence");
      read_device_within(q, x, 2000, "third peer after the fence");
      expect_fence(q, 0, "third peer");
      expect_fence(h, 1 << index_of(h, r), "home");

      // requester fences the home
      expect_fenced_end(r, 0, first);
      expect_fenced_end(r, 0, first + 1);
      env.apb_write(r, REG_FENCE, 1 << index_of(r, h));
      env.wait_cycles(50);
      released = port_cycle();
      from.data_held.delete(first);
      wait_source(r, 0, 3000, "requester's writes after it fenced the home");
      ended = seen_at(to_die, r, r, OP_COMP, start, , , from.agent, first, 1, , m);
      if (ended >= 0 && ended <= released) begin
        env.sb.fail($sformatf("W(n) ended with COMP in cycle %0d, before its CD sent the data in cycle %0d", ended,
                              released));
      end
      fence(r, 0);
      wait_source(r, 0, 3000, "FENCE after the failed writes");
      if (hn_saw(h, x) || hn_saw(h, y)) env.sb.fail("a fenced peer's ordered write reached the HN");
    endtask

    // retried read and order grant of one agent
    task automatic r6_2();
      int a;
      int h;
      int h2;
      a = 0;
      h = 1;
      h2 = 2;
      set_quota(a, h, REG_RT_QUOTA, 1, 1);
      env.wait_cycles(20);
      retried_read_and_write(a, h, h2, 0, 0);
      retried_read_and_write(a, h, h2, 1, 1);
      retried_read_and_write(a, h, h2, 1, 0);
      fence(a, 0);
      wait_source(a, 0, 3000, "FENCE");
      expect_counter(a, REG_ROUTE_ERRS, 0, "ROUTE_ERRS");
      expect_reg(a, REG_ERROR_INFO, 0, "ERROR_INFO");
      expect_reg(a, REG_IRQ_STATUS, 0, "IRQ_STATUS");
      expect_fence(a, 0, "requester");
      expect_fence(h, 0, "home");
    endtask

    int phases;

    // the die model holds back new requests of the agent only, never a resend
    function void check_agent_rule(int socket, int agent, int home, longint la, string step);
      acb_msg_t m;
      m = new_msg(OP_WR_DEVICE, 0, la, agent);
      m.dst_socket = SOCKET_W'(home);
      m.device = 1;
      m.ordered = 1;
      if (!env.die[socket].cd.request_held(m)) env.sb.fail($sformatf("%s: die model sends a new request of agent %0d",
                                                                     step, agent));
      m.granted = 1;
      if (env.die[socket].cd.request_held(m)) env.sb.fail($sformatf("%s: die model holds back a resend of agent %0d",
                                                                    step, agent));
    endfunction

    // Rd retried or reserved at W's order grant
    task automatic retried_read_and_write(int a, int h, int h2, int slice, bit reserved);
      acb_ord_source from;
      acb_hold busy;
      acb_hold first;
      acb_hold read_resend;
      acb_msg_t m;
      longint held_line;
      longint other_line;
      longint read_line;
      longint late_line;
      longint base;
      int index;
      longint retried_at;
      longint granted_at;
      longint resent_at;
      longint order_retries;
      string step;
      int stamp;
      int agent;
      bit ok;
      from = source(a, 0);
      agent = from.agent;
      step = $sformatf("slice %0d, %s", slice, reserved ? "Rd holds its reservation" : "Rd still retried");
      base = port_cycle();
      index = 700 + 4 * phases++;
      held_line = env.line_at(h, slice, index);
      other_line = env.line_at(h, slice, index + 1);
      read_line = env.line_at(h, slice, index + 2);
      late_line = env.line_at(h, slice, index + 3);

      // entry held at the HN
      busy = env.die[h].port.hold(CH_REQ, OP_RD_SHARED, held_line, 0, 1);
      start_read(a, held_line, 1);
      wait_caught(busy, 2000, {step, ": read holding the entry"}, ok);
      if (!ok) return;

      // order retry behind another home
      first = hold_at_hn(h2, ord_line(h2, a, 0, next_stamp_of(a, 0)));
      write(a, 0, ord_line(h2, a, 0, next_stamp_of(a, 0)));
      wait_caught(first, 2000, {step, ": write to the other home"}, ok);
      if (!ok) return;
      stamp = next_stamp_of(a, 0);
      order_retries = env.sb.ord.order_retries;
      write(a, 0, ord_line_in_slice(h, a, 0, slice, 2 * stamp));
      wait_order_retry(order_retries, step, ok);
      if (!ok) return;

      // records around Rd
      start_read(a, other_line, 2);
      wait_retried(a, 2, h, slice, step, ok);
      if (!ok) return;
      retried_at = port_cycle();
      start_read(a, read_line, agent);
      wait_retried(a, agent, h, slice, step, ok);
      if (!ok) return;
      check_agent_rule(a, agent, h, ord_line_in_slice(h, a, 0, slice, 2 * stamp), step);
      read_resend = env.die[a].port.hold(CH_REQ, OP_RD_SHARED, read_line);
      start_read(a, late_line, 3);
      wait_retried(a, 3, h, slice, step, ok);
      if (!ok) return;

      // Rd's resend held at the port
      if (reserved) begin
        env.die[h].port.release_hold(busy);
        wait_caught(read_resend, 4000, {step, ": Rd's resend"}, ok);
        if (!ok) return;
      end else begin
        env.die[a].port.release_hold(read_resend);
      end

      // order grant and resend
      env.die[h2].port.release_hold(first);
      for (int c = 0; c < 3000 && seen_at(to_die, a, a, OP_CREDIT_GRANT, base, , , agent, stamp, 1, , m) < 0; c++) begin
        env.wait_cycles(1);
      end
      granted_at = seen_at(to_die, a, a, OP_CREDIT_GRANT, base, , , agent, stamp, 1, , m);
      if (granted_at < 0) begin
        env.sb.fail($sformatf("%s: no order grant for stamp %0d within 3000 cycles while the home's records wait", step,
                              stamp));
      end else begin
        if (!reserved && seen_at(to_die, a, a, OP_CREDIT_GRANT, retried_at, , , agent, , 0, , m) >= 0 &&
            seen_at(to_die, a, a, OP_CREDIT_GRANT, retried_at, , , agent, , 0, , m) < granted_at) begin
          env.sb.fail($sformatf("%s: Rd was granted before W's order grant", step));
        end
        env.wait_cycles(2 * RESEND_CYCLES);
        resent_at = seen_at(from_die, a, a, OP_WR_DEVICE, granted_at, , , agent, stamp, 1, 1, m);
        if (resent_at < 0 || resent_at - granted_at > RESEND_CYCLES) begin
          env.sb.fail($sformatf("%s: W resent %0d cycles after its order grant, expected at most %0d", step,
                                resent_at < 0 ? -1 : resent_at - granted_at, RESEND_CYCLES));
        end
        env.wait_cycles(300);
        if (seen_at(to_die, a, a, OP_RETRY, resent_at, , , agent, stamp, 0, , m) >= 0) begin
          $display("[test] %s: W's resend got an entry retry", step);
        end else if (seen_at(to_die, a, a, OP_WR_GO, resent_at, , , agent, stamp, 1, , m) >= 0) begin
          $display("[test] %s: W's resend was accepted", step);
        end else begin
          env.sb.fail($sformatf("%s: W's resend had no answer after 300 cycles", step));
        end
      end

      // drain in record order
      if (reserved) env.die[a].port.release_hold(read_resend);
      else env.die[h].port.release_hold(busy);
      wait_reads(6000, step);
      wait_source(a, 0, 6000, step);
    endtask

    // home fenced after an order grant
    task automatic r6_5();
      int a;
      int h;
      int hb;
      int h2;
      logic [31:0] route_errs;
      logic [31:0] data;
      acb_hold busy;
      acb_hold first;
      acb_hold resend;
      acb_msg_t m;
      longint w;
      longint fenced_at;
      longint order_retries;
      int stamp;
      bit ok;
      a = 0;
      h = 1;
      h2 = 2;
      hb = 3;

      // (a) entries are free and no retried request of h waits, so the grant reserves slot and entry.
      first = hold_at_hn(h2, ord_line(h2, a, 0, 0));
      write(a, 0, ord_line(h2, a, 0, 0));
      wait_caught(first, 2000, "write to the other home", ok);
      if (!ok) return;
      stamp = next_stamp_of(a, 0);
      w = ord_line(h, a, 0, 0);
      order_retries = env.sb.ord.order_retries;
      write(a, 0, w);
      wait_order_retry(order_retries, "write to h", ok);
      if (!ok) return;
      resend = env.die[a].port.hold(CH_REQ, OP_WR_DEVICE, w);
      env.die[h2].port.release_hold(first);
      wait_caught(resend, 3000, "resend after the order grant with an entry", ok);
      if (!ok) return;
      env.sb.cut_pair(a, h);
      env.apb_write(a, REG_FENCE, 1 << index_of(a, h));
      fenced_at = port_cycle();
      env.wait_cycles(20);
      clear_log(a);
      env.apb_write(a, REG_IRQ_STATUS, 32'hFF);
      env.apb_read(a, REG_ROUTE_ERRS, route_errs);
      expect_fenced_end(a, 0, stamp);
      env.die[a].port.release_hold(resend);
      wait_source(a, 0, 3000, "resend holding an entry");
      if (seen_at(to_die, a, a, OP_WR_GO, fenced_at, , , , stamp, 1, , m) < 0) begin
        env.sb.fail("resend holding an entry got no WR_GO after its home was fenced");
      end
      expect_counter(a, REG_ROUTE_ERRS, route_errs, "ROUTE_ERRS after a resend holding an entry");
      expect_reg(a, REG_ERROR_INFO, 0, "ERROR_INFO after a resend holding an entry");
      env.apb_read(a, REG_IRQ_STATUS, data);
      if (data[0] != 1'b0) begin
        env.sb.fail($sformatf("IRQ_STATUS %h has the routing bit after a resend holding an entry", data));
      end

      // (b) a retried read of hb waits, so the grant reserves the slot alone.
      set_quota(a, hb, REG_RT_QUOTA, 1, 1);
      env.wait_cycles(20);
      busy = env.die[hb].port.hold(CH_REQ, OP_RD_SHARED, env.line_at(hb, 0, 800), 0, 1);
      start_read(a, busy.la, 1);
      wait_caught(busy, 2000, "read holding the entry", ok);
      if (!ok) return;
      start_read(a, env.line_at(hb, 0, 801), 2);
      wait_retried(a, 2, hb, 0, "read behind it", ok);
      if (!ok) return;
      first = hold_at_hn(h2, ord_line(h2, a, 0, 1));
      write(a, 0, ord_line(h2, a, 0, 1));
      wait_caught(first, 2000, "second write to the other home", ok);
      if (!ok) return;
      stamp = next_stamp_of(a, 0);
      w = ord_line_in_slice(hb, a, 0, 0, 0);
      order_retries = env.sb.ord.order_retries;
      write(a, 0, w);
      wait_order_retry(order_retries, "write to hb", ok);
      if (!ok) return;
      resend = env.die[a].port.hold(CH_REQ, OP_WR_DEVICE, w);
      write(a, 0, ord_line(h2, a, 0, 2));
      env.die[h2].port.release_hold(first);
      for (int c = 0; c < 3000 && !resend.caught; c++) env.wait_cycles(1);
      if (!resend.caught) begin
        env.sb.fail($sformatf("no order grant for stamp %0d within 3000 cycles while a retried read of its home waits",
                              stamp));
        env.die[hb].port.release_hold(busy);
        wait_caught(resend, 4000, "resend once the home's records drained", ok);
        env.die[a].port.release_hold(resend);
        wait_reads(4000, "reads after the records drained");
        return;
      end
      env.sb.cut_pair(a, hb);
      env.apb_write(a, REG_FENCE, 1 << index_of(a, hb));
      fenced_at = port_cycle();
      env.wait_cycles(20);
      clear_log(a);
      env.apb_write(a, REG_IRQ_STATUS, 32'hFF);
      env.apb_read(a, REG_ROUTE_ERRS, route_errs);
      expect_fenced_end(a, 0, stamp);
      env.die[a].port.release_hold(resend);
      wait_source(a, 0, 3000, "resend holding the slot alone");
      if (seen_at(to_die, a, a, OP_WR_GO, fenced_at, , , , stamp, 1, , m) >= 0) begin
        env.sb.fail("resend holding the slot alone got a WR_GO after its home was fenced");
      end
      expect_counter(a, REG_ROUTE_ERRS, route_errs + 1, "ROUTE_ERRS after a resend holding the slot alone");
      expect_log(a, 1, 0, "resend holding the slot alone");
      expect_log_fields(a, w, {10'd0, 6'(resend.msg.agent), 4'd0, 12'(resend.msg.txn)},
                        "resend holding the slot alone");
      env.apb_read(a, REG_IRQ_STATUS, data);
      if (data[0] != 1'b1) env.sb.fail($sformatf("IRQ_STATUS %h without the routing bit", data));

      // hb fences the requester first, so that its wait for the held read's ACK ends at once.
      env.apb_write(hb, REG_FENCE, 1 << index_of(hb, a));
      env.die[hb].port.release_hold(busy);
      wait_reads(4000, "reads toward the fenced home");
      fence(a, 0);
      wait_source(a, 0, 3000, "FENCE after the failed writes");
    endtask
