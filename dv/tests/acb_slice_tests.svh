    task automatic slice_test();
      cfg.silent_drop_pct = 100;
      cfg.cache_lines = 1 << 20;
      fork
        slice_monitor();
      join_none
      case (name)
        "page_slices": page_slices();
        "slice_full": slice_full();
        "grant_slices": grant_slices();
        "rsp_slots": rsp_slots();
        "fence_records": fence_records();
        "ordered_slices": ordered_slices();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

    // die port events of the slice tests
    longint slice_cycle;
    longint slice_retry_at[longint];
    longint slice_grant_at[SOCKETS_MAX][$];
    acb_msg_t slice_grants[SOCKETS_MAX][$];
    bit rt_slice_seen[SOCKETS_MAX][SOCKETS_MAX][NUM_SLICES];
    bit ht_slice_seen[SOCKETS_MAX][NUM_SLICES];

    task automatic slice_monitor();
      forever begin
        @(posedge die_vif[0].clk);
        slice_cycle++;
        for (int s = 0; s < n; s++) begin
          if (die_vif[s].rst_status !== 1'b0) continue;
          for (int l = 0; l < n - 1; l++) begin
            if (die_vif[s].rx_valid[CH_REQ][l] === 1'b1) slice_to_hn(s, die_vif[s].rx_msg[CH_REQ][l]);
            for (int k = 0; k < DIE_RSP_SLOTS; k++) begin
              if (die_vif[s].rx_rsp_valid[l][k] === 1'b1) slice_to_cd(s, die_vif[s].rx_rsp_msg[l][k]);
            end
          end
        end
      end
    endtask

    // a read reaches the HN from a home entry of the slice that owns its line
    function void slice_to_hn(int s, acb_msg_t m);
      acb_txn_t txn;
      int slice;
      if (!(m.opcode inside {OP_RD_SHARED, OP_RD_UNIQUE})) return;
      txn = acb_txn_t'(m.txn);
      slice = int'(slice_of(m.addr));
      if (txn.unit != UNIT_HT || int'(txn.slice) != slice) begin
        env.sb.fail($sformatf("s%0d: %s of %h to the HN from unit %0d slice %0d, expected a home entry of slice %0d", s,
                              m.opcode.name(), m.addr, txn.unit, txn.slice, slice));
      end
      ht_slice_seen[s][slice] = 1;
    endfunction

    // a GRANT names a requester entry of the line's slice, which steers the ACK back to it
    function void slice_to_cd(int s, acb_msg_t m);
      acb_txn_t rtxn;
      longint la;
      int slice;
      int home;
      la = longint'(m.addr);
      case (m.opcode)
        OP_GRANT: begin
          rtxn = acb_txn_t'(m.rtxn);
          slice = int'(slice_of(m.addr));
          home = env.route.home(la);
          if (rtxn.unit != UNIT_RT || int'(rtxn.slice) != slice) begin
            env.sb.fail($sformatf("s%0d: GRANT of %h names unit %0d slice %0d, expected a requester entry of slice %0d",
                                  s, la, rtxn.unit, rtxn.slice, slice));
          end
          if (home >= 0) rt_slice_seen[s][home][slice] = 1;
        end
        OP_RETRY: if (!m.ordered && !slice_retry_at.exists(la)) slice_retry_at[la] = slice_cycle;
        OP_CREDIT_GRANT: begin
          if (!m.ordered) begin
            slice_grants[s].push_back(m);
            slice_grant_at[s].push_back(slice_cycle);
          end
        end
        default: ;
      endcase
    endfunction

    function longint slice_line(int home, int reader, int slice, int index);
      longint la;
      la = limit_line(home, reader, slice, index);
      if (int'(slice_of(la[LINE_ADDR_W-1:0])) != slice) begin
        env.sb.fail($sformatf("line %h is in slice %0d, wanted %0d", la, slice_of(la[LINE_ADDR_W-1:0]), slice));
      end
      return la;
    endfunction

    task automatic start_error(int s, longint la, int agent);
      fork
        automatic int socket = s;
        automatic longint op_line = la;
        automatic int op_agent = agent;
        begin
          env.die[socket].cd.error_request(op_agent, OP_RD_SHARED, op_line);
          limit_done++;
        end
      join_none
    endtask

    // CREDIT_GRANTs of home h at socket s from index first on
    function void grants_of(int s, int h, int first, output acb_msg_t msgs[$], output longint cycles[$]);
      msgs.delete();
      cycles.delete();
      for (int i = first; i < slice_grants[s].size(); i++) begin
        if (int'(slice_grants[s][i].dst_socket) != h) continue;
        msgs.push_back(slice_grants[s][i]);
        cycles.push_back(slice_grant_at[s][i]);
      end
    endfunction

    function bit retried(longint la);
      return slice_retry_at.exists(la);
    endfunction

    // a failed wait is reported and the test goes on, so that its holds are released
    task automatic slice_wait(int count, int limit, string step);
      for (int c = 0; c < limit && limit_done < count; c++) env.wait_cycles(1);
      if (limit_done < count) begin
        env.sb.fail($sformatf("%s: %0d of %0d operations done after %0d cycles", step, limit_done, count, limit));
      end
    endtask

    // one operation on every line at once, from agents that take turns
    task automatic page_ops(int s, longint lines[$], int kind, string step);
      limit_done = 0;
      foreach (lines[i]) start_op(s, kind, lines[i], 2 + i % 16);
      wait_done(lines.size(), 20000, step);
    endtask

    // with a route shift of 6 a page has one home, and its 64 lines fill all four slices
    task automatic page_slices();
      int count[NUM_SLICES];
      for (int s = 0; s < n; s++) env.apb_write(s, 'h010, 6);
      env.route.shift = 6;
      for (int h = 0; h < n; h++) begin
        longint page;
        longint lines[$];
        int reader;
        int writer;
        page = (longint'(5 + h) << 26) | (longint'(3 * h + 1) << 16) | (longint'(h + 2) << 5) | longint'(h);
        lines.delete();
        foreach (count[sl]) count[sl] = 0;
        for (int i = 0; i < 64; i++) begin
          longint la;
          la = (page << 6) | longint'(i);
          if (env.route.home(la) != h) env.sb.fail($sformatf("line %h homed at %0d, wanted %0d", la, env.route.home(la), h));
          count[slice_of(la[LINE_ADDR_W-1:0])]++;
          lines.push_back(la);
        end
        foreach (count[sl]) begin
          if (count[sl] != 64 / NUM_SLICES) env.sb.fail($sformatf("page %h: %0d lines in slice %0d", page, count[sl], sl));
        end
        reader = peer(h, 0);
        writer = peer(h, n > 2 ? 1 : 0);

        page_ops(reader, lines, OP_LOAD, "first reads of the page");
        foreach (lines[i]) expect_state(reader, lines[i], ST_E, "first read of the page");
        if (n > 2) begin
          page_ops(writer, lines, OP_LOAD, "second reads of the page");
          foreach (lines[i]) begin
            expect_state(reader, lines[i], ST_S, "second read of the page");
            expect_state(writer, lines[i], ST_S, "second read of the page");
          end
        end
        page_ops(writer, lines, OP_STORE, "stores to the page");
        foreach (lines[i]) begin
          expect_state(writer, lines[i], ST_M, "store to the page");
          for (int k = 0; k < n - 1; k++) begin
            if (peer(h, k) != writer) expect_state(peer(h, k), lines[i], ST_I, "store to the page");
          end
        end
        page_ops(h, lines, OP_LOAD, "home reads of the page");
        foreach (lines[i]) begin
          expect_state(writer, lines[i], ST_O, "home read of the page");
          expect_state(h, lines[i], ST_S, "home read of the page");
        end

        for (int sl = 0; sl < NUM_SLICES; sl++) begin
          if (!ht_slice_seen[h][sl]) env.sb.fail($sformatf("home %0d: no read of slice %0d reached the HN", h, sl));
          if (!rt_slice_seen[reader][h][sl]) begin
            env.sb.fail($sformatf("s%0d: no GRANT of slice %0d for home %0d", reader, sl, h));
          end
        end
      end
    endtask

    // slice 0 of one home full, its records waiting, and the other slices of that home still open
    task automatic slice_full();
      int r;
      int h;
      longint held[$];
      acb_hold holds[$];
      longint waiting;
      longint late;
      longint others[$];
      acb_msg_t msgs[$];
      longint cycles[$];
      int order[$];
      r = 0;
      h = peer(r, 0);
      rt_quota(r, h, 1, 2);
      env.wait_cycles(20);

      limit_done = 0;
      for (int k = 0; k < 2; k++) begin
        held.push_back(slice_line(h, r, 0, k));
        holds.push_back(hold_hn(h, OP_RD_SHARED, held[k]));
        start_op(r, OP_LOAD, held[k], 2 + k);
        env.wait_cycles(4);
      end
      env.wait_cycles(300);
      if (caught(holds) != 2) env.sb.fail($sformatf("%0d of the reads that fill slice 0 reached the HN", caught(holds)));

      waiting = slice_line(h, r, 0, 2);
      start_op(r, OP_LOAD, waiting, 4);
      env.wait_cycles(300);
      if (!retried(waiting)) env.sb.fail("read above the cap of slice 0 not retried");

      for (int sl = 1; sl < NUM_SLICES; sl++) begin
        others.push_back(slice_line(h, r, sl, 2 + sl));
        start_op(r, OP_LOAD, others[$], 4 + sl);
      end
      if (n > 2) begin
        others.push_back(slice_line(peer(r, 1), r, 0, 8));
        start_op(r, OP_LOAD, others[$], 8);
      end
      slice_wait(others.size(), 3000, "reads of the other slices while slice 0 is full");
      foreach (others[k]) begin
        if (retried(others[k])) begin
          env.sb.fail($sformatf("read of %h in slice %0d of home %0d retried while only slice 0 of home %0d was full",
                                others[k], slice_of(others[k][LINE_ADDR_W-1:0]), env.route.home(others[k]), h));
        end
      end

      late = slice_line(h, r, 0, 9);
      start_op(r, OP_LOAD, late, 10);
      env.wait_cycles(300);
      if (!retried(late)) env.sb.fail("new read of slice 0 not retried while a record of slice 0 waits");
      if (limit_done != others.size()) begin
        env.sb.fail($sformatf("%0d reads done while slice 0 is held, expected %0d", limit_done, others.size()));
      end

      foreach (holds[k]) env.die[h].port.release_hold(holds[k]);
      wait_done(others.size() + 4, 4000, "reads of slice 0 after its entries freed");

      // slice 0's records in arrival order
      grants_of(r, h, 0, msgs, cycles);
      order.delete();
      foreach (msgs[k]) begin
        acb_txn_t txn;
        txn = acb_txn_t'(msgs[k].txn);
        if (txn.slice == 0) order.push_back(int'(msgs[k].agent));
      end
      if (order.size() != 2 || order[0] != 4 || order[1] != 10) begin
        env.sb.fail($sformatf("CREDIT_GRANTs of slice 0 of home %0d to agents %p, expected 4 and then 10", h, order));
      end
    endtask

    // one record in each slice of a home, all granted in the cycle the cap is raised
    task automatic grant_slices();
      int r;
      int h;
      longint held[NUM_SLICES];
      longint waiting[NUM_SLICES];
      acb_hold holds[$];
      acb_msg_t msgs[$];
      longint cycles[$];
      bit slice_granted[NUM_SLICES];
      int first;
      r = 0;
      h = peer(r, 0);
      rt_quota(r, h, 1, 1);
      env.wait_cycles(20);

      limit_done = 0;
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        held[sl] = slice_line(h, r, sl, sl);
        holds.push_back(hold_hn(h, OP_RD_SHARED, held[sl]));
        start_op(r, OP_LOAD, held[sl], 2 + sl);
      end
      env.wait_cycles(300);
      if (caught(holds) != NUM_SLICES) begin
        env.sb.fail($sformatf("%0d of the reads that fill the slices reached the HN", caught(holds)));
      end
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        waiting[sl] = slice_line(h, r, sl, NUM_SLICES + sl);
        start_op(r, OP_LOAD, waiting[sl], 2 + NUM_SLICES + sl);
      end
      env.wait_cycles(300);
      first = slice_grants[r].size();
      foreach (waiting[sl]) begin
        if (!retried(waiting[sl])) env.sb.fail($sformatf("read of slice %0d above its cap not retried", sl));
      end

      rt_quota(r, h, 1, 2);
      slice_wait(NUM_SLICES, 3000, "retried reads after the cap was raised");
      grants_of(r, h, first, msgs, cycles);
      foreach (slice_granted[sl]) slice_granted[sl] = 0;
      foreach (msgs[k]) begin
        acb_txn_t txn;
        txn = acb_txn_t'(msgs[k].txn);
        if (slice_granted[txn.slice]) env.sb.fail($sformatf("two CREDIT_GRANTs for slice %0d", txn.slice));
        slice_granted[txn.slice] = 1;
        if (int'(msgs[k].agent) != 2 + NUM_SLICES + int'(txn.slice)) begin
          env.sb.fail($sformatf("CREDIT_GRANT of slice %0d to agent %0d, expected %0d", txn.slice, msgs[k].agent,
                                2 + NUM_SLICES + txn.slice));
        end
        $display("[test] CREDIT_GRANT of slice %0d to agent %0d in cycle %0d", txn.slice, msgs[k].agent, cycles[k]);
      end
      if (msgs.size() != NUM_SLICES) begin
        env.sb.fail($sformatf("%0d CREDIT_GRANTs of home %0d after the cap was raised, expected %0d", msgs.size(), h,
                              NUM_SLICES));
      end else if (cycles[NUM_SLICES-1] != cycles[0]) begin
        env.sb.fail($sformatf("CREDIT_GRANTs of the four slices spread over cycles %0d to %0d", cycles[0],
                              cycles[NUM_SLICES-1]));
      end

      foreach (holds[k]) env.die[h].port.release_hold(holds[k]);
      wait_done(2 * NUM_SLICES, 4000, "held reads after release");
    endtask

    // The die keeps its response credits for a while, so responses pile up in the bridge and
    // the two credits a lane then gets back in a cycle can carry a pair.
    task automatic hold_rsp_credits(int cycles);
      foreach (env.die[s]) env.die[s].port.hold_rx[CH_RSP] = 1;
      env.wait_cycles(cycles);
      foreach (env.die[s]) env.die[s].port.hold_rx[CH_RSP] = 0;
    endtask

    // responses toward the bridge packed two to a lane, and a bridge kept short of response credits
    task automatic rsp_slots();
      int pending;
      limit_done = 0;
      fork
        hold_rsp_credits(300);
      join_none
      for (int s = 0; s < n; s++) begin
        for (int i = 0; i < 48; i++) begin
          int h;
          h = peer(s, i % (n - 1));
          start_op(s, i % 3 == 0 ? OP_STORE : OP_LOAD, slice_line(h, s, i % NUM_SLICES, 16 + i), 2 + i % 24);
        end
      end
      wait_done(48 * n, 20000, "reads and stores of every socket");
      fork
        hold_rsp_credits(300);
      join_none

      // the lines change hands, so snoops and their answers fill the response lanes as well, and
      // lines of the storing socket's own home go through its HN
      limit_done = 0;
      pending = 0;
      for (int s = 0; s < n; s++) begin
        int other;
        other = (s + 1) % n;
        for (int i = 0; i < 48; i++) begin
          int h;
          h = peer(other, i % (n - 1));
          start_op(s, OP_STORE, slice_line(h, other, i % NUM_SLICES, 16 + i), 2 + i % 24);
          pending++;
        end
      end
      wait_done(pending, 20000, "stores to lines of the next socket");
      env.drain();

      for (int s = 0; s < n; s++) begin
        acb_die_port port;
        port = env.die[s].port;
        $display("[test] s%0d: %0d lanes with both response slots toward the bridge, %0d toward the die, %0d returns of two credits",
                 s, port.rsp_pairs_sent, port.rsp_pairs_received, port.rsp_credit_pairs);
        if (port.rsp_pairs_sent == 0) env.sb.fail($sformatf("s%0d: the die never used both slots of a lane", s));
        if (port.rsp_pairs_received == 0) env.sb.fail($sformatf("s%0d: the bridge never used both slots of a lane", s));
        for (int l = 0; l < n - 1; l++) begin
          if (port.tx_credit[CH_RSP][l] != ODP_CREDITS_RSP) begin
            env.sb.fail($sformatf("s%0d lane %0d: %0d response credits back after the drain, expected %0d", s, l,
                                  port.tx_credit[CH_RSP][l], ODP_CREDITS_RSP));
          end
          if (port.rx_room[CH_RSP][l] + port.rx_owed[CH_RSP][l] != cfg.die_credits) begin
            env.sb.fail($sformatf("s%0d lane %0d: the bridge holds %0d response credits after the drain", s, l,
                                  cfg.die_credits - port.rx_owed[CH_RSP][l]));
          end
        end
      end
    endtask

    // a fenced home with four retried requesters in each slice: every one granted and ended
    task automatic fence_records();
      int r;
      int h;
      longint held[NUM_SLICES];
      longint waiting[$];
      acb_hold holds[$];
      acb_msg_t msgs[$];
      longint cycles[$];
      bit agent_granted[int];
      int first;
      r = 0;
      h = peer(r, 0);
      rt_quota(r, h, 1, 1);
      env.wait_cycles(20);

      limit_done = 0;
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        held[sl] = slice_line(h, r, sl, sl);
        holds.push_back(hold_hn(h, OP_RD_SHARED, held[sl]));
        start_error(r, held[sl], 2 + sl);
      end
      env.wait_cycles(300);
      if (caught(holds) != NUM_SLICES) begin
        env.sb.fail($sformatf("%0d of the reads that fill the slices reached the HN", caught(holds)));
      end
      for (int k = 0; k < 4 * NUM_SLICES; k++) begin
        waiting.push_back(slice_line(h, r, k % NUM_SLICES, NUM_SLICES + k));
        start_error(r, waiting[k], 2 + NUM_SLICES + k);
        env.wait_cycles(2);
      end
      env.wait_cycles(300);
      foreach (waiting[k]) if (!retried(waiting[k])) env.sb.fail($sformatf("read %0d of %h not retried", k, waiting[k]));
      first = slice_grants[r].size();

      env.apb_write(r, 'h038, 32'(1) << peer_index(r, h));
      env.apb_write(h, 'h038, 32'(1) << peer_index(h, r));
      env.sb.cut_pair(r, h);
      foreach (holds[k]) env.die[h].port.release_hold(holds[k]);
      wait_done(5 * NUM_SLICES, 8000, "reads of the fenced home");

      grants_of(r, h, first, msgs, cycles);
      foreach (msgs[k]) begin
        if (agent_granted.exists(int'(msgs[k].agent))) env.sb.fail($sformatf("agent %0d granted twice", msgs[k].agent));
        agent_granted[int'(msgs[k].agent)] = 1;
      end
      if (msgs.size() != waiting.size()) begin
        env.sb.fail($sformatf("%0d CREDIT_GRANTs of the fenced home, expected %0d", msgs.size(), waiting.size()));
      end

      // the other homes still serve
      if (n > 2) op(r, OP_LOAD, slice_line(peer(r, 1), r, 1, 40));
    endtask

    // ordered writes of one source cycle through the slices while the first one's data is kept back
    task automatic ordered_slices();
      int r;
      env.add_device_ranges(8);
      env.configure();
      r = 0;
      for (int k = 0; k < n - 1; k++) begin
        int h;
        bit seen[NUM_SLICES];
        acb_hold first;
        h = peer(r, k);
        foreach (seen[sl]) seen[sl] = 0;
        for (int i = 0; i < 16; i++) begin
          longint la;
          la = ord_line(h, r, k, i);
          seen[slice_of(la[LINE_ADDR_W-1:0])] = 1;
        end
        foreach (seen[sl]) if (!seen[sl]) env.sb.fail($sformatf("no ordered write of home %0d in slice %0d", h, sl));

        first = env.die[r].port.hold(CH_RSP, OP_WR_GO, ord_line(h, r, k, 0), 0, 1);
        for (int i = 0; i < 16; i++) write(r, k, ord_line(h, r, k, i));
        env.wait_cycles(800);
        if (!first.caught) env.sb.fail($sformatf("home %0d: WR_GO of the first ordered write never came", h));
        $display("[test] home %0d: %0d of 16 ordered writes not at the HN while the first one's data is kept", h,
                 env.sb.ord.hn_queue[env.sb.ord.home_key(r, k, h)].size());
        env.die[r].port.release_hold(first);
        wait_source(r, k, 6000, $sformatf("ordered writes to home %0d", h));
      end

      // every source of every socket at once, with fences between
      for (int s = 0; s < n; s++) begin
        for (int k = 0; k < n - 1; k++) begin
          for (int i = 0; i < 24; i++) begin
            write(s, 4 + k, ord_line(peer(s, k), s, 4 + k, i));
            if (i % 8 == 7) fence(s, 4 + k);
          end
        end
      end
      wait_sources(20000);
    endtask
