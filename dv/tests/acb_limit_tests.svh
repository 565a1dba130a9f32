    task automatic limit_test();
      cfg.silent_drop_pct = 100;
      cfg.cache_lines = 1 << 20;
      for (int h = 0; h < SOCKETS_MAX; h++) begin
        for (int s = 0; s < SOCKETS_MAX; s++) limit_cap[h][s] = quota_cap(cfg.ht_depth);
      end
      fork
        limit_monitor();
      join_none
      case (name)
        "ht_cap": ht_cap();
        "ht_floor": ht_floor();
        "rt_cap": rt_cap();
        "ht_shares": ht_shares();
        "line_buffers": line_buffers();
        "hn_issue": hn_issue();
        "rt_shares": rt_shares();
        "rt_floor": rt_floor();
        default: $fatal(1, "unknown test %s", name);
      endcase
      env.drain();
      if (hn_open.size() != 0) env.sb.fail($sformatf("%0d requests to the HNs never answered", hn_open.size()));
      $display("[test] %s: %0d requests to the HNs, at most %0d open for one peer and slice", name, hn_requests,
               hn_open_most);
    endtask

    // port events, keyed by line because every request of these tests has a line of its own
    longint limit_now;
    int limit_owner[longint];
    int limit_cap[SOCKETS_MAX][SOCKETS_MAX];
    longint die_arrival[longint];
    longint link_sent[longint];
    longint home_arrival[longint];
    longint hn_issued[longint];
    longint wr_go_sent[longint];
    longint retry_at[longint];
    acb_msg_t die_grants[SOCKETS_MAX][$];
    longint hn_open[int];
    int hn_open_count[SOCKETS_MAX][SOCKETS_MAX][2];
    int hn_open_most;
    int hn_requests;
    int arrived_count[SOCKETS_MAX][SOCKETS_MAX];
    int issued_count[SOCKETS_MAX][SOCKETS_MAX];
    int retried_open[SOCKETS_MAX][SOCKETS_MAX];

    // share window at one home, or at one requester when share_requester is set
    bit share_window;
    int share_home;
    int share_requester = -1;
    int window_issues[SOCKETS_MAX];
    int window_sends[SOCKETS_MAX];
    int asking_cycles[SOCKETS_MAX];
    int window_cycles;
    bit entry_busy[int];
    int entries_busy[SOCKETS_MAX];
    longint busy_sum;

    task automatic limit_monitor();
      forever begin
        @(posedge die_vif[0].clk);
        limit_now++;
        foreach (link_vif[k]) begin
          int src;
          int dst;
          src = k / (n - 1);
          dst = (src + 1 + k % (n - 1)) % n;
          if (link_vif[k].up === 1'b1 && link_vif[k].tx_ready === 1'b1 && link_vif[k].tx_valid === 1'b1) begin
            limit_flit(src, dst, link_vif[k].tx_flit, 0);
          end
          if (link_vif[k].up === 1'b1 && link_vif[k].rx_valid === 1'b1) limit_flit(src, dst, link_vif[k].rx_flit, 1);
        end
        // answers of a cycle close their requests before new ones open
        for (int s = 0; s < n; s++) begin
          if (die_vif[s].rst_status !== 1'b0) continue;
          for (int l = 0; l < n - 1; l++) begin
            if (die_vif[s].tx_valid[CH_REQ][l] === 1'b1) limit_die_in(s, CH_REQ, die_vif[s].tx_msg[CH_REQ][l]);
            if (die_vif[s].tx_valid[CH_RSP][l] === 1'b1) limit_die_in(s, CH_RSP, die_vif[s].tx_msg[CH_RSP][l]);
          end
          for (int l = 0; l < n - 1; l++) begin
            if (die_vif[s].rx_valid[CH_REQ][l] === 1'b1) limit_die_out(s, CH_REQ, die_vif[s].rx_msg[CH_REQ][l]);
            if (die_vif[s].rx_valid[CH_RSP][l] === 1'b1) limit_die_out(s, CH_RSP, die_vif[s].rx_msg[CH_RSP][l]);
          end
        end
        if (share_window) begin
          window_cycles++;
          busy_sum += entries_busy[share_home];
          for (int s = 0; s < n; s++) begin
            if (share_requester >= 0 ? retried_open[share_requester][s] > 0 :
                arrived_count[share_home][s] > issued_count[share_home][s]) begin
              asking_cycles[s]++;
            end
          end
        end
      end
    endtask

    function void limit_flit(int src, int dst, acb_flit_t flit, bit arrived);
      for (int i = 0; i < HDR_SLOTS; i++) begin
        if (flit.hdr.hdr_valid[i]) limit_link(src, dst, flit.hdr.hdr_msg[i], arrived);
      end
      if (flit.hdr.kind == FLIT_MSG) begin
        for (int i = 0; i < BODY_SLOTS; i++) begin
          if (flit.hdr.body_valid[i]) limit_link(src, dst, flit.body[MSG_W*i +: MSG_W], arrived);
        end
      end
    endfunction

    function void limit_link(int src, int dst, acb_msg_t m, bit arrived);
      longint la;
      la = longint'(m.addr);
      if (!is_request(m.opcode)) begin
        if (!arrived && m.opcode == OP_WR_GO && !wr_go_sent.exists(la)) wr_go_sent[la] = limit_now;
        if (arrived && m.opcode == OP_ACK && entry_busy.exists(dst * 4096 + int'(m.txn))) begin
          entry_busy.delete(dst * 4096 + int'(m.txn));
          entries_busy[dst]--;
        end
        return;
      end
      if (!arrived) begin
        if (link_sent.exists(la)) return;
        link_sent[la] = limit_now;
        if (retry_at.exists(la)) retried_open[src][dst]--;
        if (share_window && src == share_requester) window_sends[dst]++;
        return;
      end
      if (home_arrival.exists(la)) return;
      home_arrival[la] = limit_now;
      arrived_count[dst][src]++;
    endfunction

    // die to bridge: CD requests at the requester and HN answers at the home
    function void limit_die_in(int s, int ch, acb_msg_t m);
      acb_txn_t txn;
      int key;
      longint la;
      txn = acb_txn_t'(m.txn);
      la = longint'(m.addr);
      if (ch == CH_REQ) begin
        if (!die_arrival.exists(la)) die_arrival[la] = limit_now;
        return;
      end
      if (!(m.opcode inside {OP_GRANT, OP_COMP}) || txn.unit != UNIT_HT) return;
      key = s * 4096 + int'(m.txn);
      if (!hn_open.exists(key)) return;
      if (limit_owner.exists(la)) hn_open_count[s][limit_owner[la]][txn.slice]--;
      hn_open.delete(key);
    endfunction

    // bridge to die: requests to the HN at the home, retries and credit grants at the requester
    function void limit_die_out(int s, int ch, acb_msg_t m);
      acb_txn_t txn;
      int key;
      int owner;
      longint la;
      txn = acb_txn_t'(m.txn);
      la = longint'(m.addr);
      if (ch == CH_RSP) begin
        if (m.opcode == OP_RETRY && !retry_at.exists(la)) begin
          retry_at[la] = limit_now;
          retried_open[s][int'(m.dst_socket)]++;
        end
        if (m.opcode == OP_CREDIT_GRANT && !m.ordered) die_grants[s].push_back(m);
        return;
      end
      if (txn.unit != UNIT_HT) return;
      key = s * 4096 + int'(m.txn);
      hn_requests++;
      if (hn_open.exists(key)) begin
        env.sb.fail($sformatf("s%0d: home entry %h sent %s of %h to the HN with its request for %h still open", s,
                              m.txn, m.opcode.name(), la, hn_open[key]));
      end
      hn_open[key] = la;
      if (!limit_owner.exists(la)) return;
      owner = limit_owner[la];
      if (!hn_issued.exists(la)) hn_issued[la] = limit_now;
      if (m.opcode == OP_RD_SHARED && txn.slice == 0) begin
        entry_busy[key] = 1;
        entries_busy[s]++;
      end
      issued_count[s][owner]++;
      if (share_window && s == share_home) window_issues[owner]++;
      hn_open_count[s][owner][txn.slice]++;
      if (hn_open_count[s][owner][txn.slice] > hn_open_most) hn_open_most = hn_open_count[s][owner][txn.slice];
      if (hn_open_count[s][owner][txn.slice] > limit_cap[s][owner]) begin
        env.sb.fail($sformatf("s%0d: %0d requests of s%0d in slice %0d open at the HN, above its cap of %0d entries", s,
                              hn_open_count[s][owner][txn.slice], owner, txn.slice, limit_cap[s][owner]));
      end
    endfunction

    // Bits 36:35 name the reader so that the home can tell whose line it serves, and the
    // set and bank bits change with the index.
    function longint limit_line(int home, int reader, int slice, int index);
      longint la;
      int lows;
      lows = (16 - home + n - 1) / n;
      la = (longint'(1) << 38) | (longint'(reader) << 35) | (longint'(index / 128) << 13) |
           (longint'(index % 128) << 4) | longint'(home + n * (index % lows));
      la ^= longint'(slice_of(la[LINE_ADDR_W-1:0]) ^ SLICE_W'(slice)) << 11;
      limit_owner[la] = reader;
      return la;
    endfunction

    // device lines of one home in one slice, 128 lines of the home's first pages per writer
    function longint limit_device_line(int home, int writer, int slice, int index);
      longint la;
      int found;
      found = 0;
      la = ((64'h0300_0000 + 64'h100 * home) << 6) + 128 * writer + 127;
      forever begin
        if (slice_of(la[LINE_ADDR_W-1:0]) == SLICE_W'(slice)) begin
          if (found == index) break;
          found++;
        end
        la--;
      end
      limit_owner[la] = writer;
      return la;
    endfunction

    task automatic ht_quota(int home, int socket, int floor, int cap);
      env.apb_write(home, REG_HT_QUOTA + 8 * peer_index(home, socket), quota_value(floor, cap));
      limit_cap[home][socket] = cap;
    endtask

    task automatic rt_quota(int socket, int home, int floor, int cap);
      env.apb_write(socket, REG_RT_QUOTA + 8 * peer_index(socket, home), quota_value(floor, cap));
    endtask

    // The floors of the other homes are taken out of the requester's pool, so that one home
    // can reach a cap above its default share.
    task automatic rt_open(int socket, int home, int cap);
      for (int p = 0; p < n - 1; p++) begin
        if (peer(socket, p) == home) continue;
        env.apb_write(socket, REG_RT_QUOTA + 8 * p, quota_value(0, quota_cap(cfg.rt_depth)));
      end
      rt_quota(socket, home, quota_floor(cfg.rt_depth), cap);
    endtask

    // the same for the home entries of one peer
    task automatic ht_open(int home, int socket, int cap);
      for (int p = 0; p < n - 1; p++) begin
        if (peer(home, p) == socket) continue;
        env.apb_write(home, REG_HT_QUOTA + 8 * p, quota_value(0, quota_cap(cfg.ht_depth)));
      end
      ht_quota(home, socket, quota_floor(cfg.ht_depth), cap);
    endtask

    task automatic read_counter(int s, int base, int other, output int value);
      logic [31:0] data;
      env.apb_read(s, base + 4 * peer_index(s, other), data);
      value = int'(data);
    endtask

    int limit_done;

    task automatic start_op(int s, int kind, longint la, int agent);
      fork
        automatic int socket = s;
        automatic int op_kind = kind;
        automatic longint op_line = la;
        automatic int op_agent = agent;
        begin
          op(socket, op_kind, op_line, op_agent);
          limit_done++;
        end
      join_none
    endtask

    task automatic wait_done(int count, int limit, string step);
      for (int c = 0; c < limit && limit_done < count; c++) env.wait_cycles(1);
      if (limit_done < count) env.sb.fail($sformatf("%s: %0d of %0d operations done after %0d cycles", step, limit_done,
                                                    count, limit));
      wait (limit_done >= count);
    endtask

    function int caught(acb_hold list[$]);
      int count;
      count = 0;
      foreach (list[i]) count += list[i].caught;
      return count;
    endfunction

    function acb_hold hold_hn(int home, acb_opcode_e opcode, longint la);
      return env.die[home].port.hold(CH_REQ, opcode, la, 0, 1);
    endfunction

    // the oldest caught request goes on to the HN
    task automatic release_one(int home, ref acb_hold list[$]);
      foreach (list[k]) begin
        if (!list[k].caught) continue;
        env.die[home].port.release_hold(list[k]);
        list.delete(k);
        break;
      end
    endtask

    task automatic expect_held(acb_hold list[$], int held, int done, string step);
      env.wait_cycles(400);
      if (caught(list) != held || limit_done != done) begin
        env.sb.fail($sformatf("%s: %0d requests at the HN and %0d done, expected %0d and %0d", step, caught(list),
                              limit_done, held, done));
      end
    endtask

    // an entry granted at once takes no longer than the same request on an idle bridge
    localparam int AT_ONCE_SLACK = 8;

    function void check_at_once(string what, longint la, longint start[longint], longint stop[longint], int idle);
      if (!start.exists(la) || !stop.exists(la)) begin
        env.sb.fail($sformatf("%s: %h never got its entry", what, la));
        return;
      end
      if (stop[la] - start[la] > idle + AT_ONCE_SLACK) begin
        env.sb.fail($sformatf("%s: %h took %0d cycles to get its entry, %0d on an idle bridge", what, la,
                              stop[la] - start[la], idle));
      end
    endfunction

    function int latency(longint la, longint start[longint], longint stop[longint]);
      if (!start.exists(la) || !stop.exists(la)) begin
        env.sb.fail($sformatf("idle request %h was not seen at both ports", la));
        return 0;
      end
      return int'(stop[la] - start[la]);
    endfunction

    // Peer a at its cap of three entries gets no more while peer b, below its floor, gets one
    // at once. The requests of a above the cap wait at the home and are not retried.
    task automatic ht_cap();
      int home;
      int a;
      int b;
      int idle;
      int requests_start;
      int requests_end;
      longint first;
      longint late;
      longint lines[$];
      acb_hold holds[$];
      home = 0;
      a = peer(home, 0);
      b = peer(home, 1);
      ht_quota(home, a, 1, 3);
      ht_quota(home, b, 2, 4);

      first = limit_line(home, b, 0, 0);
      op(b, OP_LOAD, first, 2);
      idle = latency(first, home_arrival, hn_issued);
      $display("[test] ht_cap: %0d cycles from arrival to the HN on an idle bridge", idle);

      // six reads of a, every one kept at the HN
      read_counter(home, REG_REQUESTS, a, requests_start);
      for (int k = 0; k < 6; k++) begin
        lines.push_back(limit_line(home, a, 0, 1 + k));
        holds.push_back(hold_hn(home, OP_RD_SHARED, lines[k]));
      end
      limit_done = 0;
      foreach (lines[k]) start_op(a, OP_LOAD, lines[k], 2 + k);
      env.wait_cycles(400);
      foreach (lines[k]) begin
        if (!home_arrival.exists(lines[k])) begin
          env.sb.fail($sformatf("read %h of s%0d never reached the home", lines[k], a));
        end
        if (retry_at.exists(lines[k])) env.sb.fail($sformatf("read %h of s%0d was retried", lines[k], a));
      end
      if (caught(holds) != 3) env.sb.fail($sformatf("%0d reads of s%0d at the HN, its cap is 3", caught(holds), a));
      read_counter(home, REG_REQUESTS, a, requests_end);
      if (requests_end - requests_start != 3) begin
        env.sb.fail($sformatf("REQUESTS_%0d counted %0d with the peer at its cap of 3", peer_index(home, a),
                              requests_end - requests_start));
      end

      // b below its floor
      late = limit_line(home, b, 0, 1);
      op(b, OP_LOAD, late, 3);
      check_at_once("peer below its floor beside a peer at its cap", late, home_arrival, hn_issued, idle);
      if (caught(holds) != 3) begin
        env.sb.fail($sformatf("%0d reads of s%0d at the HN after a read of s%0d", caught(holds), a, b));
      end

      // entries freed one at a time, with the cap lowered to two and raised again
      release_one(home, holds);
      expect_held(holds, 3, 1, "one entry freed at the cap");
      ht_quota(home, a, 1, 2);
      release_one(home, holds);
      expect_held(holds, 2, 2, "use at the lowered cap");
      release_one(home, holds);
      expect_held(holds, 2, 3, "use below the lowered cap");
      ht_quota(home, a, 1, 3);
      expect_held(holds, 3, 3, "cap raised again");
      foreach (holds[k]) env.die[home].port.release_hold(holds[k]);
      wait_done(6, 4000, "reads above the cap");

      // a's reads took their entries in link order
      foreach (lines[i]) begin
        foreach (lines[j]) begin
          if (home_arrival[lines[i]] < home_arrival[lines[j]] && hn_issued[lines[i]] > hn_issued[lines[j]]) begin
            env.sb.fail($sformatf("read %h of s%0d reached the HN ahead of %h, which arrived before it", lines[j], a,
                                  lines[i]));
          end
        end
      end
      read_counter(home, REG_REQUESTS, a, requests_end);
      if (requests_end - requests_start != 6) begin
        env.sb.fail($sformatf("REQUESTS_%0d counted %0d of 6 reads", peer_index(home, a),
                              requests_end - requests_start));
      end
    endtask

    // Peer a holds the whole shared pool. Peers b and c still get their floors at once, and a
    // request of b above its floor waits until a frees an entry.
    task automatic ht_floor();
      int home;
      int a;
      int b;
      int c;
      int pool;
      int idle;
      longint first;
      longint above;
      longint lines[$];
      longint floors[$];
      acb_hold holds[$];
      acb_hold floor_holds[$];
      acb_hold above_hold;
      home = 0;
      a = peer(home, 0);
      b = peer(home, 1);
      c = n > 3 ? peer(home, 2) : -1;
      pool = cfg.ht_depth / NUM_SLICES - 2 * (n - 2);
      ht_quota(home, b, 2, 4);
      if (c >= 0) ht_quota(home, c, 2, 4);
      ht_quota(home, a, 0, pool);
      rt_open(a, home, cfg.rt_depth / NUM_SLICES);

      first = limit_line(home, b, 0, 0);
      op(b, OP_LOAD, first, 2);
      idle = latency(first, home_arrival, hn_issued);
      $display("[test] ht_floor: %0d cycles from arrival to the HN on an idle bridge, pool of %0d entries", idle, pool);

      // a takes the pool
      for (int k = 0; k < pool; k++) begin
        lines.push_back(limit_line(home, a, 0, 1 + k));
        holds.push_back(hold_hn(home, OP_RD_SHARED, lines[k]));
      end
      limit_done = 0;
      foreach (lines[k]) start_op(a, OP_LOAD, lines[k], 1 + k % 40);
      for (int t = 0; t < 2000 && caught(holds) < pool; t++) env.wait_cycles(1);
      if (caught(holds) != pool) env.sb.fail($sformatf("s%0d holds %0d entries, expected the pool of %0d", a,
                                                       caught(holds), pool));
      env.wait_cycles(50);

      // b and c at their floors
      for (int k = 0; k < 2; k++) begin
        floors.push_back(limit_line(home, b, 0, 1 + k));
        floor_holds.push_back(hold_hn(home, OP_RD_SHARED, floors[$]));
        if (c >= 0) begin
          floors.push_back(limit_line(home, c, 0, 1 + k));
          floor_holds.push_back(hold_hn(home, OP_RD_SHARED, floors[$]));
        end
      end
      foreach (floors[k]) start_op(limit_owner[floors[k]], OP_LOAD, floors[k], 50 + k);
      env.wait_cycles(300);
      foreach (floors[k]) check_at_once("peer within its floor with the pool taken", floors[k], home_arrival, hn_issued,
                                        idle);

      // b above its floor waits for the pool
      above = limit_line(home, b, 0, 3);
      above_hold = hold_hn(home, OP_RD_SHARED, above);
      start_op(b, OP_LOAD, above, 58);
      env.wait_cycles(300);
      if (!home_arrival.exists(above)) env.sb.fail($sformatf("read %h above the floor never reached the home", above));
      if (above_hold.caught) env.sb.fail("a request above the floor got an entry while the pool was taken");
      env.die[home].port.release_hold(holds.pop_front());
      for (int t = 0; t < 400 && !above_hold.caught; t++) env.wait_cycles(1);
      if (!above_hold.caught) env.sb.fail("a request above the floor got no entry after the pool freed one");

      foreach (holds[k]) env.die[home].port.release_hold(holds[k]);
      foreach (floor_holds[k]) env.die[home].port.release_hold(floor_holds[k]);
      env.die[home].port.release_hold(above_hold);
      wait_done(pool + floors.size() + 1, 6000, "reads of the pool and the floors");
    endtask

    // Home h1 holds the whole shared pool of the requester's entries. Homes h2 and h3 still get
    // their floors at once, and a request to h2 above its floor is retried until h1 frees an entry.
    task automatic rt_floor();
      int r;
      int h1;
      int h2;
      int h3;
      int pool;
      int idle;
      longint first;
      longint above;
      longint lines[$];
      longint floors[$];
      acb_hold holds[$];
      acb_hold floor_holds[$];
      acb_msg_t grants[$];
      int granted;
      r = 0;
      h1 = peer(r, 0);
      h2 = peer(r, 1);
      h3 = n > 3 ? peer(r, 2) : -1;
      pool = cfg.rt_depth / NUM_SLICES - 2 * (n - 2);
      rt_quota(r, h2, 2, 4);
      if (h3 >= 0) rt_quota(r, h3, 2, 4);
      rt_quota(r, h1, 0, pool);
      ht_open(h1, r, cfg.ht_depth / NUM_SLICES);

      first = limit_line(h2, r, 0, 0);
      op(r, OP_LOAD, first, 2);
      idle = latency(first, die_arrival, link_sent);
      $display("[test] rt_floor: %0d cycles from the die to the link on an idle bridge, pool of %0d entries", idle,
               pool);

      // h1 takes the pool
      for (int k = 0; k < pool; k++) begin
        lines.push_back(limit_line(h1, r, 0, 1 + k));
        holds.push_back(hold_hn(h1, OP_RD_SHARED, lines[k]));
      end
      limit_done = 0;
      foreach (lines[k]) start_op(r, OP_LOAD, lines[k], 1 + k % 40);
      for (int t = 0; t < 2000 && caught(holds) < pool; t++) env.wait_cycles(1);
      foreach (lines[k]) begin
        if (retry_at.exists(lines[k])) env.sb.fail($sformatf("read %h to home %0d retried within the pool", lines[k], h1));
      end
      if (caught(holds) != pool) env.sb.fail($sformatf("%0d reads to home %0d at its HN, expected the pool of %0d",
                                                       caught(holds), h1, pool));
      env.wait_cycles(50);

      // h2 and h3 at their floors
      for (int k = 0; k < 2; k++) begin
        floors.push_back(limit_line(h2, r, 0, 1 + k));
        floor_holds.push_back(hold_hn(h2, OP_RD_SHARED, floors[$]));
        if (h3 >= 0) begin
          floors.push_back(limit_line(h3, r, 0, 1 + k));
          floor_holds.push_back(hold_hn(h3, OP_RD_SHARED, floors[$]));
        end
      end
      foreach (floors[k]) start_op(r, OP_LOAD, floors[k], 50 + k);
      env.wait_cycles(300);
      foreach (floors[k]) begin
        if (retry_at.exists(floors[k])) env.sb.fail($sformatf("read %h within its home's floor was retried", floors[k]));
        check_at_once("home within its floor with the pool taken", floors[k], die_arrival, link_sent, idle);
      end

      // h2 above its floor is retried until the pool frees an entry
      above = limit_line(h2, r, 0, 3);
      start_op(r, OP_LOAD, above, 58);
      env.wait_cycles(300);
      if (!retry_at.exists(above) || link_sent.exists(above)) begin
        env.sb.fail("a request above its home's floor was accepted while the pool was taken");
      end
      grants = die_grants[r];
      granted = grants.size();
      if (granted != 0) env.sb.fail($sformatf("%0d CREDIT_GRANTs while the pool was taken", granted));
      env.die[h1].port.release_hold(holds.pop_front());
      for (int t = 0; t < 600 && !link_sent.exists(above); t++) env.wait_cycles(1);
      grants = die_grants[r];
      if (!link_sent.exists(above) || grants.size() != 1 || int'(grants[0].dst_socket) != h2 ||
          int'(grants[0].agent) != 58) begin
        env.sb.fail($sformatf("after the pool freed an entry: %0d CREDIT_GRANTs, the retried read %s", grants.size(),
                              link_sent.exists(above) ? "sent" : "not sent"));
      end

      foreach (holds[k]) env.die[h1].port.release_hold(holds[k]);
      foreach (floor_holds[k]) env.die[route_home(floors[k])].port.release_hold(floor_holds[k]);
      wait_done(pool + floors.size() + 1, 6000, "reads of the pool and the floors");
    endtask

    // Requester entries toward home h1 stop at its cap of three, and the requests above it are
    // retried and then granted in arrival order. Homes h2 and h3 keep their floors.
    task automatic rt_cap();
      int r;
      int h1;
      int h2;
      int h3;
      int idle;
      int retries;
      longint first;
      longint lines[$];
      longint others[$];
      acb_hold holds[$];
      acb_msg_t grants[$];
      int order[$];
      r = 0;
      h1 = peer(r, 0);
      h2 = peer(r, 1);
      h3 = n > 3 ? peer(r, 2) : -1;
      rt_quota(r, h1, 1, 3);
      rt_quota(r, h2, 2, 4);

      first = limit_line(h2, r, 0, 0);
      op(r, OP_LOAD, first, 2);
      idle = latency(first, die_arrival, link_sent);
      $display("[test] rt_cap: %0d cycles from the die to the link on an idle bridge", idle);

      // five reads to h1 in a known order, the first three kept at its HN
      for (int k = 0; k < 6; k++) lines.push_back(limit_line(h1, r, 0, 1 + k));
      for (int k = 0; k < 3; k++) holds.push_back(hold_hn(h1, OP_RD_SHARED, lines[k]));
      limit_done = 0;
      for (int k = 0; k < 5; k++) begin
        start_op(r, OP_LOAD, lines[k], 2 + k);
        env.wait_cycles(8);
      end
      env.wait_cycles(300);
      for (int k = 0; k < 5; k++) begin
        if (k < 3 && (!link_sent.exists(lines[k]) || retry_at.exists(lines[k]))) begin
          env.sb.fail($sformatf("read %0d of %h to home %0d was not accepted within the cap", k, lines[k], h1));
        end
        if (k >= 3 && (link_sent.exists(lines[k]) || !retry_at.exists(lines[k]))) begin
          env.sb.fail($sformatf("read %0d of %h to home %0d was not retried above the cap", k, lines[k], h1));
        end
      end

      // the other homes at their floors
      for (int k = 0; k < 2; k++) others.push_back(limit_line(h2, r, 0, 1 + k));
      if (h3 >= 0) others.push_back(limit_line(h3, r, 0, 0));
      foreach (others[k]) start_op(r, OP_LOAD, others[k], 20 + k);
      wait_done(others.size(), 2000, "reads to the other homes");
      foreach (others[k]) begin
        if (retry_at.exists(others[k])) begin
          env.sb.fail($sformatf("read %h within its home's floor was retried", others[k]));
        end
        check_at_once("request within its home's floor beside a capped home", others[k], die_arrival, link_sent, idle);
      end

      // a new request for h1 is retried behind the waiting ones
      start_op(r, OP_LOAD, lines[5], 7);
      env.wait_cycles(100);
      if (!retry_at.exists(lines[5])) begin
        env.sb.fail("a new request was accepted while retried requests of its home waited");
      end
      grants = die_grants[r];
      foreach (grants[i]) if (int'(grants[i].dst_socket) == h1) env.sb.fail("CREDIT_GRANT for a home at its cap");
      read_counter(r, REG_RETRIES, h1, retries);
      if (retries != 3) env.sb.fail($sformatf("RETRIES_%0d counted %0d of 3 retries", peer_index(r, h1), retries));

      // entries freed one at a time, grants in arrival order
      foreach (holds[k]) begin
        env.die[h1].port.release_hold(holds[k]);
        env.wait_cycles(200);
      end
      wait_done(others.size() + 6, 4000, "reads above the cap");
      grants = die_grants[r];
      foreach (grants[i]) if (int'(grants[i].dst_socket) == h1) order.push_back(int'(grants[i].agent));
      if (order.size() != 3 || order[0] != 5 || order[1] != 6 || order[2] != 7) begin
        env.sb.fail($sformatf("CREDIT_GRANTs for home %0d went to agents %p, expected 5, 6 and 7 in that order", h1,
                              order));
      end
    endtask

    // allocations of one window, within one round of w_p / sum(w) at each end
    function void check_shares(string what, int weight[SOCKETS_MAX], int classes[$], int counts[SOCKETS_MAX]);
      int total;
      int sum;
      total = 0;
      sum = 0;
      foreach (classes[i]) begin
        total += counts[classes[i]];
        sum += weight[classes[i]];
      end
      if (total == 0) begin
        env.sb.fail($sformatf("%s: nothing allocated in the window", what));
        return;
      end
      foreach (classes[i]) begin
        int s;
        real expected;
        s = classes[i];
        expected = real'(total) * weight[s] / sum;
        $display("FIGURE %s s%0d weight %0d took %0d of %0d (expected %0.1f)", what, s, weight[s], counts[s], total,
                 expected);
        if (real'(counts[s]) < expected - 2.0 * weight[s] || real'(counts[s]) > expected + 2.0 * weight[s]) begin
          env.sb.fail($sformatf("%s: s%0d with weight %0d took %0d of %0d, expected %0.1f within %0d", what, s,
                                weight[s], counts[s], total, expected, 2 * weight[s]));
        end
      end
    endfunction

    // every reader keeps a number of reads open toward one slice of the home
    bit readers_on;
    int readers_live;

    int reader_next[SOCKETS_MAX];
    bit reader_stop[SOCKETS_MAX];

    task automatic reader(int s, int home, int open);
      for (int k = 0; k < open; k++) begin
        readers_live++;
        fork
          automatic int agent = 1 + k;
          automatic int socket = s;
          automatic int target = home;
          begin
            while (readers_on && !reader_stop[socket]) begin
              longint la;
              la = limit_line(target, socket, 0, reader_next[socket]++);
              op(socket, OP_LOAD, la, agent);
            end
            readers_live--;
          end
        join_none
      end
    endtask

    task automatic share_run(int home, int open, int warmup, int window, int classes[$], bit last = 1);
      readers_on = 1;
      share_home = home;
      foreach (classes[i]) reader(classes[i], home, open);
      window_run(warmup, window, classes, last);
    endtask

    task automatic window_run(int warmup, int window, int classes[$], bit last = 1);
      env.wait_cycles(warmup);
      window_cycles = 0;
      busy_sum = 0;
      for (int s = 0; s < SOCKETS_MAX; s++) begin
        asking_cycles[s] = 0;
        window_issues[s] = 0;
        window_sends[s] = 0;
      end
      share_window = 1;
      env.wait_cycles(window);
      share_window = 0;
      if (share_requester < 0) begin
        $display("[test] %s: %0.1f home entries of slice 0 in use at s%0d on average in the window", name,
                 real'(busy_sum) / window_cycles, share_home);
      end
      if (last) begin
        readers_on = 0;
        while (readers_live != 0) env.wait_cycles(8);
      end
      foreach (classes[i]) begin
        int s;
        s = classes[i];
        $display("[test] %s: s%0d asked in %0d of %0d cycles of the window", name, s, asking_cycles[s], window_cycles);
        if (asking_cycles[s] * 10 < window_cycles * 9) begin
          env.sb.fail($sformatf("s%0d asked in only %0d of %0d cycles, so the window does not load the limit", s,
                                asking_cycles[s], window_cycles));
        end
      end
    endtask

    // The peers of one home have no floor and weights 1, 2 and 3. Each keeps more reads open
    // toward one slice than the shared pool holds, and a slow HN keeps the entries busy. The
    // peer of weight 3 then stops, and the other two share the pool.
    task automatic ht_shares();
      int home;
      int open;
      int weight[SOCKETS_MAX];
      int classes[$];
      int stopped;
      home = 0;
      open = 40;
      cfg.hn_latency = 150;
      for (int p = 0; p < n - 1; p++) begin
        int s;
        s = peer(home, p);
        classes.push_back(s);
        weight[s] = p + 1;
        ht_quota(home, s, 0, cfg.ht_depth / NUM_SLICES);
        env.apb_write(home, REG_WEIGHT + 4 * p, weight[s]);
        rt_open(s, home, open + 4);
      end
      share_run(home, open, 500, 600, classes, 0);
      check_shares("home-entry pool", weight, classes, window_issues);

      // the stopped peer's waiting reads take entries for a while yet
      stopped = classes.pop_back();
      reader_stop[stopped] = 1;
      window_run(600, 600, classes);
      if (asking_cycles[stopped] != 0 || window_issues[stopped] != 0) begin
        env.sb.fail($sformatf("s%0d still asked in %0d cycles of the window, so it was not idle", stopped,
                              asking_cycles[stopped]));
      end
      check_shares("home-entry pool with one peer idle", weight, classes, window_issues);
    endtask

    // The requester has no floor toward any home, and the homes have weights 1, 2 and 3 there.
    // Its agents keep more reads open toward one slice of every home than its entries hold, so
    // the reads above the pool are retried and granted by the rounds.
    task automatic rt_shares();
      int r;
      int agents;
      int weight[SOCKETS_MAX];
      int classes[$];
      r = 0;
      agents = 24;
      cfg.hn_latency = 150;
      for (int p = 0; p < n - 1; p++) begin
        int h;
        h = peer(r, p);
        classes.push_back(h);
        weight[h] = p + 1;
        rt_quota(r, h, 0, cfg.rt_depth / NUM_SLICES);
        env.apb_write(r, REG_WEIGHT + 4 * p, weight[h]);
        ht_open(h, r, cfg.ht_depth / NUM_SLICES);
      end
      share_requester = r;
      readers_on = 1;
      foreach (classes[i]) begin
        for (int a = 1; a <= agents; a++) begin
          readers_live++;
          fork
            automatic int agent = a;
            automatic int home = classes[i];
            begin
              while (readers_on) begin
                longint la;
                la = limit_line(home, r, 0, reader_next[home]++);
                op(r, OP_LOAD, la, agent);
              end
              readers_live--;
            end
          join_none
        end
      end
      window_run(600, 1200, classes);
      check_shares("requester-entry pool", weight, classes, window_sends);
    endtask

    // the HN returns request credits in one cycle of every gap
    bit throttle_on;

    task automatic throttle(int gap);
      while (throttle_on) begin
        cfg.hold_rx_req = 1;
        repeat (gap - 1) @(posedge die_vif[0].clk);
        cfg.hold_rx_req = 0;
        @(posedge die_vif[0].clk);
      end
      cfg.hold_rx_req = 0;
    endtask

    // Every peer stays within its floor of home entries, so issue to the HN is what the peers
    // compete for. Weights are 1, 2 and 3, and then 3, 2 and 0 while the reads go on.
    task automatic hn_issue();
      int home;
      int open;
      int floor;
      int weight[SOCKETS_MAX];
      int classes[$];
      home = 0;
      floor = cfg.ht_depth / NUM_SLICES / (n - 1);
      open = floor;
      for (int p = 0; p < n - 1; p++) begin
        int s;
        s = peer(home, p);
        classes.push_back(s);
        weight[s] = p + 1;
        ht_quota(home, s, floor, floor);
        env.apb_write(home, REG_WEIGHT + 4 * p, weight[s]);
      end
      throttle_on = 1;
      fork
        throttle(40);
      join_none
      share_run(home, open, 600, 1200, classes, 0);
      check_shares("issue to the HN", weight, classes, window_issues);

      for (int p = 0; p < n - 1; p++) begin
        int s;
        s = peer(home, p);
        weight[s] = n - 1 - p;
        env.apb_write(home, REG_WEIGHT + 4 * p, p == n - 2 ? 0 : weight[s]);
      end
      window_run(200, 1200, classes);
      throttle_on = 0;
      check_shares("issue to the HN with new weights", weight, classes, window_issues);
    endtask

    function int dat_credits(int src, int dst);
      return env.links[env.link_index(src, dst)].credits[VC_DAT];
    endfunction

    function void check_beats_taken(int src, int dst, string step);
      if (dat_credits(src, dst) != LINK_CREDITS_DAT) begin
        env.sb.fail($sformatf("%s: s%0d holds %0d of %0d data credits toward s%0d, so beats were left unbuffered", step,
                              src, dat_credits(src, dst), LINK_CREDITS_DAT, dst));
      end
    endfunction

    // Home side: writes of a peer at its cap hold their data at the home while a peer within its
    // floor still gets WR_GO at once. Requester side: reads at a home's cap hold their data while
    // the die takes no beat, and a home within its floor still has room for its beats.
    task automatic line_buffers();
      int home;
      int a;
      int b;
      int idle;
      int r;
      int h1;
      int h2;
      int room;
      longint first;
      longint writes[$];
      longint floors[$];
      longint reads[$];
      acb_hold holds[$];
      int sent;
      env.add_device_ranges(8);
      env.configure();
      home = 0;
      a = peer(home, 0);
      b = peer(home, 1);
      ht_quota(home, a, 1, 3);
      ht_quota(home, b, 2, 4);

      first = limit_device_line(home, b, 0, 0);
      op(b, OP_DEV_WRITE, first, 2);
      idle = latency(first, home_arrival, wr_go_sent);
      $display("[test] line_buffers: %0d cycles from arrival to WR_GO on an idle bridge", idle);

      // five writes of a, three taking entries and holding their beats
      for (int k = 0; k < 5; k++) begin
        writes.push_back(limit_device_line(home, a, 0, 1 + k));
        holds.push_back(hold_hn(home, OP_WR_DEVICE, writes[k]));
      end
      limit_done = 0;
      foreach (writes[k]) start_op(a, OP_DEV_WRITE, writes[k], 2 + k);
      env.wait_cycles(400);
      sent = 0;
      foreach (writes[k]) sent += wr_go_sent.exists(writes[k]);
      if (sent != 3 || caught(holds) != 3) begin
        env.sb.fail($sformatf("s%0d at its cap of 3: %0d WR_GOs and %0d writes at the HN", a, sent, caught(holds)));
      end
      check_beats_taken(a, home, "writes at the cap");

      // b within its floor
      for (int k = 0; k < 2; k++) begin
        floors.push_back(limit_device_line(home, b, 0, 1 + k));
        holds.push_back(hold_hn(home, OP_WR_DEVICE, floors[k]));
      end
      foreach (floors[k]) start_op(b, OP_DEV_WRITE, floors[k], 10 + k);
      env.wait_cycles(300);
      foreach (floors[k]) check_at_once("write within its floor beside a peer at its cap", floors[k], home_arrival,
                                        wr_go_sent, idle);
      if (caught(holds) != 5) env.sb.fail($sformatf("%0d writes at the HN, expected 3 of s%0d and 2 of s%0d",
                                                    caught(holds), a, b));
      check_beats_taken(a, home, "writes within the floor");
      check_beats_taken(b, home, "writes within the floor");
      foreach (holds[k]) env.die[home].port.release_hold(holds[k]);
      wait_done(7, 4000, "held writes");
      env.drain();
      foreach (writes[k]) op(home, OP_DEV_READ, writes[k], 3);
      foreach (floors[k]) op(a, OP_DEV_READ, floors[k], 3);

      // requester side: the die stops returning data credits, and reads use up those it gave
      r = 0;
      h1 = peer(r, 0);
      h2 = peer(r, 1);
      env.die[r].port.hold_rx[CH_DAT] = 1;
      room = 0;
      for (int l = 0; l < n - 1; l++) room += env.die[r].port.rx_room[CH_DAT][l];
      limit_done = 0;
      for (int k = 0; k < room / 2; k++) begin
        longint la;
        la = limit_line(h2, r, 1, 100 + k);
        start_op(r, OP_LOAD, la, 2 + k % 16);
      end
      for (int t = 0; t < 3000 && limit_done < room / 2; t++) env.wait_cycles(1);
      room = 0;
      for (int l = 0; l < n - 1; l++) room += env.die[r].port.rx_room[CH_DAT][l];
      if (room != 0) env.sb.fail($sformatf("the bridge still holds %0d data credits of its die", room));

      rt_quota(r, h1, 1, 3);
      rt_quota(r, h2, 2, 4);
      limit_done = 0;
      for (int k = 0; k < 4; k++) begin
        reads.push_back(limit_line(h1, r, 0, 200 + k));
        start_op(r, OP_LOAD, reads[k], 20 + k);
        env.wait_cycles(8);
      end
      env.wait_cycles(400);
      sent = 0;
      foreach (reads[k]) sent += link_sent.exists(reads[k]);
      if (sent != 3 || !retry_at.exists(reads[3])) begin
        env.sb.fail($sformatf("home %0d at its cap of 3: %0d reads sent, the fourth %s", h1, sent,
                              retry_at.exists(reads[3]) ? "retried" : "not retried"));
      end
      check_beats_taken(h1, r, "reads at the cap with the die closed");
      for (int k = 0; k < 2; k++) begin
        reads.push_back(limit_line(h2, r, 0, 200 + k));
        start_op(r, OP_LOAD, reads[$], 30 + k);
      end
      env.wait_cycles(400);
      for (int k = 4; k < 6; k++) begin
        if (!link_sent.exists(reads[k]) || retry_at.exists(reads[k])) begin
          env.sb.fail($sformatf("read %h within its home's floor not sent with the die closed", reads[k]));
        end
      end
      check_beats_taken(h1, r, "reads within the floor with the die closed");
      check_beats_taken(h2, r, "reads within the floor with the die closed");
      if (limit_done != 0) env.sb.fail($sformatf("%0d reads done while the die took no beat", limit_done));
      env.die[r].port.hold_rx[CH_DAT] = 0;
      wait_done(6, 4000, "reads after the die opened");
    endtask
