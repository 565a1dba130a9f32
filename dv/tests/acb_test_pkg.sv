package acb_test_pkg;
  import acb_pkg::*;
  import acb_env_pkg::*;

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
      if (name inside {"device_rw", "random_mixed", "errors", "reset_all", "model_case", "one_line"}) begin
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
        "writeback": writeback();
        "hn_snoop": hn_snoop();
        "remote_snoop": remote_snoop();
        "sf_evict": sf_evict();
        "sf_evict_wb_cross": sf_evict_wb_cross();
        "random_mixed": random_mixed();
        "req_starve": req_starve();
        "one_line": one_line();
        "retry": retry();
        "errors": errors();
        "reset_all": reset_all();
        "throughput": throughput(0.85);
        "dr2": dr2();
        "dr3": dr3();
        "dr5": dr5();
        "dr10": dr10();
        "dr11": dr11();
        "dr14": throughput(0.75);
        "dr15": dr15();
        "model_case": model_case();
        default: $fatal(1, "unknown test %s", name);
      endcase
      env.drain();
      env.finish();
    endtask

    // per-test settings ahead of the plusargs that override stalls
    function void defaults();
      cfg.hn_exclusive_pct = 100;
      cfg.rd_unique_upgrade_pct = 0;
      cfg.cache_lines = 64;
      case (name)
        "random_mixed", "one_line", "retry", "reset_all", "model_case": begin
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
        "throughput", "dr11", "dr14", "dr15": begin
          cfg.num_agents = 16;
          cfg.agent_outstanding = 32;
          cfg.cache_lines = 1024;
          cfg.silent_drop_pct = 100;
          cfg.issue_gap_max = 0;
          cfg.ack_delay_max = 0;
          cfg.snoop_delay_max = 0;
          cfg.hn_delay_max = 0;
          cfg.die_credits = 32;
          cfg.store_pct = name == "dr14" ? 30 : 0;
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
      return env.line_at(home, index % 2, 16 + index);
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
        if (!(pos inside {11, 22, 33})) begin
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
          op(r1, k % 2 ? OP_STORE : OP_LOAD, set_line(h, h, k));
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
        h = pass % n;
        r1 = peer(h, 0);
        r2 = n > 2 ? peer(h, 1) : r1;
        offset = pass * 7;
        for (int k = 0; k < cfg.sf_ways; k++) op(r1, OP_STORE, set_line(h, 16 + pass, k));
        settle();
        fork
          begin
            for (int k = 0; k < cfg.sf_ways; k++) begin
              fork
                automatic int kk = k;
                op(r1, OP_EVICT, set_line(h, 16 + pass, kk), 2 + kk);
              join_none
            end
          end
          begin
            env.wait_cycles(offset);
            op(r2, OP_LOAD, set_line(h, 16 + pass, cfg.sf_ways), 9);
          end
        join
        env.drain();
        for (int k = 0; k <= cfg.sf_ways; k++) op(h, OP_LOAD, set_line(h, 16 + pass, k));
      end
    endtask

    task automatic random_mixed();
      env.random_lines(48);
      env.traffic(cfg.ops_per_agent);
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
      longint device_line;
      expected = 0;
      device_line = env.die[0].cd.device_lines[0];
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

    // uniform reads of fresh lines homed at the other sockets
    task automatic throughput(real target);
      int warmup;
      int window;
      if (!$value$plusargs("WARMUP=%d", warmup)) warmup = 3000;
      if (!$value$plusargs("WINDOW=%d", window)) window = 4000;
      foreach (env.die[s]) env.die[s].cd.stream = 1;
      fork
        env.traffic(1000000);
      join_none
      env.wait_cycles(warmup);
      foreach (env.links[k]) begin
        env.links[k].clear_stats();
        env.links[k].window = 1;
      end
      env.wait_cycles(window);
      foreach (env.links[k]) env.links[k].window = 0;
      foreach (env.die[s]) env.die[s].cd.running = 0;
      foreach (env.links[k]) begin
        $display("DATA_SLOT_FIGURE link %0d->%0d: %0.2f", env.links[k].src, env.links[k].dst,
                 env.links[k].data_slot_figure());
      end
      foreach (env.links[k]) begin
        if (env.links[k].data_slot_figure() < target) begin
          env.sb.fail($sformatf("link %0d->%0d: data slot figure %0.2f below %0.2f", env.links[k].src,
                                env.links[k].dst, env.links[k].data_slot_figure(), target));
        end
      end
      foreach (env.die[s]) while (env.die[s].cd.agents_live != 0) env.wait_cycles(1);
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
        h = pass % n;
        for (int k = 0; k < cfg.sf_ways; k++) begin
          for (int p = 0; p < n - 1; p++) op(peer(h, p), OP_LOAD, set_line(h, 8 + pass, k));
        end
        fork
          for (int k = 0; k < cfg.sf_ways; k++) begin
            fork
              automatic int kk = k;
              op(peer(h, 0), OP_STORE, set_line(h, 8 + pass, kk), 2 + kk);
            join_none
          end
          begin
            env.wait_cycles(pass * 5);
            for (int k = 0; k < 3; k++) begin
              fork
                automatic int kk = k;
                op(peer(h, (n > 2) ? 1 : 0), OP_LOAD, set_line(h, 8 + pass, cfg.sf_ways + kk), 20 + kk);
              join_none
            end
          end
        join
        env.drain();
        for (int k = 0; k < cfg.sf_ways + 3; k++) op(h, OP_LOAD, set_line(h, 8 + pass, k));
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
      longint rise;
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

    task automatic dr15();
      throughput(0.0);
    endtask

    // counterexample replay: lines of "socket opcode address", '#' starts a comment
    task automatic model_case();
      string path;
      string text;
      int fd;
      int socket;
      int index;
      string opcode;
      int count;
      if (!$value$plusargs("CASE=%s", path)) $fatal(1, "model_case needs +CASE=file");
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      count = 0;
      while (!$feof(fd)) begin
        int kind;
        if ($fgets(text, fd) == 0) break;
        if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
        if ($sscanf(text, "%d %s %d", socket, opcode, index) != 3) continue;
        case (opcode)
          "RD_SHARED", "load": kind = OP_LOAD;
          "RD_UNIQUE", "CLEAN_UNIQUE", "store": kind = OP_STORE;
          "WB_DIRTY", "WB_CLEAN", "evict": kind = OP_EVICT;
          default: begin
            $display("[test] %s: skipped event %s", path, opcode);
            continue;
          end
        endcase
        if (socket >= n) continue;
        fork
          automatic int s = socket;
          automatic int k = kind;
          automatic longint la = line(0, index);
          op(s, k, la, 1 + count % 8);
        join_none
        count++;
        env.wait_cycles(rand_range(0, 20));
      end
      $fclose(fd);
      env.wait_cycles(100);
      foreach (env.die[s]) while (!env.die[s].cd.idle()) env.wait_cycles(1);
      $display("[test] %s: %0d events replayed", path, count);
    endtask
  endclass
endpackage
