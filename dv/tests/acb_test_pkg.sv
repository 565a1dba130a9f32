package acb_test_pkg;
  import acb_pkg::*;
  import acb_env_pkg::*;

  // requests seen leaving the die and the first answer of each, kept in an object because the
  // coverage build refuses writes to a task's automatic associative arrays from a forked process
  class acb_request_log;
    int sent_lane[longint];
    int sent_txn[longint];
    longint sent_cycle[longint];
    longint line_of_txn[int];
    int first_answer[longint];
  endclass

  class acb_test;
    string name;
    acb_cfg cfg;
    acb_env env;
    virtual acb_die_if die_vif[];
    virtual acb_link_if link_vif[];
    int n;

    function new(string name, acb_cfg cfg);
      this.name = name;
      this.cfg = cfg;
      n = cfg.num_sockets;
      die_vif = new[n];
      link_vif = new[n * (n - 1)];
    endfunction

    function void attach_die(int socket, virtual acb_die_if vif);
      die_vif[socket] = vif;
    endfunction

    function void attach_link(int index, virtual acb_link_if vif);
      link_vif[index] = vif;
    endfunction

    task run();
      cfg.from_plusargs();
      defaults();
      cfg.stalls_from_plusargs();
      env = new(cfg);
      foreach (die_vif[s]) env.attach_die(s, die_vif[s]);
      foreach (link_vif[k]) env.attach_link(k, link_vif[k]);
      env.build();
      env.test_name = name;
      if (name inside {"device_rw", "ordered", "random_mixed", "errors", "reset_all", "model_case", "one_line",
                     "bridge_fields"}) begin
        env.add_device_ranges(8);
      end
      env.start();
      env.reset_all();
      if (name == "dr10") begin
        dr10_reset_checks();
      end else begin
        env.wait_ready();
      end
      if (name != "dr10") env.configure();
      case (name)
        "read_shared": read_shared();
        "read_unique_forward": read_unique_forward();
        "upgrade": upgrade();
        "device_rw": device_rw();
        "ordered": ordered();
        "writeback": writeback();
        "hn_snoop": hn_snoop();
        "remote_snoop": remote_snoop();
        "sf_evict": sf_evict();
        "sf_evict_wb_cross": sf_evict_wb_cross();
        "random_mixed": random_mixed();
        "req_starve": req_starve();
        "r3_6": r3_6();
        "r3_3": r3_3();
        "one_line": one_line();
        "retry": retry();
        "errors": errors();
        "reset_all": reset_all();
        "throughput": throughput(0.85, 1);
        "dr1": dr1();
        "dr2": dr2();
        "dr3": dr3();
        "dr4": dr4();
        "dr5": dr5();
        "dr10": dr10();
        "dr11": dr11();
        "dr12": dr12();
        "dr14": throughput(0.85);
        "round_trip": round_trip();
        "dr15": dr15();
        "model_case": model_case();
        "fence_sw": fence_sw();
        "fence_silent": fence_silent();
        "r3_8": r3_8();
        "r5_4": r5_4();
        "r7_9": r7_9();
        "registers", "reg_events", "flood", "four_rounds", "dr13", "peer_order_slices", "round_after_ack": spec_test();
        "clean_unique_lost", "wb_snoop_twice", "bridge_fields": record_test();
        "dr6", "dr7", "r2_4", "ordered_page", "ordered_wrap", "ordered_errors", "ordered_full", "ordered_mixed": order_test();
        "r5_5", "ordered_accept", "ordered_pool", "ordered_route_first", "ordered_slot_cap", "ordered_after_flit": order_err_test();
        "r4_1", "r4_2", "r4_6": order_fix_test();
        "ht_cap", "ht_floor", "rt_cap", "ht_shares", "line_buffers", "hn_issue", "rt_shares", "rt_floor": limit_test();
        "silent_peer", "fence_modified", "dr8", "dr9", "dr10_peer", "r2_2", "r2_3", "write_data_timeout", "fence_silent_ack", "protocol_error", "reset_alone", "reset_first_cycle", "hn_timeout", "hn_timeout_late", "r4_3", "r4_4", "r4_5", "hold_other_lines", "hold_parked_read", "hold_evict_hn_wait", "hold_evict_poison_once", "hold_request_fifo", "hold_victim_share", "hold_queue_full", "hold_second_fence", "hold_victim_records", "hold_full_set", "written_beats", "r7_10", "grant_message", "bad_flit", "link_down_beats": fence_test();
        "r6_1", "r6_2", "r6_5": order_fence_test();
        "page_slices", "slice_full", "grant_slices", "rsp_slots", "fence_records", "ordered_slices": slice_test();
        default: $fatal(1, "unknown test %s", name);
      endcase
      env.drain();
`ifdef ACB_COVERAGE
      env.read_logs();
`endif
      env.finish();
    endtask

    // per-test settings ahead of the plusargs that override stalls
    function void defaults();
      cfg.hn_exclusive_pct = 100;
      cfg.rd_unique_upgrade_pct = 0;
      cfg.cache_lines = 64;
      case (name)
        "model_case": begin
          cfg.cache_lines = 256;
          cfg.silent_drop_pct = 0;
          cfg.hn_snp_inv_pct = 0;
          cfg.link_stall_pct = 10;
          cfg.die_tx_stall_pct = 10;
          cfg.die_rx_stall_pct = 10;
          cfg.snoop_delay_max = 8;
          cfg.ack_delay_max = 8;
        end
        "random_mixed", "one_line", "retry", "reset_all": begin
          cfg.hn_exclusive_pct = 50;
          cfg.rd_unique_upgrade_pct = 25;
          cfg.cache_lines = 16;
          cfg.link_stall_pct = 20;
          cfg.die_tx_stall_pct = 20;
          cfg.die_rx_stall_pct = 20;
          cfg.snoop_delay_max = 8;
          cfg.ack_delay_max = 8;
        end
        "dr2": begin
          cfg.ack_delay_max = 150;
          cfg.hn_exclusive_pct = 50;
        end
        "dr5": cfg.hn_exclusive_pct = 0;
        "rsp_slots": begin
          cfg.die_credits = 2;
          cfg.die_rx_stall_pct = 30;
          cfg.die_rsp_pack_pct = 100;
        end
        "throughput", "dr14", "round_trip": begin
          cfg.link_latency = 54;
          cfg.hn_latency = 48;
          cfg.hn_delay_max = 0;
          cfg.num_agents = name == "throughput" ? 60 : 48;
          cfg.agent_outstanding = name == "throughput" ? 10 : name == "dr14" ? 5 : 7;
          cfg.cache_lines = 1024;
          cfg.silent_drop_pct = 100;
          cfg.issue_gap_max = 0;
          cfg.ack_delay_max = 0;
          cfg.snoop_delay_max = 0;
          cfg.die_credits = 32;
          cfg.store_pct = name == "dr14" ? 30 : 0;
        end
        "dr11", "dr12", "dr15": begin
          cfg.num_agents = 16;
          cfg.agent_outstanding = 32;
          cfg.cache_lines = 1024;
          cfg.silent_drop_pct = 100;
          cfg.issue_gap_max = 0;
          cfg.ack_delay_max = 0;
          cfg.snoop_delay_max = 0;
          cfg.hn_delay_max = 0;
          cfg.die_credits = 32;
          cfg.store_pct = 0;
          if (name == "dr15") cfg.link_stall_pct = 30;
        end
        default: ;
      endcase
    endfunction

    // helpers
    task automatic op(int socket, int kind, longint la, int agent = 1);
      env.die[socket].cd.do_op(agent, kind, la);
    endtask

    function acb_state_e state(int socket, longint la);
      return env.sb.state_of(socket, la);
    endfunction

    function void expect_state(int socket, longint la, acb_state_e want, string step);
      if (state(socket, la) != want) begin
        env.sb.fail($sformatf("%s: s%0d holds %h in %s, expected %s", step, socket, la,
                              state_name(state(socket, la)), state_name(want)));
      end
    endfunction

    function int peer(int home, int k);
      return (home + 1 + k) % n;
    endfunction

    function longint line(int home, int index);
      return env.line_at(home, index % NUM_SLICES, 16 + index);
    endfunction

    task automatic settle();
      env.wait_cycles(50);
    endtask

    // flows, each run with every socket as home
    task automatic read_shared();
      for (int h = 0; h < n; h++) begin
        longint x;
        int r1;
        int r2;
        x = line(h, h);
        r1 = peer(h, 0);
        op(r1, OP_LOAD, x);
        expect_state(r1, x, ST_E, "first read");
        if (n > 2) begin
          r2 = peer(h, 1);
          op(r2, OP_LOAD, x);
          expect_state(r1, x, ST_S, "second read");
          expect_state(r2, x, ST_S, "second read");
        end
        op(h, OP_LOAD, x);
        expect_state(h, x, ST_S, "home read");
        expect_state(r1, x, ST_S, "home read");
      end
    endtask

    task automatic read_unique_forward();
      for (int h = 0; h < n; h++) begin
        longint x;
        x = line(h, 10 + h);
        op(peer(h, 0), OP_STORE, x);
        expect_state(peer(h, 0), x, ST_M, "first store");
        if (n > 2) begin
          op(peer(h, 1), OP_STORE, x);
          expect_state(peer(h, 0), x, ST_I, "forwarded store");
          expect_state(peer(h, 1), x, ST_M, "forwarded store");
          if (n > 3) begin
            op(peer(h, 2), OP_LOAD, x);
            expect_state(peer(h, 1), x, ST_O, "read of a dirty line");
            expect_state(peer(h, 2), x, ST_S, "read of a dirty line");
          end
        end
        op(h, OP_STORE, x);
        expect_state(h, x, ST_M, "home store");
        for (int k = 0; k < n - 1; k++) expect_state(peer(h, k), x, ST_I, "home store");
        op(peer(h, 0), OP_LOAD, x);
      end
    endtask

    task automatic upgrade();
      for (int h = 0; h < n; h++) begin
        longint x;
        int r1;
        x = line(h, 20 + h);
        r1 = peer(h, 0);
        op(r1, OP_LOAD, x);
        if (n > 2) op(peer(h, 1), OP_LOAD, x);
        op(h, OP_LOAD, x);
        op(r1, OP_STORE, x);
        expect_state(r1, x, ST_M, "upgrade");
        expect_state(h, x, ST_I, "upgrade");
        if (n > 2) expect_state(peer(h, 1), x, ST_I, "upgrade");
        op(h, OP_LOAD, x);
        expect_state(r1, x, ST_O, "read after upgrade");
      end
    endtask

    task automatic device_rw();
      foreach (env.die[s]) begin
        foreach (env.die[s].cd.device_write_lines[i]) begin
          longint la;
          la = env.die[s].cd.device_write_lines[i];
          op(s, OP_DEV_WRITE, la);
          for (int t = 0; t < n; t++) op(t, OP_DEV_READ, la);
        end
      end
    endtask

    // Agents of each socket issue ordered writes to other homes and fences, each agent one at a
    // time and the agents in parallel. The second pass runs with tight requester quotas, so
    // writes are retried for entries. Every line is then written and read once more.
    task automatic ordered();
      for (int pass = 0; pass < 2; pass++) begin
        int running;
        running = 0;
        if (pass == 1) begin
          for (int s = 0; s < n; s++) begin
            for (int p = 0; p < n - 1; p++) env.apb_write(s, 'h204 + 8 * p, {7'd0, 9'd1, 7'd0, 9'd0});
          end
        end
        for (int s = 0; s < n; s++) begin
          for (int a = 0; a < 4; a++) begin
            fork
              automatic int socket = s;
              automatic int agent = a;
              begin
                longint pool[$];
                foreach (env.die[socket].cd.device_write_lines[i]) begin
                  longint la;
                  la = env.die[socket].cd.device_write_lines[i];
                  if (env.route.home(la) != socket) pool.push_back(la);
                end
                for (int k = 0; k < 12; k++) begin
                  env.die[socket].cd.ordered_write(agent, pool[(agent + 4 * k) % pool.size()]);
                  if (k % 4 == 3) env.die[socket].cd.fence(agent);
                end
                running--;
              end
            join_none
            running++;
          end
        end
        wait (running == 0);
      end
      if (env.sb.retries == 0) env.sb.fail("no ordered write was retried");
      device_rw();
    endtask

    task automatic writeback();
      cfg.silent_drop_pct = 0;
      for (int h = 0; h < n; h++) begin
        longint x;
        longint y;
        int r1;
        int r2;
        x = line(h, 30 + h);
        y = line(h, 40 + h);
        r1 = peer(h, 0);
        r2 = n > 2 ? peer(h, 1) : h;
        op(r1, OP_STORE, x);
        op(r1, OP_EVICT, x);
        settle();
        op(r2, OP_LOAD, x);
        op(r1, OP_LOAD, y);
        expect_state(r1, y, ST_E, "clean read");
        op(r1, OP_EVICT, y);
        settle();
        op(r2, OP_LOAD, y);
        if (r2 != h) expect_state(r2, y, ST_E, "read after WB_CLEAN");
      end
    endtask

    task automatic hn_snoop();
      for (int pass = 0; pass < 2; pass++) begin
        cfg.hn_snp_inv_pct = pass * 100;
        for (int h = 0; h < n; h++) begin
          longint x;
          int r1;
          x = line(h, 50 + 4 * pass + h);
          r1 = peer(h, 0);
          op(r1, OP_STORE, x);
          op(h, OP_LOAD, x);
          expect_state(r1, x, ST_O, "HN SNP_SHARED");
          expect_state(h, x, ST_S, "HN SNP_SHARED");
          op(h, OP_STORE, x);
          expect_state(r1, x, ST_I, "HN SNP_UNIQUE");
          expect_state(h, x, ST_M, "HN SNP_UNIQUE");
          op(r1, OP_LOAD, x);
        end
      end
    endtask

    task automatic remote_snoop();
      for (int h = 0; h < n; h++) begin
        for (int k = 0; k < n - 1; k++) begin
          longint x;
          int r1;
          int r2;
          x = line(h, 60 + h * 4 + k);
          r1 = peer(h, k);
          r2 = peer(h, (k + 1) % (n - 1));
          op(r1, OP_STORE, x);
          op(r2 == r1 ? h : r2, OP_STORE, x);
          expect_state(r1, x, ST_I, "remote snoop");
          op(r1, OP_LOAD, x);
        end
      end
    endtask

    // lines sharing one snoop-filter set of the home: the set index sits above the home
    // bits, and the tag bits skip the slice-hash bits so that every line stays in one slice
    function longint set_line(int home, int set_index, int k);
      int set_bits;
      int low;
      int pos;
      int tag;
      longint la;
      set_bits = $clog2(cfg.sf_entries / (8 * cfg.sf_ways));
      low = 0;
      while (env.route.intlv[low] != home) low++;
      la = longint'(low) | (longint'(set_index % (1 << (set_bits - 1))) << 4);
      pos = 3 + set_bits;
      tag = k + 1;
      while (tag != 0) begin
        if (!(pos inside {11, 12, 22, 23, 33, 34})) begin
          if (tag[0]) la |= longint'(1) << pos;
          tag = tag >> 1;
        end
        pos++;
      end
      return la;
    endfunction

    task automatic sf_evict();
      int held;
      for (int h = 0; h < n; h++) begin
        int r1;
        r1 = peer(h, 0);
        for (int k = 0; k <= cfg.sf_ways; k++) begin
          op(r1, k % 2 != 0 ? OP_STORE : OP_LOAD, set_line(h, h, k));
        end
        env.drain();
        held = 0;
        for (int k = 0; k <= cfg.sf_ways; k++) held += state(r1, set_line(h, h, k)) != ST_I;
        if (held != cfg.sf_ways) env.sb.fail($sformatf("home %0d: %0d of %0d lines held after an eviction", h, held,
                                                       cfg.sf_ways + 1));
        for (int k = 0; k <= cfg.sf_ways; k++) op(n > 2 ? peer(h, 1) : h, OP_LOAD, set_line(h, h, k));
        for (int k = 0; k < 3 * cfg.sf_ways; k++) op(peer(h, k % (n - 1)), OP_STORE, set_line(h, h + 8, k));
      end
      if (env.sb.back_invalidations == 0) env.sb.fail("no back-invalidation seen");
    endtask

    // every dirty line of a full set is written back while a new line evicts one of them
    task automatic sf_evict_wb_cross();
      for (int pass = 0; pass < 12; pass++) begin
        int h;
        int r1;
        int r2;
        int offset;
        int set_index;
        h = pass % n;
        r1 = peer(h, 0);
        r2 = n > 2 ? peer(h, 1) : r1;
        offset = pass * 7;
        set_index = 16 + pass;
        for (int k = 0; k < cfg.sf_ways; k++) op(r1, OP_STORE, set_line(h, set_index, k));
        settle();
        fork
          begin
            for (int k = 0; k < cfg.sf_ways; k++) begin
              fork
                automatic int kk = k;
                op(r1, OP_EVICT, set_line(h, set_index, kk), 2 + kk);
              join_none
            end
          end
          begin
            env.wait_cycles(offset);
            op(r2, OP_LOAD, set_line(h, set_index, cfg.sf_ways), 9);
          end
        join
        env.drain();
        for (int k = 0; k <= cfg.sf_ways; k++) op(h, OP_LOAD, set_line(h, set_index, k));
      end
    endtask

    task automatic random_mixed();
      int sources;
      if (!$value$plusargs("ORD_SOURCES=%d", sources)) sources = 0;
      env.random_lines(48);
      if (sources > 0) ordered_traffic(sources, cfg.ops_per_agent);
      env.traffic(cfg.ops_per_agent);
      if (sources > 0) wait_sources_moving(20000);
    endtask

    task automatic one_line();
      longint pool[$];
      pool.push_back(line(0, 0));
      pool.push_back(line(n - 1, 1));
      foreach (env.die[s]) env.die[s].cd.lines = pool;
      cfg.store_pct = 50;
      env.traffic(cfg.ops_per_agent / 2);
    endtask

    task automatic retry();
      for (int s = 0; s < n; s++) begin
        for (int p = 0; p < n - 1; p++) env.apb_write(s, 'h204 + 8 * p, {7'd0, 9'd2, 7'd0, 9'd1});
      end
      cfg.num_agents = 16;
      cfg.agent_outstanding = 4;
      env.random_lines(96);
      env.traffic(cfg.ops_per_agent / 2);
      if (env.sb.retries == 0) env.sb.fail("no RETRY seen");
    endtask

    // more retried requesters of one home than its records, two requester entries per slice
    task automatic r3_6();
      int home;
      int live;
      home = peer(0, 0);
      env.apb_write(0, 'h204, {7'd0, 9'd2, 7'd0, 9'd0});
      live = 0;
      for (int agent = 3; agent < 64; agent++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          fork
            automatic int a = agent;
            automatic int sl = slice;
            begin
              live++;
              for (int k = 0; k < 3; k++) op(0, OP_LOAD, env.line_at(home, sl, 64 + (a * NUM_SLICES + sl) * 4 + k), a);
              live--;
            end
          join_none
        end
      end
      env.wait_cycles(1);
      for (int c = 0; c < 200000 && live != 0; c++) env.wait_cycles(1);
      if (live != 0) env.sb.fail($sformatf("%0d requesters still loading", live));
      if (env.sb.die_home_waiting_max <= 64) begin
        env.sb.fail($sformatf("at most %0d retried requests waited for one home", env.sb.die_home_waiting_max));
      end
    endtask

    // a device line of one home in slice 0
    function longint device_line(int home, int index);
      longint la;
      la = ((64'h0300_0000 + 64'h100 * home) << 6) + longint'(index * 2 % 1024);
      if (slice_of(la[LINE_ADDR_W-1:0]) != 1'b0) la ^= 1;
      return la;
    endfunction

    // Device writes load the die staging FIFOs of slice 0's requester side while read data
    // from the links loads the same banks.
    task automatic r3_3();
      int live;
      env.add_device_ranges(8);
      env.configure();
      live = 0;
      for (int agent = 3; agent < 64; agent++) begin
        for (int kind = 0; kind < 2; kind++) begin
          fork
            automatic int a = agent;
            automatic int write = kind;
            begin
              live++;
              for (int k = 0; k < 6; k++) begin
                int home;
                home = peer(0, (a + k) % (n - 1));
                if (write) op(0, OP_DEV_WRITE, device_line(home, a * 6 + k), a);
                else op(0, OP_LOAD, env.line_at(home, 0, 64 + a * 6 + k), a);
              end
              live--;
            end
          join_none
        end
      end
      env.wait_cycles(1);
      for (int c = 0; c < 200000 && live != 0; c++) env.wait_cycles(1);
      if (live != 0) env.sb.fail($sformatf("%0d requesters still busy", live));
    endtask

    task automatic req_starve();
      longint held[$];
      longint fresh[$];
      int done;
      for (int k = 0; k < 8; k++) begin
        held.push_back(line(0, 100 + k));
        op(peer(0, k % (n - 1)), OP_STORE, held[k]);
      end
      for (int k = 0; k < 48; k++) fresh.push_back(line(0, 200 + k));

      // the HN takes no request from the bridge while peers ask for more lines
      cfg.hold_rx_req = 1;
      for (int k = 0; k < 48; k++) begin
        fork
          automatic int kk = k;
          op(peer(0, kk % (n - 1)), OP_LOAD, fresh[kk], 8 + kk % 40);
        join_none
      end
      env.wait_cycles(300);

      // snoop answers and data still reach the HN
      done = 0;
      for (int k = 0; k < 8; k++) begin
        fork
          automatic int kk = k;
          begin
            op(0, OP_STORE, held[kk], 1 + kk);
            done++;
          end
        join_none
      end
      for (int c = 0; c < 3000 && done < 8; c++) env.wait_cycles(1);
      if (done < 8) env.sb.fail($sformatf("%0d of 8 local stores finished while bridge requests waited", done));
      cfg.hold_rx_req = 0;
    endtask

    task automatic errors();
      logic [31:0] data;
      int expected;
      expected = 0;
      for (int s = 0; s < n; s++) begin
        int other;
        other = peer(s, 0);
        env.die[s].cd.error_request(3, OP_RD_SHARED, line(s, 70));
        env.die[s].cd.error_request(3, OP_RD_UNIQUE, env.die[0].cd.device_lines[other * 8]);
        env.die[s].cd.error_request(3, OP_RD_DEVICE, line(other, 71));
        env.die[s].cd.error_request(3, OP_WR_DEVICE, line(other, 72));
      end
      expected = 4;
      if (n < 4) begin
        env.route.set_range(7, 64'h0400_0000, 64'h0400_000F, 3, 0);
        env.configure();
        for (int s = 0; s < n; s++) env.die[s].cd.error_request(3, OP_RD_SHARED, 64'h0400_0000 << 6);
        expected++;
      end
      for (int s = 0; s < n; s++) begin
        env.apb_read(s, 'h330, data);
        if (data != expected) env.sb.fail($sformatf("s%0d: ROUTE_ERRS %0d, expected %0d", s, data, expected));
        if (die_vif[s].irq !== 1'b1) env.sb.fail($sformatf("s%0d: irq low with routing errors logged", s));
      end
      env.random_lines(24);
      cfg.ops_per_agent = 20;
      env.traffic(cfg.ops_per_agent);
    endtask

    task automatic reset_all();
      logic [31:0] data;
      longint first;
      env.random_lines(48);
      fork
        env.traffic(cfg.ops_per_agent);
      join_none
      env.wait_cycles(1500);
      env.system_reset();

      // first cycle after reset: an APB read and a remote load
      first = line(0, 90);
      fork
        begin
          env.apb_read(0, 'h000, data);
          if (data != 32'h0ACB_0001) env.sb.fail($sformatf("ID after reset %h", data));
          if (!env.die[0].port.ready) env.sb.fail("APB access completed before the sweep ended");
        end
        op(1, OP_LOAD, first);
      join
      env.wait_ready();
      env.configure();
      while (env.die[0].cd.agents_live != 0 || env.die[n - 1].cd.agents_live != 0) env.wait_cycles(1);
      env.drain();
      cfg.ops_per_agent = cfg.ops_per_agent / 2;
      env.traffic(cfg.ops_per_agent);
    endtask

    // single reads on idle links, one per requester and home
    task automatic round_trip();
      longint total;
      int count;
      int mean;
      total = 0;
      count = 0;
      for (int r = 0; r < n; r++) begin
        for (int k = 0; k < n - 1; k++) begin
          int h;
          h = peer(r, k);
          op(r, OP_LOAD, line(h, 200 + r * n + k));
          $display("[test] round trip s%0d to home %0d: %0d cycles", r, h, env.die[r].cd.last_round_trip);
          total += env.die[r].cd.last_round_trip;
          count++;
          settle();
        end
      end
      mean = int'(total / count);
      $display("FIGURE unloaded_read_round_trip %0d cycles", mean);
      if (mean < 160 || mean > 240) env.sb.fail($sformatf("unloaded read round trip %0d cycles, not near 200", mean));
    endtask

    // lines that crossed from home h to reader r, and from writer r to home h
    function void count_lines(output longint reads[SOCKETS_MAX][SOCKETS_MAX],
                              output longint writes[SOCKETS_MAX][SOCKETS_MAX]);
      foreach (reads[h, r]) begin
        reads[h][r] = r < n ? env.die[r].cd.fills[h] : 0;
        writes[h][r] = r < n ? env.die[r].cd.written[h] : 0;
      end
    endfunction

    // reads of reader r toward home h whose first answer came, and those answered RETRY
    function void count_retries(output longint sent[SOCKETS_MAX][SOCKETS_MAX],
                                output longint retried[SOCKETS_MAX][SOCKETS_MAX]);
      foreach (sent[h, r]) begin
        sent[h][r] = r < n ? env.die[r].cd.reads_answered[h] : 0;
        retried[h][r] = r < n ? env.die[r].cd.reads_retried[h] : 0;
      end
    endfunction

    // uniform reads of fresh lines homed at the other sockets
    task automatic throughput(real target, bit saturate = 0);
      int warmup;
      int window;
      bit sf_full;
      longint reads_before[SOCKETS_MAX][SOCKETS_MAX];
      longint writes_before[SOCKETS_MAX][SOCKETS_MAX];
      longint reads[SOCKETS_MAX][SOCKETS_MAX];
      longint writes[SOCKETS_MAX][SOCKETS_MAX];
      longint sent_before[SOCKETS_MAX][SOCKETS_MAX];
      longint retried_before[SOCKETS_MAX][SOCKETS_MAX];
      longint sent[SOCKETS_MAX][SOCKETS_MAX];
      longint retried[SOCKETS_MAX][SOCKETS_MAX];
      longint retries;
      longint issued;
      longint round_trip_sum[SOCKETS_MAX];
      longint round_trips[SOCKETS_MAX];
      longint open_ops[SOCKETS_MAX];
      longint queued[SOCKETS_MAX];
      int samples;
      string failed;
      if (!$value$plusargs("WARMUP=%d", warmup)) warmup = 3000;
      if (!$value$plusargs("WINDOW=%d", window)) window = 4000;
      sf_full = $test$plusargs("SF_FULL");
      foreach (env.die[s]) env.die[s].cd.stream = 1;
      fork
        env.traffic(1000000);
      join_none
      env.wait_cycles(warmup);

      // measurement window
      foreach (env.links[k]) begin
        env.links[k].clear_stats();
        env.links[k].window = 1;
      end
      env.sb.evict_window = 1;
      count_lines(reads_before, writes_before);
      count_retries(sent_before, retried_before);
      retries = env.sb.retries;
      issued = env.sb.issued;
      foreach (env.die[s]) begin
        round_trip_sum[s] = env.die[s].cd.round_trip_sum;
        round_trips[s] = env.die[s].cd.round_trips;
      end
      samples = 0;
      for (int c = 0; c < window; c += 10) begin
        env.wait_cycles(10);
        foreach (env.die[s]) begin
          open_ops[s] += env.die[s].cd.active_ops;
          queued[s] += env.die[s].port.tx_queue[CH_REQ].size();
        end
        samples++;
      end
      foreach (env.links[k]) env.links[k].window = 0;
      env.sb.evict_window = 0;
      count_lines(reads, writes);
      count_retries(sent, retried);
      foreach (reads[h, r]) begin
        reads[h][r] -= reads_before[h][r];
        writes[h][r] -= writes_before[h][r];
        sent[h][r] -= sent_before[h][r];
        retried[h][r] -= retried_before[h][r];
      end
      retries = env.sb.retries - retries;
      issued = env.sb.issued - issued;
      foreach (env.die[s]) env.die[s].cd.running = 0;

      // figures per link direction
      foreach (env.links[k]) begin
        acb_link_model link;
        longint moved;
        real retried_share;
        link = env.links[k];
        moved = reads[link.src][link.dst] + writes[link.dst][link.src];
        retried_share = sent[link.src][link.dst] == 0 ? 0.0 :
            real'(retried[link.src][link.dst]) / real'(sent[link.src][link.dst]);
        $display("FIGURE data_slots link %0d->%0d %0.3f", link.src, link.dst, link.data_slot_figure());
        $display("FIGURE retried_reads link %0d->%0d %0.3f of %0d", link.src, link.dst, retried_share,
                 sent[link.src][link.dst]);
        $display("[test] link %0d->%0d: %0d data flits, %0d message flits, %0d messages in data flit headers, %0d lines checked, no data credit in %0d cycles",
                 link.src, link.dst, link.data_flits, link.msg_flits, link.data_flit_msgs, moved, link.data_credit_empty);
        failed = "";
        if (link.data_slot_figure() < target) failed = $sformatf("data slot figure %0.3f below %0.2f",
                                                                 link.data_slot_figure(), target);

        // lines cut by the window edges are allowed 10% on both checks
        if (target > 0.0 && (real'(moved) < 0.9 * target * window / 2.0 || real'(moved) < 0.45 * real'(link.data_flits))) begin
          failed = {failed, failed == "" ? "" : ", ", $sformatf("%0d lines checked for %0d data flits", moved,
                                                                link.data_flits)};
        end

        // the target holds only for a die that fills the requester entries
        if (saturate && retried_share < 0.5) begin
          failed = {failed, failed == "" ? "" : ", ", $sformatf("%0.3f of reads retried, so the die did not fill the requester entries",
                                                                retried_share)};
        end
        if (failed != "") env.sb.fail($sformatf("link %0d->%0d: %s", link.src, link.dst, failed));
      end
      foreach (env.die[s]) begin
        longint count;
        count = env.die[s].cd.round_trips - round_trips[s];
        $display("[test] s%0d: %0.1f operations open, %0.1f requests queued at the port, mean read round trip %0d cycles",
                 s, real'(open_ops[s]) / samples, real'(queued[s]) / samples,
                 count == 0 ? 0 : (env.die[s].cd.round_trip_sum - round_trip_sum[s]) / count);
      end
      $display("FIGURE retried_requests %0.3f", issued == 0 ? 0.0 : real'(retries) / real'(issued));

      // a full snoop filter evicts one record for each new line
      if (sf_full) begin
        foreach (env.die[h]) begin
          longint served;
          longint invalidations;
          served = 0;
          invalidations = 0;
          foreach (env.die[r]) served += reads[h][r];
          foreach (env.links[k]) if (env.links[k].src == h) invalidations += env.links[k].back_invalidations;
          $display("FIGURE back_invalidations_per_read home %0d %0.3f", h,
                   served == 0 ? 0.0 : real'(invalidations) / real'(served));
          if (real'(invalidations) < 0.8 * real'(served)) begin
            env.sb.fail($sformatf("home %0d: %0d back-invalidations for %0d reads, below the rate of a full snoop filter",
                                  h, invalidations, served));
          end
        end

        // eviction life at the ports, and the victim records it holds per slice
        foreach (env.die[h]) begin
          longint lives[$];
          longint sum;
          real most;
          lives = env.sb.evict_lives[h];
          lives.sort();
          sum = 0;
          most = 0.0;
          foreach (lives[i]) sum += lives[i];
          for (int sl = 0; sl < NUM_SLICES; sl++) begin
            if (real'(env.sb.evict_life_sum[h][sl]) / window > most) most = real'(env.sb.evict_life_sum[h][sl]) / window;
          end
          $display("FIGURE eviction_life home %0d mean %0.1f p99 %0d", h, lives.size() == 0 ? 0.0 : real'(sum) / lives.size(),
                   lives.size() == 0 ? 0 : lives[(lives.size() * 99) / 100]);
          $display("FIGURE evictions_per_cycle home %0d %0.3f", h, real'(lives.size()) / window);
          $display("FIGURE victim_records home %0d mean %0.1f most %0.1f of %0d", h, real'(sum) / window / NUM_SLICES, most,
                   SF_VB_DEPTH);
        end
      end
      foreach (env.die[s]) while (env.die[s].cd.agents_live != 0) env.wait_cycles(1);
    endtask

    // the HN orders its own request first and holds the peer read behind its snoop of the
    // bridge, so the snoop must pass the read that waits for its HN grant
    task automatic dr1();
      cfg.silent_drop_pct = 100;
      for (int pass = 0; pass < 16; pass++) begin
        longint x;
        int h;
        int reader;
        int done;
        int offset;
        h = pass % n;
        x = line(h, 110 + pass);
        offset = 20 + 5 * pass;
        reader = peer(h, n > 2 ? 1 : 0);
        op(peer(h, 0), OP_LOAD, x);
        op(peer(h, 0), OP_EVICT, x);
        done = 0;
        fork
          begin
            op(reader, OP_STORE, x, 2);
            done++;
          end
          begin
            env.wait_cycles(offset);
            op(h, OP_STORE, x, 3);
            done++;
          end
        join_none
        for (int c = 0; c < 4000 && done < 2; c++) env.wait_cycles(1);
        if (done < 2) env.sb.fail($sformatf("home %0d: HN snoop and peer read of %h still open", h, x));
        wait (done == 2);
        op(peer(h, 0), OP_LOAD, x);
      end
    endtask

    // dirty records are evicted while the home CD writes every line of the set, so HN snoops
    // meet the eviction at every stage of its writeback
    task automatic dr4();
      for (int pass = 0; pass < 12; pass++) begin
        int h;
        int owner;
        int done;
        int set_index;
        int offset;
        h = pass % n;
        owner = peer(h, 0);
        set_index = 24 + pass;
        offset = 40 + 12 * pass;
        for (int k = 0; k < cfg.sf_ways; k++) op(owner, OP_STORE, set_line(h, set_index, k));
        done = 0;
        fork
          begin
            op(n > 2 ? peer(h, 1) : owner, OP_LOAD, set_line(h, set_index, cfg.sf_ways), 9);
            done++;
          end
          begin
            env.wait_cycles(offset);
            for (int k = 0; k < cfg.sf_ways; k++) begin
              fork
                automatic int kk = k;
                begin
                  op(h, OP_STORE, set_line(h, set_index, kk), 2 + kk);
                  done++;
                end
              join_none
            end
          end
        join_none
        for (int c = 0; c < 6000 && done < cfg.sf_ways + 1; c++) env.wait_cycles(1);
        if (done < cfg.sf_ways + 1) env.sb.fail($sformatf("home %0d: HN snoops beside an eviction still open", h));
        wait (done == cfg.sf_ways + 1);
        env.drain();
        for (int k = 0; k <= cfg.sf_ways; k++) op(owner, OP_LOAD, set_line(h, set_index, k));
      end
      if (env.sb.back_invalidations == 0) env.sb.fail("no back-invalidation seen");
    endtask

    task automatic dr2();
      longint pool[$];
      for (int k = 0; k < 4; k++) pool.push_back(line(k % n, k));
      foreach (env.die[s]) env.die[s].cd.lines = pool;
      cfg.store_pct = 60;
      env.traffic(30);
    endtask

    task automatic dr3();
      for (int pass = 0; pass < 8; pass++) begin
        int h;
        int set_index;
        int offset;
        h = pass % n;
        set_index = 8 + pass;
        offset = pass * 5;
        for (int k = 0; k < cfg.sf_ways; k++) begin
          for (int p = 0; p < n - 1; p++) op(peer(h, p), OP_LOAD, set_line(h, set_index, k));
        end
        fork
          for (int k = 0; k < cfg.sf_ways; k++) begin
            fork
              automatic int kk = k;
              op(peer(h, 0), OP_STORE, set_line(h, set_index, kk), 2 + kk);
            join_none
          end
          begin
            env.wait_cycles(offset);
            for (int k = 0; k < 3; k++) begin
              fork
                automatic int kk = k;
                op(peer(h, (n > 2) ? 1 : 0), OP_LOAD, set_line(h, set_index, cfg.sf_ways + kk), 20 + kk);
              join_none
            end
          end
        join
        env.drain();
        for (int k = 0; k < cfg.sf_ways + 3; k++) op(h, OP_LOAD, set_line(h, set_index, k));
      end
    endtask

    task automatic dr5();
      for (int h = 0; h < n; h++) begin
        longint x;
        x = line(h, 80 + h);
        op(peer(h, 0), OP_LOAD, x);
        expect_state(peer(h, 0), x, ST_S, "shared grant");
        op(n > 2 ? peer(h, 1) : peer(h, 0), OP_LOAD, x);
        if (n > 2) expect_state(peer(h, 1), x, ST_S, "read with a clean holder");
        op(h, OP_LOAD, x);
      end
    endtask

    // reset: no credit, no valid and no APB completion before the sweep ends
    task automatic dr10_reset_checks();
      logic [31:0] data;
      longint apb_done;
      bit err;
      if (die_vif[0].rst_status !== 1'b1) env.sb.fail("rst_status low in reset");
      env.apb[0].read('h008, data, err);
      apb_done = env.die[0].port.cycle;
      env.wait_ready();
      env.wait_cycles(100);
      if (data[0] !== 1'b1 || data[1] !== 1'b0) env.sb.fail($sformatf("STATUS %h after the sweep", data));
      for (int s = 0; s < n; s++) begin
        for (int l = 0; l < n - 1; l++) begin
          for (int ch = 0; ch < 4; ch++) begin
            if (env.die[s].port.tx_credit[ch][l] != env.die[s].port.tx_limit[ch]) begin
              env.sb.fail($sformatf("s%0d lane %0d channel %0d: %0d credits advertised, expected %0d", s, l, ch,
                                    env.die[s].port.tx_credit[ch][l], env.die[s].port.tx_limit[ch]));
            end
          end
        end
      end
      if (apb_done < 10) env.sb.fail("APB read completed during reset");
    endtask

    task automatic dr10();
      logic [31:0] data;
      longint x;
      longint y;
      x = line(0, 5);
      y = line(0, 6);

      // the HN still lists the bridge after a reset: the snoop is answered with poison
      env.die[0].hn.bridge_state[x] = ST_M;
      op(0, OP_LOAD, x);
      if (!env.sb.poisoned.exists(x)) env.sb.fail("snoop finding no record before recovery-done not poisoned");
      env.apb_write(0, 'h00C, 1);
      env.apb_read(0, 'h008, data);
      if (data[1] != 1'b1) env.sb.fail($sformatf("STATUS %h after recovery-done", data));
      env.die[0].hn.bridge_state[y] = ST_M;
      op(0, OP_LOAD, y);
      if (env.sb.poisoned.exists(y)) env.sb.fail("snoop finding no record poisoned after recovery-done");
      for (int s = 1; s < n; s++) env.apb_write(s, 'h00C, 1);
      op(1, OP_LOAD, x);
    endtask

    task automatic dr11();
      throughput(0.0);
      foreach (env.links[k]) begin
        if (env.links[k].total_data_flit_msgs == 0) begin
          env.sb.fail($sformatf("link %0d->%0d: no message rode in a data flit header", env.links[k].src,
                                env.links[k].dst));
        end
      end
    endtask

    // socket 0 floods the link toward itself with read data while socket 1 reads lines homed
    // at socket 0, whose requests share that link direction with the flood
    task automatic dr12();
      int limit;
      longint worst;
      if (!$value$plusargs("LIMIT=%d", limit)) limit = 2000;
      env.die[0].cd.stream = 1;
      fork
        env.die[0].cd.traffic(1000000);
      join_none
      env.wait_cycles(1000);
      foreach (env.links[k]) begin
        env.links[k].clear_stats();
        env.links[k].window = 1;
      end
      worst = 0;
      for (int k = 0; k < 40; k++) begin
        longint start;
        longint took;
        start = env.die[1].port.cycle;
        op(1, OP_LOAD, line(0, 300 + k), 1);
        took = env.die[1].port.cycle - start;
        if (took > worst) worst = took;
      end
      foreach (env.links[k]) env.links[k].window = 0;
      env.die[0].cd.running = 0;
      while (env.die[0].cd.agents_live != 0) env.wait_cycles(1);
      foreach (env.links[k]) begin
        $display("DATA_SLOT_FIGURE link %0d->%0d: %0.2f", env.links[k].src, env.links[k].dst,
                 env.links[k].data_slot_figure());
      end
      $display("[test] dr12: longest read beside the flood %0d cycles", worst);
      if (worst > limit) env.sb.fail($sformatf("a read beside the flood took %0d cycles, limit %0d", worst, limit));
    endtask

    task automatic dr15();
      throughput(0.0);
    endtask

    // counterexample replay of the protocol models: lines of "socket EVENT address [hold|link]"
    task automatic model_case();
      string path;
      string text;
      string events[$];
      int sockets[$];
      longint addresses[$];
      bit held[$];
      bit on_link[$];
      longint lines[longint];
      acb_hold holds[string][$];
      acb_link_hold link_holds[string][$];
      bit done[$];
      int fills;
      int fd;
      if (!$value$plusargs("CASE=%s", path)) $fatal(1, "model_case needs +CASE=file");
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      while ($fgets(text, fd) != 0) begin
        string event_name;
        string flag;
        string address_text;
        int socket;
        longint address;
        int fields;
        if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
        flag = "";

        // the address is read as text, because %h stops at the 0x prefix in some simulators
        fields = $sscanf(text, "%d %s %s %s", socket, event_name, address_text, flag);
        if (address_text.len() > 2 && address_text.substr(0, 1) inside {"0x", "0X"}) begin
          address_text = address_text.substr(2, address_text.len() - 1);
        end
        if (fields < 3 || $sscanf(address_text, "%h", address) != 1) $fatal(1, "%s: cannot read line: %s", path, text);
        if (fields == 4 && !(flag inside {"hold", "link"})) $fatal(1, "%s: unknown field %s", path, flag);
        if (flag == "link" && event_name != "ACK") $fatal(1, "%s: only an ACK can be held on the link", path);
        events.push_back(event_name);
        sockets.push_back(socket);
        addresses.push_back(address);
        held.push_back(flag == "hold");
        on_link.push_back(flag == "link");
      end
      $fclose(fd);

      // model addresses are lines of socket 0 and share one snoop-filter set
      foreach (addresses[i]) begin
        if (!lines.exists(addresses[i])) lines[addresses[i]] = set_line(0, 9, lines.size());
      end

      fills = 0;
      foreach (events[i]) begin
        int s;
        longint la;
        string key;
        s = sockets[i];
        la = lines[addresses[i]];
        key = $sformatf("%0d %h", s, la);
        done.push_back(0);
        if (s >= n) $fatal(1, "%s: socket %0d with %0d sockets", path, s, n);
        $display("[test] %s: %0d %s %h%s%s", path, s, events[i], la, held[i] ? " hold" : "", on_link[i] ? " link" : "");

        // the ack of a request leaves before the ack line is read, so its hold is armed here
        for (int j = i + 1; j < events.size() && events[i] inside {"RD_SHARED", "RD_UNIQUE", "CLEAN_UNIQUE"}; j++) begin
          if (sockets[j] != s || addresses[j] != addresses[i] || events[j] inside {"STORE", "RELEASE"}) continue;
          if (events[j] != "ACK") break;
          if (held[j]) holds[key].push_back(env.die[s].port.hold(CH_RSP, OP_ACK, la));
          if (on_link[j]) link_holds[key].push_back(env.links[env.link_index(s, route_home(la))].hold(OP_ACK, la));
        end

        case (events[i])
          "ACK": done[i] = 1;
          "RELEASE": begin
            if (link_holds.exists(key)) begin
              wait_passed(path, link_holds[key]);
              check_parked(path, s, la);
              release_links(link_holds[key]);
            end
            link_holds.delete(key);
            if (holds.exists(key)) release_all(holds[key]);
            holds.delete(key);
            done[i] = 1;
          end
          "EVICT": begin
            evict_record(la, fills);
            done[i] = 1;
          end
          default: begin
            acb_hold caught[$];
            if (held[i] && s == route_home(la)) begin
              // a home read is held where its on-die snoop gathers, before the peers see the snoop
              for (int p = 0; p < n; p++) begin
                if (p != s) caught.push_back(env.die[p].port.hold(CH_SNP, OP_SNP_SHARED, la, 1, 1));
              end
            end else if (held[i]) begin
              caught.push_back(env.die[s].port.hold(CH_REQ, OP_RD_SHARED, la, 1));
            end
            foreach (caught[k]) holds[key].push_back(caught[k]);
            fork
              automatic int index = i;
              automatic int fork_socket = s;
              automatic longint fork_line = la;
              automatic string fork_event = events[i];
              begin
                replay_event(path, fork_socket, fork_event, fork_line, 1 + index % 8);
                done[index] = 1;
              end
            join_none

            // wait for the event to end, or for its message to be held
            for (int c = 0; c < 2000 && !done[i]; c++) begin
              bit any;
              any = 0;
              foreach (caught[k]) any |= caught[k].caught;
              if (any) break;
              env.wait_cycles(1);
            end
            if (!done[i] && caught.size() == 0) $display("[test] %s: %s of s%0d still open, going on", path, events[i], s);
          end
        endcase
        env.wait_cycles(rand_range(0, 10));
      end

      // whatever is still held goes now
      foreach (holds[key]) release_all(holds[key]);
      holds.delete();
      foreach (link_holds[key]) release_links(link_holds[key]);
      link_holds.delete();
      for (int c = 0; c < 20000; c++) begin
        bit all;
        all = 1;
        foreach (done[i]) all &= done[i];
        if (all) break;
        env.wait_cycles(1);
      end
      env.drain();

      // every socket reads every case line, checked against the latest write
      foreach (lines[a]) begin
        for (int s = 0; s < n; s++) op(s, OP_LOAD, lines[a]);
      end
      $display("[test] %s: %0d events replayed", path, events.size());
    endtask

    function void release_all(acb_hold list[$]);
      foreach (list[k]) env.die[list[k].socket].port.release_hold(list[k]);
    endfunction

    function void release_links(acb_link_hold list[$]);
      foreach (list[k]) begin
        foreach (env.links[l]) env.links[l].release_hold(list[k]);
      end
    endfunction

    // a held ACK is let go only once a later request of its line has passed it on the link and
    // the home has had time to answer that request if it did not park it
    task automatic wait_passed(string path, acb_link_hold list[$]);
      foreach (list[k]) begin
        for (int c = 0; c < 3000 && list[k].passed == 0; c++) env.wait_cycles(1);
        if (list[k].item == null) env.sb.fail($sformatf("%s: the held ACK never reached the link", path));
        else if (list[k].passed == 0) env.sb.fail($sformatf("%s: no request passed the held ACK", path));
        else $display("[test] %s: %0d request of the line passed the held ACK", path, list[k].passed);
      end
      env.wait_cycles(500);
    endtask

    // the round of a request that passed the ACK starts only after the ACK ends the round before,
    // so the home has not answered it yet
    function void check_parked(string path, int socket, longint la);
      bit open;
      open = 0;
      foreach (env.sb.link_reqs[key]) begin
        open |= env.sb.link_reqs[key].requester == socket && env.sb.link_reqs[key].la == la;
      end
      if (!open) begin
        env.sb.fail($sformatf("%s: the request of s%0d that passed the held ACK was answered before it", path, socket));
      end
    endfunction

    function int route_home(longint la);
      return env.route.home(la);
    endfunction

    `include "acb_spec_tests.svh"
    `include "acb_cnt_tests.svh"
    `include "acb_order_tests.svh"
    `include "acb_order_fix_tests.svh"
    `include "acb_fence_tests.svh"
    `include "acb_hold_tests.svh"
    `include "acb_grant_tests.svh"
    `include "acb_limit_tests.svh"
    `include "acb_order_fence_tests.svh"
    `include "acb_order_err_tests.svh"
    `include "acb_slice_tests.svh"
    `include "acb_record_tests.svh"

    task automatic replay_event(string path, int s, string event_name, longint la, int agent);
      bit skipped;
      skipped = 0;
      case (event_name)
        "RD_SHARED": env.die[s].cd.request(agent, OP_RD_SHARED, la, skipped);
        "RD_UNIQUE": env.die[s].cd.request(agent, OP_RD_UNIQUE, la, skipped);
        "CLEAN_UNIQUE": env.die[s].cd.request(agent, OP_CLEAN_UNIQUE, la, skipped);
        "WB_DIRTY": env.die[s].cd.request(agent, OP_WB_DIRTY, la, skipped);
        "WB_CLEAN": env.die[s].cd.request(agent, OP_WB_CLEAN, la, skipped);
        "STORE": env.die[s].cd.write_held(la, skipped);
        "SNP_UNIQUE": begin
          // the home node snoops the bridge when its own CD asks for the line unique
          if (s != route_home(la)) $fatal(1, "%s: SNP_UNIQUE at s%0d, which is not the home", path, s);
          env.die[s].cd.request(agent, OP_RD_UNIQUE, la, skipped);
        end
        default: $fatal(1, "%s: unknown event %s", path, event_name);
      endcase
      if (skipped) begin
        $display("[test] %s: %s at s%0d skipped, the line is %s", path, event_name, s,
                 state_name(env.die[s].cd.state_of(la)));
      end
    endtask

    // the record of a line leaves its way when peers read every way of its set anew;
    // tree pseudo-LRU replaces each way once over that many misses in a row
    task automatic evict_record(longint la, inout int fills);
      int home;
      home = route_home(la);
      for (int k = 0; k < cfg.sf_ways; k++) begin
        op(peer(home, k % (n - 1)), OP_LOAD, set_line(home, 9, 64 + fills), 12);
        fills++;
      end
    endtask
  endclass
endpackage
