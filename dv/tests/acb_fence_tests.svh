    task automatic fence_test();
      cfg.watchdog = 80000;
      cfg.max_errors = 200;
      fork
        fence_monitor();
      join_none
      for (int s = 0; s < n; s++) begin
        fork
          automatic int socket = s;
          env.fence_software(socket);
        join_none
      end
      env.sb.strict_hn_poison = 1;
      case (name)
        "silent_peer": silent_peer();
        "fence_modified": fence_modified();
        "dr8": dr8();
        "dr9": dr9();
        "dr10_peer": dr10_peer();
        "r2_2": r2_2();
        "r2_3": r2_3();
        "write_data_timeout": write_data_timeout();
        "fence_silent_ack": fence_silent_ack();
        "protocol_error": protocol_error();
        "reset_alone": reset_alone();
        "reset_first_cycle": reset_first_cycle();
        "hn_timeout": hn_timeout();
        "hn_timeout_late": hn_timeout_late();
        "r4_3": r4_3();
        "r4_4": r4_4();
        "r4_5": r4_5();
        "hold_other_lines": hold_other_lines();
        "hold_parked_read": hold_parked_read();
        "hold_evict_hn_wait": hold_evict_hn_wait();
        "hold_evict_poison_once": hold_evict_poison_once();
        "hold_request_fifo": hold_request_fifo();
        "hold_victim_share": hold_victim_share();
        "hold_queue_full": hold_queue_full();
        "hold_second_fence": hold_second_fence();
        "hold_victim_records": hold_victim_records();
        "hold_full_set": hold_full_set();
        "written_beats": written_beats();
        "r7_10": r7_10();
        "grant_message": grant_message();
        "bad_flit": bad_flit();
        "link_down_beats": link_down_beats();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

    localparam int REG_FENCE = 'h038;
    localparam int ERROR_PROTOCOL = 2;
    localparam int ERROR_TIMEOUT = 4;
    localparam int ERROR_LINK_DOWN = 5;
    localparam int ERROR_FENCE = 6;
    localparam int ERROR_POISON = 7;
    localparam int ERROR_SNP_STATE = 8;

    localparam int TICK = 1024;
    localparam int HOLD_SERVICE = 2048;

    typedef longint lines_queue[$];

    // limits in ticks
    // a limit of S ticks may expire 1024*(S-1) cycles after its start, so S is 2 to spare healthy peers
    int limit_s = 2;
    int limit_h = 4;
    int limit_f = 1;
    int limit_t = 1;
    int limit_r = 55;

    // latest expiry of a wait
    function int expiry_cycles(int limit, bit remote);
      int steps;
      int step;
      if (remote) begin
        steps = 9;
        step = (limit + 7) / 8;
      end else begin
        steps = limit < 8 ? limit : 8;
        step = limit / steps;
      end
      return TICK * steps * step + 64;
    endfunction

    // a wait expires only after more than M - 1 steps
    function int earliest_expiry(int limit, bit remote);
      int steps;
      int step;
      if (remote) begin
        steps = 9;
        step = (limit + 7) / 8;
      end else begin
        steps = limit < 8 ? limit : 8;
        step = limit / steps;
      end
      return TICK * (steps - 1) * step;
    endfunction

    function int hold_ticks();
      return limit_r - (limit_f + limit_t + 4 * (limit_s + 2 * limit_h)) - 1;
    endfunction

    // a held transaction goes on at the Q-th tick after the fence, and ends within a round after it
    function void check_hold(longint took, string what);
      longint q;
      q = hold_ticks();
      if (took <= (q - 1) * TICK) env.sb.fail($sformatf("%s ended %0d cycles after the fence, hold is %0d ticks", what,
                                                        took, q));
      if (took > q * TICK + HOLD_SERVICE) env.sb.fail($sformatf("%s ended %0d cycles after the fence, past the hold of %0d ticks",
                                                                what, took, q));
      $display("[test] %s ended %0d cycles after the fence, hold %0d ticks", what, took, q);
    endfunction

    // lowered with S first and R last, so every write is legal
    task automatic program_limits(int s);
      env.apb_write(s, REG_TIMEOUT_SNOOP, limit_s);
      env.apb_write(s, REG_TIMEOUT_HN, limit_h);
      env.apb_write(s, REG_TIMEOUT_MARGIN, (limit_t << 16) | limit_f);
      env.apb_write(s, REG_TIMEOUT_HOME, limit_r);
    endtask

    task automatic program_all_limits();
      for (int s = 0; s < n; s++) program_limits(s);
    endtask

    // transactions at the die ports
    longint txn_issue[longint];
    longint txn_end[longint];
    bit txn_error[longint];
    int txn_home[longint];
    longint fence_now;

    // silent peer bounds
    bit measuring;
    int silent_socket;
    longint silent_at;
    int worst_involved;
    int worst_other;
    int limit_involved;
    int limit_other;
    int involved;
    int others;
    bit asked[SOCKETS_MAX];

    function void account(longint key);
      int s;
      longint start;
      int took;
      s = int'(key / 4096);
      if (!measuring || txn_end[key] < silent_at) return;
      start = txn_issue[key] > silent_at ? txn_issue[key] : silent_at;
      took = int'(txn_end[key] - start);
      if (s == silent_socket || txn_home[key] == silent_socket) begin
        involved++;
        if (s != silent_socket) asked[s] = 1;
        if (took > worst_involved) worst_involved = took;
        if (took > limit_involved) env.sb.fail($sformatf("s%0d id %h involving s%0d ended after %0d cycles", s,
                                                         key % 4096, silent_socket, took));
        if (txn_issue[key] > silent_at && !txn_error[key]) begin
          env.sb.fail($sformatf("s%0d id %h involving s%0d issued after the silence ended without an error", s,
                                key % 4096, silent_socket));
        end
      end else begin
        others++;
        if (txn_error[key]) env.sb.fail($sformatf("s%0d id %h not involving s%0d ended with an error", s, key % 4096,
                                                  silent_socket));
        if (took > worst_other) worst_other = took;
        if (took > limit_other) env.sb.fail($sformatf("s%0d id %h not involving s%0d took %0d cycles", s, key % 4096,
                                                      silent_socket, took));
      end
    endfunction

    function longint txn_key(int s, int txn);
      return longint'(s) * 4096 + txn;
    endfunction

    // first transfers after a sweep
    longint sweep_end[SOCKETS_MAX];
    longint first_transfer[SOCKETS_MAX][3][PEERS_MAX];
    bit in_status[SOCKETS_MAX];

    task automatic fence_monitor();
      forever begin
        @(posedge die_vif[0].clk);
        fence_now++;
        for (int s = 0; s < n; s++) begin
          if (die_vif[s].rst_status !== 1'b0) begin
            in_status[s] = 1;
            continue;
          end
          if (in_status[s]) begin
            in_status[s] = 0;
            sweep_end[s] = fence_now;
            for (int ch = 0; ch < 3; ch++) for (int l = 0; l < PEERS_MAX; l++) first_transfer[s][ch][l] = 0;
          end
          for (int l = 0; l < n - 1; l++) begin
            for (int ch = 0; ch < 2; ch++) begin
              if (die_vif[s].tx_valid[ch][l] === 1'b1 && first_transfer[s][ch][l] == 0) first_transfer[s][ch][l] = fence_now;
            end
            if (die_vif[s].tx_rsp_valid[l] != '0 && first_transfer[s][CH_RSP][l] == 0) first_transfer[s][CH_RSP][l] = fence_now;
            if (die_vif[s].tx_valid[CH_REQ][l] === 1'b1) begin
              acb_msg_t m;
              longint key;
              m = die_vif[s].tx_msg[CH_REQ][l];
              key = txn_key(s, int'(m.txn));
              if (!m.granted && (!txn_issue.exists(key) || txn_end.exists(key))) begin
                txn_issue[key] = fence_now;
                txn_end.delete(key);
                txn_error.delete(key);
                txn_home[key] = env.route.home(m.addr);
              end
            end
            for (int slot = 0; slot < DIE_RSP_SLOTS; slot++) begin
              acb_msg_t m;
              longint key;
              if (die_vif[s].rx_rsp_valid[l][slot] !== 1'b1) continue;
              m = die_vif[s].rx_rsp_msg[l][slot];
              key = txn_key(s, int'(m.txn));
              if (txn_issue.exists(key) && !txn_end.exists(key) && m.opcode inside {OP_GRANT, OP_COMP}) begin
                txn_end[key] = fence_now;
                txn_error[key] = m.opcode == OP_COMP && m.resp == RESP_ERR;
                account(key);
              end
            end
          end
        end
      end
    endtask

    function int index_of(int own, int socket);
      return (socket - own - 1 + n) % n;
    endfunction

    task automatic expect_fence(int s, logic [31:0] want, string step);
      logic [31:0] data;
      env.apb_read(s, REG_FENCE, data);
      if (data != want) env.sb.fail($sformatf("%s: s%0d FENCE %h, expected %h", step, s, data, want));
    endtask

    task automatic expect_counter(int s, int addr, int want, string what);
      logic [31:0] data;
      env.apb_read(s, addr, data);
      if (data != want) env.sb.fail($sformatf("s%0d %s %0d, expected %0d", s, what, data, want));
    endtask

    task automatic expect_reg(int s, int addr, logic [31:0] want, string what);
      logic [31:0] data;
      env.apb_read(s, addr, data);
      if (data != want) env.sb.fail($sformatf("s%0d %s %h, expected %h", s, what, data, want));
    endtask

    // address and transaction fields of the logged error
    task automatic expect_log_fields(int s, longint la, logic [31:0] txn_field, string step);
      expect_reg(s, REG_ERROR_ADDR_LO, la[31:0], {step, ": ERROR_ADDR_LO"});
      expect_reg(s, REG_ERROR_ADDR_HI, 32'(la[39:32]), {step, ": ERROR_ADDR_HI"});
      expect_reg(s, REG_ERROR_TXN, txn_field, {step, ": ERROR_TXN"});
    endtask

    task automatic expect_log(int s, int code, int peer_index, string step);
      logic [31:0] data;
      env.apb_read(s, REG_ERROR_INFO, data);
      if (data[31] != 1'b1 || data[3:0] != code || data[9:8] != peer_index) begin
        env.sb.fail($sformatf("%s: s%0d ERROR_INFO %h, expected code %0d peer %0d", step, s, data, code, peer_index));
      end
    endtask

    task automatic clear_log(int s);
      env.apb_write(s, REG_ERROR_INFO, 32'h8000_0000);
    endtask

    task automatic wait_fence(int s, int p, int limit, string step);
      int waited;
      waited = 0;
      while (!env.fence_bits[s][p] && waited < limit) begin
        env.wait_cycles(16);
        waited += 16;
      end
      if (!env.fence_bits[s][p]) env.sb.fail($sformatf("%s: s%0d did not fence peer %0d within %0d cycles", step, s,
                                                       p, limit));
    endtask

    // silent peer in mid-traffic
    task automatic silent_peer();
      bit link_down;
      if (!$value$plusargs("SILENT=%d", silent_socket)) silent_socket = n - 1;
      link_down = $test$plusargs("LINK_DOWN");
      program_all_limits();
      limit_involved = expiry_cycles(limit_r, 1) + 128;
      limit_other = expiry_cycles(limit_s, 0) + TICK * hold_ticks() + 4096;
      env.random_lines(32);
      fork
        env.traffic(cfg.ops_per_agent);
      join_none
      env.wait_cycles(2000);
      silent_at = fence_now;
      measuring = 1;
      env.silence(silent_socket, link_down);
      $display("[test] s%0d silent at cycle %0d, link %s", silent_socket, silent_at, link_down ? "down" : "up");
      foreach (env.die[s]) while (env.die[s].cd.agents_live != 0) env.wait_cycles(16);
      env.drain(200000);
      foreach (txn_issue[key]) begin
        if (!txn_end.exists(key)) env.sb.fail($sformatf("s%0d id %h issued at cycle %0d never ended", key / 4096,
                                                        key % 4096, txn_issue[key]));
      end
      $display("[test] %0d transactions involving s%0d, %0d not; worst of the others %0d cycles, limit %0d", involved,
               silent_socket, others, worst_other, limit_other);
      $display("FIGURE silent_peer worst %0d cycles, limit %0d cycles", worst_involved, limit_involved);

      // fences, counts and log
      for (int s = 0; s < n; s++) begin
        int p;
        if (s == silent_socket) continue;
        p = index_of(s, silent_socket);
        expect_only(s, silent_socket, "silent peer");
        if (asked[s] || link_down) begin
          expect_fence(s, 1 << p, "silent peer");
          expect_counter(s, REG_FENCES + 4 * p, 1, "FENCES of the silent peer");
          expect_counter(s, REG_TIMEOUTS + 4 * p, link_down ? 0 : 1, "TIMEOUTS of the silent peer");
          expect_log(s, link_down ? ERROR_LINK_DOWN : ERROR_TIMEOUT, p, "silent peer");
        end
      end
    endtask

    task automatic expect_only(int s, int allowed, string step);
      logic [31:0] data;
      env.apb_read(s, REG_FENCE, data);
      if ((data & ~(32'd1 << index_of(s, allowed))) != 0) begin
        env.sb.fail($sformatf("%s: s%0d fenced a healthy peer, FENCE %h", step, s, data));
      end
    endtask

    // traffic without one socket
    task automatic traffic_except(int skip, int ops);
      for (int s = 0; s < n; s++) begin
        if (s == skip) continue;
        env.die[s].cd.lines = lines_without(env.die[s].cd.lines, skip);
        fork
          automatic int socket = s;
          env.die[socket].cd.traffic(ops);
        join_none
      end
      #1;
      foreach (env.die[s]) while (env.die[s].cd.agents_live != 0) env.wait_cycles(1);
    endtask

    // fenced owner of a Modified line
    task automatic fence_modified();
      longint x;
      longint fenced_at;
      int owner;
      int reader;
      int p;
      program_all_limits();
      x = line(0, 40);
      owner = 1;
      reader = 2;
      op(owner, OP_STORE, x);
      expect_state(owner, x, ST_M, "owner store");
      p = index_of(0, owner);

      // the home alone fences the owner, whose copies then go stale
      env.sb.broken[owner] = 1;
      env.mark_held(owner, 0, 1);
      env.sb.cut_pair(0, owner);
      clear_log(0);
      env.apb_write(0, REG_FENCE, 1 << p);
      fenced_at = fence_now;
      expect_fence(0, 1 << p, "fence write");
      expect_log(0, ERROR_FENCE, p, "fence write");
      expect_log_fields(0, 0, 0, "fence write");
      expect_counter(0, REG_FENCES + 4 * p, 1, "FENCES of the fenced owner");
      clear_log(0);

      // poisoned read, held until the Q-th tick after the fence
      env.sb.suspect.delete(x);
      env.sb.poisoned[x] = 1;
      op(reader, OP_LOAD, x);
      check_hold(fence_now - fenced_at, "read of the fenced owner's line");
      if (!env.die[reader].cd.poison.exists(x)) env.sb.fail("read of a line the fenced peer owned not poisoned");
      expect_log(0, ERROR_POISON, p, "poisoned line");
      expect_log_fields(0, x, 0, "poisoned line");
      op(3, OP_LOAD, x);
      op(0, OP_LOAD, x);
      expect_counter(0, REG_POISONED + 4 * p, 1, "POISONED of the fenced owner");
      clear_log(0);

      // records written after the fence
      op(reader, OP_STORE, line(0, 41));
      op(3, OP_LOAD, line(0, 41));
      expect_counter(0, REG_POISONED + 4 * p, 1, "POISONED after a clean line");
      env.random_lines(16);
      traffic_except(owner, 20);
    endtask

    // limit order and a silent holder
    task automatic dr8();
      logic [31:0] data;
      int s;
      int h;
      int f;
      longint x;
      bit err;
      int holder;
      int home;
      int reader;
      s = 0;
      clear_log(s);
      env.apb[s].write(REG_TIMEOUT_HN, 300, err);
      if (!err) env.sb.fail("TIMEOUT_HN of 300 taken with R 1024, F 64, T 4, S 16");
      env.apb_read(s, REG_TIMEOUT_HN, data);
      if (data != 64) env.sb.fail($sformatf("TIMEOUT_HN %0d after a refused write", data));
      expect_log(s, ERROR_REFUSED, 0, "refused limit");
      env.apb_read(s, REG_ERROR_ADDR_LO, data);
      if (data != REG_TIMEOUT_HN) env.sb.fail($sformatf("ERROR_ADDR_LO %h after a refused limit write", data));
      env.apb[s].write(REG_TIMEOUT_SNOOP, 64, err);
      if (!err) env.sb.fail("TIMEOUT_SNOOP equal to TIMEOUT_HN taken");
      env.apb[s].write(REG_TIMEOUT_HOME, 300, err);
      if (!err) env.sb.fail("TIMEOUT_HOME of 300 taken, below F + T + 4*(S + 2*H)");
      env.apb[s].write(REG_TIMEOUT_MARGIN, 32'h0004_0400, err);
      if (!err) env.sb.fail("TIMEOUT_MARGIN with F 1024 taken");
      env.apb_read(s, REG_ERROR_COUNT, data);
      if (data != 4) env.sb.fail($sformatf("ERROR_COUNT %0d after four refused writes", data));
      clear_log(s);
      program_all_limits();

      // the home fences the silent holder, and the reader never fences the home
      home = 1;
      holder = 3;
      reader = 0;
      x = line(home, 50);
      op(holder, OP_STORE, x);
      env.silence(holder, 0);
      op(reader, OP_LOAD, x);
      if (!env.die[reader].cd.poison.exists(x)) env.sb.fail("read of a line the silent peer owned not poisoned");
      wait_fence(home, index_of(home, holder), expiry_cycles(limit_s, 0) + 256, "home");
      expect_fence(home, 1 << index_of(home, holder), "home");
      expect_log(home, ERROR_TIMEOUT, index_of(home, holder), "home");
      expect_reg(home, REG_ERROR_ADDR_LO, x[31:0], "ERROR_ADDR_LO of the timed-out snoop");
      expect_reg(home, REG_ERROR_ADDR_HI, 32'(x[39:32]), "ERROR_ADDR_HI of the timed-out snoop");
      expect_counter(home, REG_TIMEOUTS + 4 * index_of(home, holder), 1, "TIMEOUTS of the silent peer");
      expect_counter(home, REG_POISONED + 4 * index_of(home, holder), 1, "POISONED of the silent peer");
      expect_fence(reader, 0, "reader");
      env.random_lines(16);
      traffic_except(holder, 20);
      for (int k = 0; k < n; k++) if (k != holder) expect_only(k, holder, "after traffic");
    endtask

    function automatic lines_queue lines_without(lines_queue pool, int home);
      lines_queue kept;
      foreach (pool[i]) if (env.route.home(pool[i]) != home) kept.push_back(pool[i]);
      return kept;
    endfunction

    // read parked behind a wait on a silent peer
    task automatic dr9();
      longint x;
      int home;
      int silent;
      int first;
      int parked;
      acb_hold hold;
      limit_s = 4;
      limit_h = 5;
      limit_r = 59;
      program_all_limits();
      home = 1;
      silent = 3;
      first = 2;
      parked = 0;
      x = line(home, 60);
      op(silent, OP_STORE, x);
      env.silence(silent, 0);

      // slow answer to the parked read's snoop
      hold = env.die[first].port.hold(CH_RSP, OP_SNP_RESP, x);
      fork
        op(first, OP_STORE, x);
        begin
          env.wait_cycles(100);
          op(parked, OP_LOAD, x);
        end
        begin
          while (!hold.caught) env.wait_cycles(1);
          env.wait_cycles(TICK * (limit_s - 1) - 500);
          env.die[first].port.release_hold(hold);
        end
      join
      expect_fence(home, 1 << index_of(home, silent), "home after the parked read");
      expect_counter(home, REG_TIMEOUTS + 4 * index_of(home, first), 0, "TIMEOUTS of the first reader");
      expect_counter(home, REG_TIMEOUTS + 4 * index_of(home, parked), 0, "TIMEOUTS of the parked reader");
      expect_fence(parked, 0, "parked reader");
      expect_fence(first, 0, "first reader");
    endtask

    // one bridge reset in mid-traffic
    task automatic dr10_peer();
      int victim;
      longint status_cycles;
      longint issued_at;
      longint took;
      longint x;
      logic [31:0] data;
      if (!$value$plusargs("SOCKET=%d", victim)) victim = 2;
      program_all_limits();
      env.random_lines(32);
      fork
        env.traffic(cfg.ops_per_agent);
      join_none
      env.wait_cycles(1500);

      // the reset bridge comes back with the reset limits, so it issues nothing until the short ones are written
      env.die[victim].cd.running = 0;
      bridge_reset(victim, status_cycles);
      if (status_cycles < 2) env.sb.fail($sformatf("rst_status high for %0d cycles only", status_cycles));
      program_limits(victim);

      // peers fence on link-down
      for (int s = 0; s < n; s++) begin
        if (s == victim) continue;
        wait_fence(s, index_of(s, victim), 2000, "peer of the reset bridge");
        expect_log(s, ERROR_LINK_DOWN, index_of(s, victim), "peer of the reset bridge");
        expect_counter(s, REG_FENCES + 4 * index_of(s, victim), 1, "FENCES of the reset bridge");
      end

      // registers and poisoned snoop
      expect_fence(victim, 0, "reset bridge");
      expect_counter(victim, REG_STATUS, 1, "STATUS of the reset bridge");
      x = env.line_at(victim, 0, 900);
      env.die[victim].hn.bridge_state[x] = ST_M;
      env.sb.poisoned[x] = 1;
      op(victim, OP_LOAD, x);
      if (!env.die[victim].cd.poison.exists(x)) env.sb.fail("snoop missing the swept filter not poisoned");

      // requests ended by remote-home timers
      fork
        expect_no_flits_to(victim, 8000, "reset bridge waiting on its peers");
      join_none
      issued_at = fence_now;
      for (int k = 0; k < n - 1; k++) begin
        fork
          automatic int h = peer(victim, k);
          env.die[victim].cd.error_request(2 + k, OP_RD_SHARED, line(h, 300 + h));
        join_none
      end
      #1;
      while (env.die[victim].cd.active_ops != 0) env.wait_cycles(16);
      took = fence_now - issued_at;
      if (took <= earliest_expiry(limit_r, 1) || took > expiry_cycles(limit_r, 1) + 256) begin
        env.sb.fail($sformatf("requests of the reset bridge ended %0d cycles after issue, remote-home wait %0d to %0d",
                              took, earliest_expiry(limit_r, 1), expiry_cycles(limit_r, 1)));
      end
      for (int p = 0; p < n - 1; p++) begin
        wait_fence(victim, p, 4000, "reset bridge");
        expect_counter(victim, REG_FENCES + 4 * p, 1, "FENCES of the reset bridge's peer");
        expect_counter(victim, REG_TIMEOUTS + 4 * p, 1, "TIMEOUTS of the reset bridge's peer");
      end
      expect_fence(victim, (1 << (n - 1)) - 1, "reset bridge after its timers");
      env.apb_read(victim, REG_ERROR_INFO, data);
      if (data[31] != 1'b1 || data[3:0] != ERROR_TIMEOUT) begin
        env.sb.fail($sformatf("reset bridge: ERROR_INFO %h, expected a timeout", data));
      end
      env.apb_write(victim, REG_CTRL, 1);
    endtask

    // reset of one bridge
    task automatic bridge_reset(int s, output longint status_cycles);
      foreach (env.die[k]) if (k != s) env.mark_held(k, s);
      env.mark_held(s, -1, 1);
      foreach (env.die[s].hn.bridge_state[la]) env.sb.mark_lost(la);
      env.sb.isolate(s);
      @(negedge die_vif[s].clk);
      die_vif[s].rst_n = 1'b0;
      env.wait_cycles(20);
      @(negedge die_vif[s].clk);
      die_vif[s].rst_n = 1'b1;
      status_cycles = 0;
      while (die_vif[s].rst_status !== 1'b0) begin
        @(posedge die_vif[s].clk);
        status_cycles++;
        if (env.die[s].port.tx_credit[CH_REQ][0] != 0) env.sb.fail("credit advertised before the sweep ended");
      end
      env.fence_bits[s] = '0;
      env.die[s].cd.dropped_home = '{default: 0};
    endtask

    // failed link between home and reader
    task automatic r2_2();
      longint x;
      int a;
      int b;
      int c;
      longint fenced_at;
      limit_r = 59;
      program_all_limits();
      a = 0;
      b = 1;
      c = 2;
      x = line(a, 70);
      op(c, OP_LOAD, x);
      op(b, OP_LOAD, x);
      expect_state(c, x, ST_S, "C reads");
      env.cut_link(a, c);
      fenced_at = fence_now;
      wait_fence(a, index_of(a, c), 256, "home");
      wait_fence(c, index_of(c, a), 512, "C");
      expect_log(a, ERROR_LINK_DOWN, index_of(a, c), "home");
      expect_log(c, ERROR_LINK_DOWN, index_of(c, a), "C");
      if (env.die[c].cd.state_of(x) != ST_I) env.sb.fail("C kept its copy after the fence interrupt");

      // write after the hold
      op(b, OP_STORE, x);
      check_hold(fence_now - fenced_at, "B's write of a held line");
      env.die[c].cd.error_request(3, OP_RD_SHARED, x);
      op(3, OP_LOAD, x);
      expect_state(c, x, ST_I, "C after B's write");
    endtask

    // grant never acknowledged
    task automatic r2_3();
      longint x;
      int home;
      int grantee;
      int reader;
      acb_hold hold;
      program_all_limits();
      home = 0;
      grantee = 1;
      reader = 2;
      x = line(home, 80);
      hold = env.die[grantee].port.hold(CH_RSP, OP_ACK, x);
      fork
        op(grantee, OP_STORE, x);
      join_none
      while (!hold.caught) env.wait_cycles(1);
      env.sb.broken[grantee] = 1;
      env.mark_held(grantee, home, 1);
      env.sb.cut_pair(home, grantee);
      op(reader, OP_LOAD, x);

      // The read took its home entry before the fence, so the fence does not hold it.
      begin
        longint took;
        took = env.die[home].port.cycle - env.fence_seen[home][index_of(home, grantee)];
        if (took > HOLD_SERVICE) begin
          env.sb.fail($sformatf("read after a silent grantee, which arrived before the fence, ended %0d cycles after it",
                                took));
        end
        $display("[test] read after a silent grantee ended %0d cycles after the fence", took);
      end
      if (!env.die[reader].cd.poison.exists(x)) env.sb.fail("read after a silent grantee not poisoned");
      expect_fence(home, 1 << index_of(home, grantee), "home");
      expect_log(home, ERROR_TIMEOUT, index_of(home, grantee), "home");
      expect_reg(home, REG_ERROR_ADDR_LO, x[31:0], "ERROR_ADDR_LO of the timed-out ACK");
      expect_reg(home, REG_ERROR_ADDR_HI, 32'(x[39:32]), "ERROR_ADDR_HI of the timed-out ACK");
      expect_counter(home, REG_TIMEOUTS + 4 * index_of(home, grantee), 1, "TIMEOUTS of the grantee");
      expect_counter(home, REG_POISONED + 4 * index_of(home, grantee), 1, "POISONED of the grantee");
      env.die[grantee].port.release_hold(hold);
      env.wait_cycles(200);
    endtask

    // writeback data that never follows the home's WR_GO
    task automatic write_data_timeout();
      longint x;
      longint wr_go_at;
      longint fenced_at;
      longint took;
      logic [TXN_W-1:0] home_entry;
      bit seen;
      int home;
      int writer;
      int reader;
      int agent;
      int p;
      acb_hold to_hn;
      program_all_limits();
      home = 0;
      writer = 1;
      reader = n - 1;
      agent = 7;
      p = index_of(home, writer);
      x = line(home, 110);
      op(writer, OP_STORE, x);
      expect_state(writer, x, ST_M, "writer stores");
      for (int s = 0; s < n; s++) clear_log(s);

      // the CD's beats are kept at the writer's die port, so its bridge has nothing to send
      to_hn = env.die[home].port.hold(CH_REQ, OP_WB_DIRTY, x, 0, 1);
      env.die[writer].port.keep_agent = agent;
      fork
        wait_wr_go(home, writer, x, 4000, home_entry, seen);
        fork_op(writer, OP_EVICT, x, agent);
      join
      if (!seen) begin
        env.sb.fail("the home sent no WR_GO for the writeback");
        return;
      end
      wr_go_at = env.die[home].port.cycle;
      env.sb.broken[writer] = 1;
      env.mark_held(writer, home, 1);
      env.sb.cut_pair(home, writer);

      // the home times the data out on S and fences the writer
      wait_fence(home, p, expiry_cycles(limit_s, 0) + 256, "home");
      fenced_at = fence_now;
      took = env.fence_seen[home][p] - wr_go_at;
      $display("[test] writer fenced %0d cycles after the home's WR_GO left", took);
      if (took + 32 <= earliest_expiry(limit_s, 0) || took > expiry_cycles(limit_s, 0)) begin
        env.sb.fail($sformatf("writer fenced %0d cycles after the WR_GO, write-data wait %0d to %0d", took,
                              earliest_expiry(limit_s, 0), expiry_cycles(limit_s, 0)));
      end
      if (env.die[writer].port.kept_beats.size() != 2) begin
        env.sb.fail($sformatf("%0d beats of the writeback kept at the writer's port", env.die[writer].port.kept_beats.size()));
      end
      expect_fence(home, 1 << p, "home");
      expect_log(home, ERROR_TIMEOUT, p, "home");
      expect_log_fields(home, x, 32'(home_entry), "write-data timeout");
      expect_counter(home, REG_ERROR_COUNT, 1, "ERROR_COUNT after the write-data timeout");
      expect_counter(home, REG_TIMEOUTS + 4 * p, 1, "TIMEOUTS of the writer");
      expect_counter(home, REG_FENCES + 4 * p, 1, "FENCES of the writer");
      for (int s = 0; s < n; s++) if (s != home) expect_fence(s, 0, "sockets other than the home");
      clear_log(home);

      // late beats are dropped at the home, and the writer's own fence ends the writeback
      env.die[writer].port.keep_agent = -1;
      foreach (env.die[writer].port.kept_beats[i]) env.die[writer].port.tx_beats.push_back(env.die[writer].port.kept_beats[i]);
      env.die[writer].port.kept_beats.delete();
      env.wait_cycles(200);
      env.apb_write(writer, REG_FENCE, 1 << index_of(writer, home));
      wait_ops(TICK * 4, "writeback of the fenced writer");
      if (to_hn.caught) env.sb.fail("writeback of a timed-out write reached the HN");
      env.die[home].port.release_hold(to_hn);

      // the record still names the writer as owner
      env.sb.mark_poisoned(x);
      op(reader, OP_LOAD, x);
      check_hold(fence_now - fenced_at, "read of the fenced writer's line");
      if (!env.die[reader].cd.poison.exists(x)) env.sb.fail("read of the line of a timed-out writeback not poisoned");
      expect_log(home, ERROR_POISON, p, "poisoned line");
      expect_log_fields(home, x, 0, "poisoned line");
      expect_counter(home, REG_POISONED + 4 * p, 1, "POISONED of the writer");
      env.random_lines(16);
      traffic_except(writer, 20);
      for (int s = 0; s < n; s++) if (s != writer) expect_only(s, writer, "after traffic");
    endtask

    // the first WR_GO of a line on the link from the home to the writer
    task automatic wait_wr_go(int home, int writer, longint la, int limit, output logic [TXN_W-1:0] rtxn,
                              output bit seen);
      int k;
      k = env.link_index(home, writer);
      seen = 0;
      rtxn = '0;
      for (int t = 0; t < limit && !seen; t++) begin
        acb_flit_t f;
        @(posedge die_vif[0].clk);
        if (link_vif[k].up !== 1'b1 || link_vif[k].tx_valid !== 1'b1 || link_vif[k].tx_ready !== 1'b1) continue;
        f = link_vif[k].tx_flit;
        for (int i = 0; i < FLIT_SLOTS; i++) begin
          acb_msg_t m;
          if (!flit_slot_valid(f, i)) continue;
          m = flit_slot_msg(f, i);
          if (m.opcode == OP_WR_GO && longint'(m.addr) == la) begin
            rtxn = m.rtxn;
            seen = 1;
          end
        end
      end
    endtask

    // An upgrade whose COMP is never acknowledged, with every link up. The home times out the
    // grantee, and a read parked behind the upgrade completes without fencing the home.
    task automatic fence_silent_ack();
      longint x;
      longint caught_at;
      longint took;
      int home;
      int grantee;
      int reader;
      int p;
      acb_hold hold;
      acb_link_hold upgrade;
      program_all_limits();
      home = 0;
      grantee = 1;
      reader = 2;
      p = index_of(home, grantee);
      x = line(home, 84);
      cfg.rd_unique_upgrade_pct = 0;
      op(reader, OP_LOAD, x);
      op(grantee, OP_LOAD, x);
      expect_state(grantee, x, ST_S, "shared copy before the upgrade");
      clear_log(home);

      upgrade = env.links[env.link_index(grantee, home)].hold(OP_CLEAN_UNIQUE, x);
      hold = env.die[grantee].port.hold(CH_RSP, OP_ACK, x);
      fork
        op(grantee, OP_STORE, x);
      join_none
      for (int t = 0; t < 2000 && upgrade.item == null; t++) env.wait_cycles(1);
      if (upgrade.item == null) $fatal(1, "CLEAN_UNIQUE of %h never reached the link", x);
      env.links[env.link_index(grantee, home)].release_hold(upgrade);
      while (!hold.caught) env.wait_cycles(1);
      caught_at = env.die[home].port.cycle;
      if (env.die[grantee].cd.state_of(x) != ST_M) env.sb.fail("upgrade did not complete with its COMP");
      env.sb.broken[grantee] = 1;
      env.mark_held(grantee, home, 1);
      env.sb.cut_pair(home, grantee);

      op(reader, OP_LOAD, x);
      took = env.fence_seen[home][p] - caught_at;
      if (!env.fence_bits[home][p]) begin
        env.sb.fail("home did not fence the grantee of the unacknowledged upgrade");
      end else if (took > expiry_cycles(limit_s, 0)) begin
        env.sb.fail($sformatf("grantee fenced %0d cycles after its COMP, limit %0d", took, expiry_cycles(limit_s, 0)));
      end
      $display("[test] grantee fenced %0d cycles after its COMP reached the die", took);
      if (!env.die[reader].cd.poison.exists(x)) env.sb.fail("read after an unacknowledged upgrade not poisoned");
      expect_fence(home, 1 << p, "home");
      expect_log(home, ERROR_TIMEOUT, p, "home");
      expect_reg(home, REG_ERROR_ADDR_LO, x[31:0], "ERROR_ADDR_LO of the timed-out ACK");
      expect_reg(home, REG_ERROR_ADDR_HI, 32'(x[39:32]), "ERROR_ADDR_HI of the timed-out ACK");
      expect_counter(home, REG_TIMEOUTS + 4 * p, 1, "TIMEOUTS of the grantee");
      expect_counter(home, REG_FENCES + 4 * p, 1, "FENCES of the grantee");
      expect_fence(reader, 0, "reader");
      for (int s = 0; s < n; s++) if (s != home && s != grantee) expect_fence(s, 0, "sockets other than the home");
      env.die[grantee].port.release_hold(hold);
      env.wait_cycles(200);
    endtask

    // second fence during a hold, with a hold close to the remote-home limit
    task automatic r4_3();
      longint x;
      longint fenced_at;
      longint took;
      int a;
      int b;
      int c;
      int d;
      limit_s = 2;
      limit_h = 3;
      limit_f = 1;
      limit_t = 1;
      limit_r = 100;
      program_all_limits();
      cfg.watchdog = 200000;
      a = 0;
      b = 1;
      c = 2;
      d = 3;
      x = line(a, 95);
      op(b, OP_LOAD, x);
      op(c, OP_LOAD, x);
      expect_state(b, x, ST_S, "B reads");
      expect_state(c, x, ST_S, "C reads");

      // D's read is held for B, and C is fenced late in that hold
      env.cut_link(a, b);
      fenced_at = fence_now;
      wait_fence(a, index_of(a, b), 256, "home");
      fork
        op(d, OP_LOAD, x);
        begin
          env.wait_cycles((hold_ticks() - 5) * TICK);
          env.sb.broken[c] = 1;
          env.mark_held(c, a, 1);
          env.sb.cut_pair(a, c);
          env.apb_write(a, REG_FENCE, 1 << index_of(a, c));
        end
      join
      took = fence_now - fenced_at;
      check_hold(took, "D's read held for B and then C");
      expect_state(d, x, ST_E, "D reads a line whose other holders are fenced");
      expect_fence(d, 0, "D");
      expect_counter(d, REG_TIMEOUTS + 4 * index_of(d, a), 0, "TIMEOUTS of the home at D");
      expect_fence(a, (1 << index_of(a, b)) | (1 << index_of(a, c)), "home");
    endtask

    // peer read of a line whose on-die snoop is held
    task automatic r4_4();
      longint x;
      longint fenced_at;
      int a;
      int b;
      int c;
      program_all_limits();
      a = 0;
      b = 1;
      c = 2;
      x = line(a, 97);
      op(b, OP_LOAD, x);
      op(3, OP_LOAD, x);
      expect_state(b, x, ST_S, "B reads");
      env.cut_link(a, b);
      fenced_at = fence_now;
      wait_fence(a, index_of(a, b), 256, "home");
      clear_log(a);

      // the local store's snoop is held for B, and C reads behind it
      fork
        begin
          op(a, OP_STORE, x);
          check_hold(fence_now - fenced_at, "local store snooping a held line");
        end
        begin
          env.wait_cycles(2 * TICK);
          op(c, OP_LOAD, x);
          check_hold(fence_now - fenced_at, "C's read behind the held snoop");
        end
      join
      if (state(c, x) == ST_I) env.sb.fail("C's read behind the held snoop left no copy");
      expect_counter(a, REG_ERROR_COUNT, 0, "ERROR_COUNT of the home after the hold");
      expect_fence(c, 0, "C");
    endtask

    // owner fenced between the beats of its answer
    task automatic r4_5();
      longint x;
      int a;
      int b;
      int c;
      int p;
      acb_hold hold;
      acb_beat_t second;
      logic [31:0] data;
      limit_s = 4;
      limit_h = 5;
      limit_r = 62;
      program_all_limits();
      a = 0;
      b = 1;
      c = 2;
      p = index_of(a, b);
      x = line(a, 90);
      op(b, OP_STORE, x);
      expect_state(b, x, ST_M, "B stores");

      // the poison of code 7 would be cleared by the fence interrupt, so its interrupt stays off
      clear_log(a);
      env.apb_write(a, REG_IRQ_ENABLE, 32'hBF);

      // B's answer leaves with its first beat only
      hold = env.die[b].port.hold(CH_RSP, OP_SNP_RESP, x);
      fork
        op(c, OP_LOAD, x);
        begin
          while (!hold.caught || hold.beats.size() < 2) env.wait_cycles(1);
          if (!hold.msg.data_follows) env.sb.fail("B answered without data");
          second = hold.beats.pop_back();
          env.die[b].port.release_hold(hold);
          env.wait_cycles(400);
          env.sb.broken[b] = 1;
          env.mark_held(b, a, 1);
          env.sb.cut_pair(a, b);
          env.sb.mark_poisoned(x);
          env.apb_write(a, REG_FENCE, 1 << p);
          env.die[b].port.tx_beats.push_back(second);
        end
      join
      if (!env.die[c].cd.poison.exists(x)) env.sb.fail("read answered by a fenced owner's partial data not poisoned");
      expect_fence(a, 1 << p, "home");
      expect_log(a, ERROR_FENCE, p, "home");
      expect_counter(a, REG_POISONED + 4 * p, 1, "POISONED of the fenced owner");
      expect_counter(a, REG_ERROR_COUNT, 2, "ERROR_COUNT after the fence and the poison");
      env.apb_read(a, REG_IRQ_STATUS, data);
      if (data[ERROR_POISON-1] != 1'b1) env.sb.fail($sformatf("IRQ_STATUS %h without the poison bit", data));
      env.apb_write(a, REG_IRQ_ENABLE, 32'hFF);

      // poisoned once
      op(3, OP_LOAD, x);
      op(0, OP_LOAD, x);
      expect_counter(a, REG_POISONED + 4 * p, 1, "POISONED after later reads");
    endtask

    // bad flit from one peer
    task automatic protocol_error();
      string kind;
      acb_flit_t flit;
      acb_msg_t m;
      acb_link_hold request_hold;
      acb_hold hn_hold;
      longint la;
      int victim;
      int offender;
      int p;
      if (!$value$plusargs("KIND=%s", kind)) kind = "opcode";
      program_all_limits();
      victim = 0;
      offender = n - 1;
      p = index_of(victim, offender);
      env.random_lines(24);
      cfg.ops_per_agent = 20;
      env.traffic(cfg.ops_per_agent);
      env.drain();
      clear_log(victim);
      flit = '0;
      flit.hdr.kind = FLIT_MSG;
      m = new_msg(OP_COMP, 5, line(offender, 90), 1);
      m.src_socket = SOCKET_W'(offender);
      m.dst_socket = SOCKET_W'(victim);
      case (kind)
        "opcode": begin
          m.opcode = acb_opcode_e'(6'h3F);
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
        end
        "class": begin
          m.opcode = OP_CREDIT_GRANT;
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
        end
        "credit": begin
          if (env.links[env.link_index(victim, offender)].credits[VC_REQ] != LINK_CREDITS_REQ) begin
            env.sb.fail("request credits of the idle link not full before the overflow");
          end
          flit.hdr.credit.req = 3'd7;
        end
        "idle": begin
          m.opcode = OP_GRANT;
          m.state = ST_S;
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
        end
        // answers and a beat that pass the unpacker's checks and name an idle entry of slice 0
        "idle_rt": begin
          m.txn = TXN_W'((int'(UNIT_RT) << (TXN_W - 2)) | 5);
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
        end
        "idle_ack": begin
          m.opcode = OP_ACK;
          m.txn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
        end
        "idle_snp": begin
          m.opcode = OP_SNP_RESP;
          m.txn = TXN_W'((int'(UNIT_SNP) << (TXN_W - 2)) | 5);
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
        end
        "idle_beat": begin
          acb_beat_t b;
          b = new_beat((int'(UNIT_RT) << (TXN_W - 2)) | 5, 1, 0, '0, 0);
          flit.hdr.kind = FLIT_DATA;
          flit.hdr.tag = b.tag;
          flit.hdr.grant.valid = 1'b1;
          flit.hdr.grant.state = ST_S;
          flit.body = b.data;
        end
        // a response or beat that names a waiting requester entry of another kind or beat
        // a read's GRANT rides on beat 0, so the GRANT with data names the writeback there
        "grant_write": begin
          acb_beat_t b;
          open_entry(victim, offender, OP_STORE, OP_WB_DIRTY, line(offender, 91), request_hold);
          b = new_beat(int'(request_hold.item.msg.txn), 6, 0, line_beat(request_hold.la, 0, 0), 0);
          flit.hdr.kind = FLIT_DATA;
          flit.hdr.tag = b.tag;
          flit.hdr.grant.valid = 1'b1;
          flit.hdr.grant.state = ST_S;
          flit.hdr.grant.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          flit.body = b.data;
          spend_injected(victim, offender, 0, 1);
        end
        "wr_go_read": begin
          open_entry(victim, offender, OP_LOAD, OP_RD_SHARED, line(offender, 92), request_hold);
          m.opcode = OP_WR_GO;
          m.addr = request_hold.la;
          m.txn = request_hold.item.msg.txn;
          m.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
          spend_injected(victim, offender, 1, 0);
        end
        "beat_repeat": begin
          acb_beat_t b;
          acb_flit_t first;
          open_entry(victim, offender, OP_LOAD, OP_RD_SHARED, line(offender, 93), request_hold);
          m.opcode = OP_GRANT;
          m.state = ST_S;
          m.data_follows = 1'b1;
          m.addr = request_hold.la;
          m.txn = request_hold.item.msg.txn;
          m.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          b = new_beat(int'(m.txn), 6, 0, line_beat(request_hold.la, env.sb.latest_of(request_hold.la), 0), 0);
          first = '0;
          first.hdr.kind = FLIT_DATA;
          first.hdr.hdr_valid[0] = 1'b1;
          first.hdr.hdr_msg[0] = m;
          first.hdr.tag = b.tag;
          first.body = b.data;
          flit.hdr.kind = FLIT_DATA;
          flit.hdr.tag = b.tag;
          flit.body = b.data;

          spend_injected(victim, offender, 1, 2);
          env.links[env.link_index(offender, victim)].inject.push_back(first);
        end
        // a GRANT message is refused whatever it names
        "grant_bare_write": begin
          open_entry(victim, offender, OP_STORE, OP_WB_DIRTY, line(offender, 94), request_hold);
          m.opcode = OP_GRANT;
          m.state = ST_S;
          m.addr = request_hold.la;
          m.txn = request_hold.item.msg.txn;
          m.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
          spend_injected(victim, offender, 1, 0);
        end
        // A GRANT travels only with beat 0, so the unpacker refuses a GRANT message with or without
        // data_follows. The read it names must end with COMP RESP_ERR, as a read of a fenced home.
        "grant_bare_read": begin
          open_error_read(victim, offender, OP_RD_SHARED, line(offender, 95), request_hold);
          m.opcode = OP_GRANT;
          m.state = ST_S;
          m.data_follows = $test$plusargs("DATA_FOLLOWS");
          m.addr = request_hold.la;
          m.txn = request_hold.item.msg.txn;
          m.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
          spend_injected(victim, offender, 1, 0);
        end
        // A healthy home answers a read with COMP RESP_OK only for a CLEAN_UNIQUE that is still
        // present, so the COMP names no waiting entry. The read ends as a read of a fenced home.
        "comp_ok_read": begin
          acb_opcode_e opcode;
          opcode = read_plusarg(kind);
          if (opcode == OP_CLEAN_UNIQUE) $fatal(1, "comp_ok_read: a CLEAN_UNIQUE takes COMP RESP_OK");
          open_read_of(victim, offender, opcode, 95, request_hold);
          m.opcode = OP_COMP;
          m.resp = RESP_OK;
          m.state = ST_M;
          m.addr = request_hold.la;
          m.txn = request_hold.item.msg.txn;
          m.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
          spend_injected(victim, offender, 1, 0);
        end
        // Beat 0 of the read, its GRANT tag with RESP_ERR or with a state the read is never granted,
        // after a healthy beat 1 under +BEAT1_FIRST. The read ends as a read of a fenced home.
        "grant_tag_err", "grant_tag_state": begin
          acb_beat_t b;
          acb_flit_t first;
          bit beat1_first;
          acb_opcode_e opcode;
          acb_state_e state;
          logic [7:0] granted;
          opcode = read_plusarg(kind);
          state = state_plusarg(kind, opcode);
          granted = granted_states(opcode);
          if (granted[state] != (kind == "grant_tag_err")) begin
            $fatal(1, "%s: %s with a GRANT of state %0d", kind, opcode.name(), state);
          end
          open_read_of(victim, offender, opcode, 99, request_hold);
          b = new_beat(int'(request_hold.item.msg.txn), 6, 0,
                       line_beat(request_hold.la, env.sb.latest_of(request_hold.la), 0), 0);
          flit.hdr.kind = FLIT_DATA;
          flit.hdr.tag = b.tag;
          flit.hdr.grant.valid = 1'b1;
          flit.hdr.grant.state = state;
          flit.hdr.grant.resp = kind == "grant_tag_err" ? RESP_ERR : RESP_OK;
          flit.hdr.grant.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          flit.body = b.data;

          beat1_first = $test$plusargs("BEAT1_FIRST");
          if (beat1_first) begin
            b = new_beat(int'(request_hold.item.msg.txn), 6, 1,
                         line_beat(request_hold.la, env.sb.latest_of(request_hold.la), 1), 0);
            first = '0;
            first.hdr.kind = FLIT_DATA;
            first.hdr.tag = b.tag;
            first.body = b.data;
            spend_injected(victim, offender, 0, 1);
            env.links[env.link_index(offender, victim)].inject.push_back(first);
            env.wait_cycles(300);
            expect_fence(victim, 0, "beat 1 ahead of beat 0");
          end
          spend_injected(victim, offender, 0, 1);
        end
        // A healthy home completes a CLEAN_UNIQUE that is still present with COMP RESP_OK of state E
        // or M. Any other state, or a resp of 2 or 3 (+RESP), names no waiting entry, and the
        // upgrade ends as one of a fenced home.
        "comp_state": begin
          acb_state_e state;
          acb_resp_e resp;
          logic [7:0] granted;
          int value;
          if (!$value$plusargs("RESP=%d", value)) value = int'(RESP_OK);
          resp = acb_resp_e'(2'(value));
          state = state_plusarg(kind, OP_CLEAN_UNIQUE);
          granted = granted_states(OP_CLEAN_UNIQUE);
          if (resp == RESP_OK && granted[state]) begin
            $fatal(1, "%s: COMP RESP_OK of state %0d completes a CLEAN_UNIQUE", kind, state);
          end
          if (resp == RESP_ERR) $fatal(1, "%s: COMP RESP_ERR ends a CLEAN_UNIQUE", kind);
          open_read_of(victim, offender, OP_CLEAN_UNIQUE, 104, request_hold);
          m.opcode = OP_COMP;
          m.resp = resp;
          m.state = state;
          m.addr = request_hold.la;
          m.txn = request_hold.item.msg.txn;
          m.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
          spend_injected(victim, offender, 1, 0);
        end
        // A beat reaches the requester tracker a cycle after a message of the same flit, so beat 1
        // goes a flit ahead of the COMP and both name the read in one cycle.
        "comp_beat1": begin
          acb_beat_t b;
          acb_flit_t first;
          open_error_read(victim, offender, OP_RD_SHARED, line(offender, 98), request_hold);
          b = new_beat(int'(request_hold.item.msg.txn), 6, 1,
                       line_beat(request_hold.la, env.sb.latest_of(request_hold.la), 1), 0);
          first = '0;
          first.hdr.kind = FLIT_DATA;
          first.hdr.tag = b.tag;
          first.body = b.data;
          m.opcode = OP_COMP;
          m.resp = RESP_ERR;
          m.state = ST_I;
          m.addr = request_hold.la;
          m.txn = request_hold.item.msg.txn;
          m.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
          spend_injected(victim, offender, 1, 1);
          env.links[env.link_index(offender, victim)].inject.push_back(first);
        end
        // beat 1 ahead of beat 0 is taken, and a second beat 1 names no waiting entry
        "beat1_repeat": begin
          acb_beat_t b;
          acb_flit_t first;
          open_entry(victim, offender, OP_LOAD, OP_RD_SHARED, line(offender, 96), request_hold);
          b = new_beat(int'(request_hold.item.msg.txn), 6, 1,
                       line_beat(request_hold.la, env.sb.latest_of(request_hold.la), 1), 0);
          first = '0;
          first.hdr.kind = FLIT_DATA;
          first.hdr.tag = b.tag;
          first.body = b.data;
          spend_injected(victim, offender, 0, 2);
          env.links[env.link_index(offender, victim)].inject.push_back(first);
          env.wait_cycles(300);
          expect_fence(victim, 0, "beat 1 ahead of beat 0");
          expect_counter(victim, REG_ERROR_COUNT, 0, "ERROR_COUNT after beat 1 ahead of beat 0");
          flit = first;
        end
        "beat1_first": begin
          beat_order(victim, offender);
          return;
        end
        // beat 0 of read data carries the GRANT tag, and no other beat does
        "grant_beat1": begin
          acb_beat_t b;
          open_error_read(victim, offender, OP_RD_SHARED, line(offender, 102), request_hold);
          b = new_beat(int'(request_hold.item.msg.txn), 6, 1,
                       line_beat(request_hold.la, env.sb.latest_of(request_hold.la), 1), 0);
          flit.hdr.kind = FLIT_DATA;
          flit.hdr.tag = b.tag;
          flit.hdr.grant.valid = 1'b1;
          flit.hdr.grant.state = ST_S;
          flit.hdr.grant.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 5);
          flit.body = b.data;
          spend_injected(victim, offender, 0, 1);
        end
        "grant_missing": begin
          acb_beat_t b;
          open_error_read(victim, offender, OP_RD_SHARED, line(offender, 103), request_hold);
          b = new_beat(int'(request_hold.item.msg.txn), 6, 0,
                       line_beat(request_hold.la, env.sb.latest_of(request_hold.la), 0), 0);
          flit.hdr.kind = FLIT_DATA;
          flit.hdr.tag = b.tag;
          flit.body = b.data;
          spend_injected(victim, offender, 0, 1);
        end
        "credit_messages": fill_request_fifo(victim, offender, flit, hn_hold);
        "snp_state": refuse_snoop_state(victim, offender, flit);
        default: $fatal(1, "unknown protocol error kind %s", kind);
      endcase
      env.sb.broken[offender] = 1;
      env.mark_held(offender, victim, 1);
      env.mark_held(victim, offender);
      env.sb.cut_pair(victim, offender);
      env.links[env.link_index(offender, victim)].inject.push_back(flit);
      wait_fence(victim, p, 256, "protocol error");
      if (hn_hold != null) env.die[victim].port.release_hold(hn_hold);
      expect_fence(victim, 1 << p, "protocol error");
      expect_log(victim, kind == "snp_state" ? ERROR_SNP_STATE : ERROR_PROTOCOL, p, "protocol error");
`ifdef ACB_COVERAGE
      env.cov.protocol_error(kind);
`endif
      expect_log_fields(victim, 0, 0, "protocol error");
      if (kind == "snp_state") snoop_state_outcome(victim, offender);
      else expect_counter(victim, REG_ERROR_COUNT, 1, "ERROR_COUNT after one bad flit");
      expect_counter(victim, REG_FENCES + 4 * p, 1, "FENCES of the offender");
      for (int s = 1; s < n; s++) if (s != offender) expect_fence(s, 0, "other sockets");

      if (request_hold != null) begin
        env.links[env.link_index(victim, offender)].release_hold(request_hold);
        wait_ops(TICK * 8, "request of the fenced entry");
      end

      // traffic of the others
      traffic_except(offender, cfg.ops_per_agent);
      for (int s = 1; s < n; s++) if (s != offender) expect_fence(s, 0, "other sockets after traffic");
    endtask

    // refused SNP_RESP states
    acb_opcode_e snoop_sent;
    acb_state_e snoop_refused;
    longint snoop_line;
    int snoop_reader;
    bit snoop_owner;

    // states a snoop's answer may carry, from the specification's snoop table
    function automatic logic [7:0] answer_states(acb_opcode_e snoop);
      case (snoop)
        OP_SNP_SHARED: return (8'd1 << ST_O) | (8'd1 << ST_S) | (8'd1 << ST_I);
        OP_SNP_UNIQUE, OP_SNP_INV: return 8'd1 << ST_I;
        default: return 8'd0;
      endcase
    endfunction

    // The home's snoop of the offender is answered with a state its snoop does not allow (+SNOOP,
    // +STATE). The offender's own answer is kept on the link, and a copy with the refused state is
    // injected in its place. SNP_SHARED goes to the owner after an E grant, SNP_UNIQUE and SNP_INV
    // to a sharer after an S grant. The snoop comes from the home's own die, or from a read of
    // socket 1 under +BY_PEER, and SNP_INV from the offender's reads over its own records.
    task automatic refuse_snoop_state(int victim, int offender, output acb_flit_t flit);
      acb_link_model link;
      acb_link_hold answers[$];
      acb_link_hold caught;
      acb_msg_t m;
      string name;
      logic [7:0] allowed;
      link = env.links[env.link_index(offender, victim)];
      if (!$value$plusargs("SNOOP=%s", name)) name = "SNP_SHARED";
      case (name)
        "SNP_SHARED": snoop_sent = OP_SNP_SHARED;
        "SNP_UNIQUE": snoop_sent = OP_SNP_UNIQUE;
        "SNP_INV": snoop_sent = OP_SNP_INV;
        default: $fatal(1, "snp_state: unknown snoop %s", name);
      endcase
      snoop_refused = state_plusarg("snp_state", OP_NOP);
      allowed = answer_states(snoop_sent);
      if (allowed[snoop_refused]) $fatal(1, "snp_state: %s may be answered with state %0d", name, snoop_refused);
      snoop_owner = snoop_sent == OP_SNP_SHARED;
      snoop_reader = $test$plusargs("BY_PEER") && n > 2 ? 1 : victim;
      cfg.hn_exclusive_pct = snoop_owner ? 100 : 0;
      cfg.hn_snp_inv_pct = 0;

      if (snoop_sent == OP_SNP_INV) begin
        // new lines of one set until an eviction snoops one of the offender's records
        for (int k = 0; k < 4 * cfg.sf_ways && caught == null; k++) begin
          longint la;
          la = set_line(victim, 30, k);
          answers.push_back(link.hold(OP_SNP_RESP, la));
          op(offender, OP_LOAD, la, 2);
          env.wait_cycles(400);
          foreach (answers[i]) if (answers[i].item != null) caught = answers[i];
        end
        foreach (answers[i]) if (answers[i] != caught) link.release_hold(answers[i]);
      end else begin
        snoop_line = line(victim, 110);
        op(offender, OP_LOAD, snoop_line, 2);
        expect_state(offender, snoop_line, snoop_owner ? ST_E : ST_S, "offender's read");
        answers.push_back(link.hold(OP_SNP_RESP, snoop_line));
        fork_op(snoop_reader, snoop_owner ? OP_LOAD : OP_STORE, snoop_line, 3);
        for (int t = 0; t < 4000 && answers[0].item == null; t += 4) env.wait_cycles(4);
        if (answers[0].item != null) caught = answers[0];
      end
      if (caught == null) $fatal(1, "snp_state: no %s answer of the offender was caught", name);
      m = caught.item.msg;
      snoop_line = longint'(m.addr);
      if (m.data_follows) $fatal(1, "snp_state: the offender's answer to %s carries data", name);
      $display("[test] snp_state: %s of %h answered %s by s%0d, sent with state %0d", name, snoop_line,
               state_name(m.state), offender, snoop_refused);

      // the copy takes the credit the kept answer spent
      m.state = snoop_refused;
      for (int i = 0; i < link.vc_queue[VC_RSP].size(); i++) begin
        if (link.vc_queue[VC_RSP][i] == caught.item) begin
          link.vc_queue[VC_RSP].delete(i);
          break;
        end
      end
      link.release_hold(caught);
      flit = '0;
      flit.hdr.kind = FLIT_MSG;
      flit = flit_with_msg(flit, 0, m);
      if (snoop_owner) env.sb.mark_poisoned(snoop_line);
    endtask

    // The slot takes the offender as a fenced peer that has not answered, so an owner's answer is
    // poison and the reader's grant follows the tables without the refused state.
    task automatic snoop_state_outcome(int victim, int offender);
      int p;
      p = index_of(victim, offender);
      wait_ops(TICK * 8, "the snooping transaction");
      env.wait_cycles(500);
      expect_counter(victim, REG_ERROR_COUNT, snoop_owner ? 2 : 1, "ERROR_COUNT after a refused SNP_RESP state");
      expect_counter(victim, REG_POISONED + 4 * p, snoop_owner ? 1 : 0, "POISONED of the offender");
      if (snoop_sent == OP_SNP_INV) return;
      if (snoop_reader != victim) begin
        expect_state(snoop_reader, snoop_line, ST_M, "reader after the refused answer");
      end else begin
        expect_state(victim, snoop_line, snoop_owner ? ST_S : ST_M, "home after the refused answer");
      end
    endtask

    // The offender may keep one home entry of slice 0, whose read is held at the HN, so the rest of
    // the fill waits in the link's request FIFO with its credits. Each flit of the fill fits the
    // credits the victim counts, and the last flit carries one request more than are left.
    task automatic fill_request_fifo(int victim, int offender, output acb_flit_t flit, output acb_hold hn_hold);
      acb_link_model link;
      acb_flit_t fill[$];
      longint first;
      longint la;
      int k;
      int count;
      int returned;
      int msgs;
      link = env.links[env.link_index(offender, victim)];
      k = env.link_index(victim, offender);
      if (link.credits[VC_REQ] != LINK_CREDITS_REQ) begin
        env.sb.fail("request credits of the idle link not full before the fill");
      end
      set_quota(victim, offender, REG_HT_QUOTA, 0, 1);
      first = env.line_at(victim, 0, 700);
      hn_hold = env.die[victim].port.hold(CH_REQ, OP_RD_SHARED, first, 1, 1);

      // one request for the entry and LINK_CREDITS_REQ - 3 behind it
      msgs = LINK_CREDITS_REQ - 2;
      for (int i = 0; i < msgs; i++) begin
        if (i % FLIT_SLOTS == 0) begin
          fill.push_back('0);
          fill[$].hdr.kind = FLIT_MSG;
        end
        la = i == 0 ? first : env.line_at(victim, 0, 700 + i);
        fill[$] = flit_with_msg(fill[$], i % FLIT_SLOTS, fill_request(victim, offender, i, la));
      end
      link.credits[VC_REQ] -= msgs;
      returned = 0;
      foreach (fill[i]) link.inject.push_back(fill[i]);
      for (int t = 0; t < 400; t++) begin
        @(posedge die_vif[0].clk);
        if (link_vif[k].up === 1'b1 && link_vif[k].tx_valid === 1'b1 && link_vif[k].tx_ready === 1'b1) begin
          acb_flit_t f;
          f = link_vif[k].tx_flit;
          returned += int'(f.hdr.credit.req);
        end
      end
      if (link.inject.size() != 0) env.sb.fail($sformatf("%0d flits of the fill not yet injected", link.inject.size()));
      if (!hn_hold.caught) env.sb.fail("the first request of the fill never reached the HN");

      // a credit counts as the offender's once the victim has put it into a flit
      count = LINK_CREDITS_REQ - msgs + returned;
      $display("[test] s%0d counts %0d request credits of s%0d after a fill of %0d requests, %0d returned", victim,
               count, offender, msgs, returned);
      if (returned != 1) env.sb.fail($sformatf("%0d request credits returned for a fill with one home entry", returned));
      if (count < 1 || count >= FLIT_SLOTS) count = FLIT_SLOTS - 1;
      flit = '0;
      flit.hdr.kind = FLIT_MSG;
      for (int i = 0; i <= count; i++) begin
        la = env.line_at(victim, 0, 770 + i);
        flit = flit_with_msg(flit, i, fill_request(victim, offender, msgs + i, la));
      end
    endtask

    function automatic acb_msg_t fill_request(int victim, int offender, int index, longint la);
      acb_msg_t m;
      m = new_msg(OP_RD_SHARED, (int'(UNIT_RT) << (TXN_W - 2)) | ((index / 16 % 4) << (TXN_W - 4)) | (index % 16),
                  la, 1);
      m.src_socket = SOCKET_W'(offender);
      m.dst_socket = SOCKET_W'(victim);
      return m;
    endfunction

    // a read of the victim that waits on the link for the injected answer and must end in error
    task automatic open_error_read(int victim, int offender, acb_opcode_e opcode, longint la,
                                   output acb_link_hold request_hold);
      request_hold = env.links[env.link_index(victim, offender)].hold(opcode, la);
      ops_open++;
      fork
        begin
          env.die[victim].cd.error_request(6, opcode, la);
          ops_open--;
        end
      join_none
      for (int t = 0; t < 2000 && request_hold.item == null; t++) env.wait_cycles(1);
      if (request_hold.item == null) $fatal(1, "%s of %h never reached the link", opcode.name(), la);
    endtask

    // read opcode of a protocol-error kind, RD_SHARED unless +OP names another
    function automatic acb_opcode_e read_plusarg(string kind);
      string name;
      if (!$value$plusargs("OP=%s", name)) name = "RD_SHARED";
      case (name)
        "RD_SHARED": return OP_RD_SHARED;
        "RD_UNIQUE": return OP_RD_UNIQUE;
        "CLEAN_UNIQUE": return OP_CLEAN_UNIQUE;
        "RD_DEVICE": return OP_RD_DEVICE;
        default: $fatal(1, "%s: unknown opcode %s", kind, name);
      endcase
      return OP_NOP;
    endfunction

    // states a home grants each read, from the specification's table of granted states
    function automatic logic [7:0] granted_states(acb_opcode_e opcode);
      case (opcode)
        OP_RD_SHARED: return (8'd1 << ST_S) | (8'd1 << ST_E) | (8'd1 << ST_O) | (8'd1 << ST_M);
        OP_RD_UNIQUE, OP_CLEAN_UNIQUE: return (8'd1 << ST_E) | (8'd1 << ST_M);
        OP_RD_DEVICE: return 8'd1 << ST_I;
        default: return 8'd0;
      endcase
    endfunction

    // GRANT tag or COMP state of a protocol-error kind, given by +STATE as a letter or an encoding
    function automatic acb_state_e state_plusarg(string kind, acb_opcode_e opcode);
      string name;
      int value;
      if (!$value$plusargs("STATE=%s", name)) begin
        // a granted state for the RESP_ERR tag, else one the read is never granted
        if (kind == "grant_tag_err") name = opcode == OP_RD_DEVICE ? "I" : "E";
        else name = opcode == OP_RD_SHARED ? "I" : "S";
      end
      case (name)
        "I": return ST_I;
        "S": return ST_S;
        "E": return ST_E;
        "O": return ST_O;
        "M": return ST_M;
        default: begin
          value = name.atoi();
          if (value < 0 || value > 7 || name != $sformatf("%0d", value)) begin
            $fatal(1, "%s: unknown state %s", kind, name);
          end
          return acb_state_e'(3'(value));
        end
      endcase
    endfunction

    // a read of the offender's lines, device pages for RD_DEVICE
    task automatic open_read_of(int victim, int offender, acb_opcode_e opcode, int index,
                                output acb_link_hold request_hold);
      longint la;
      if (opcode == OP_RD_DEVICE) begin
        add_device_home(offender);
        la = device_line(offender, index);
      end else begin
        la = line(offender, index);
      end
      open_error_read(victim, offender, opcode, la, request_hold);
    endtask

    // device pages of one home, routed in every socket but left out of the traffic
    task automatic add_device_home(int home);
      longint base;
      int i;
      base = 64'h0300_0000 + 64'h100 * home;
      for (i = 0; i < ROUTE_RANGES && env.route.range_valid[i]; i++);
      if (i == ROUTE_RANGES) $fatal(1, "no free routing range for the device pages of s%0d", home);
      env.route.set_range(i, base, base + 15, home, 1);
      for (int s = 0; s < n; s++) begin
        env.apb_write(s, 'h100 + 16 * i, base[31:0]);
        env.apb_write(s, 'h104 + 16 * i, 32'(base + 15));
        env.apb_write(s, 'h108 + 16 * i, 32'h0);
        env.apb_write(s, 'h10C + 16 * i, {26'd0, 2'(home), 2'd0, 1'b1, 1'b1});
      end
    endtask

    // Reads and stores whose beat 1 reaches the requester ahead of beat 0 and its GRANT. A healthy
    // home sends beat 0 first and the data VC keeps its order, so the link model swaps the beats.
    task automatic beat_order(int victim, int offender);
      acb_link_model back;
      longint lines[4];
      int other;
      back = env.links[env.link_index(offender, victim)];
      other = peer(offender, 1) == victim ? peer(offender, 0) : peer(offender, 1);
      foreach (lines[k]) begin
        lines[k] = line(offender, 97 + k);
        back.beat_swaps = 1;
        op(victim, k % 2 != 0 ? OP_STORE : OP_LOAD, lines[k]);
        expect_state(victim, lines[k], k % 2 != 0 ? ST_M : ST_E, "read with beat 1 first");
        if (back.beat_swaps != 0) env.sb.fail($sformatf("read of %h: no beat 0 with a GRANT reached the link", lines[k]));
        back.beat_swaps = 0;
      end
      if (back.beats_swapped != 4) env.sb.fail($sformatf("%0d of 4 reads had beat 1 first", back.beats_swapped));

      // the lines are served on as usual
      foreach (lines[k]) op(other, OP_LOAD, lines[k]);
      foreach (lines[k]) op(offender, OP_STORE, lines[k]);
      env.drain();
      for (int s = 0; s < n; s++) begin
        expect_fence(s, 0, "reads with beat 1 first");
        expect_counter(s, REG_ERROR_COUNT, 0, "ERROR_COUNT after reads with beat 1 first");
      end
    endtask

    // an HN that does not answer a peer's read in time
    task automatic hn_timeout();
      longint x;
      longint caught_at;
      longint took;
      int home;
      int requester;
      acb_hold hold;
      program_all_limits();
      home = 0;
      requester = 1;
      x = line(home, 95);
      for (int s = 0; s < n; s++) clear_log(s);
      hold = env.die[home].port.hold(CH_REQ, OP_RD_SHARED, x, 1, 1);
      fork
        env.die[requester].cd.error_request(1, OP_RD_SHARED, x);
        begin
          while (!hold.caught) env.wait_cycles(1);
          caught_at = fence_now;
        end
      join
      took = fence_now - caught_at;
      $display("[test] error COMP at the requester %0d cycles after the request left for the HN", took);
      if (!hold.caught) env.sb.fail("the home sent no request to the HN");
      if (took <= earliest_expiry(limit_h, 0) || took > expiry_cycles(limit_h, 0) + 256) begin
        env.sb.fail($sformatf("error COMP %0d cycles after the request left for the HN, HN wait %0d to %0d", took,
                              earliest_expiry(limit_h, 0), expiry_cycles(limit_h, 0)));
      end

      // logged for the HN, fencing nobody and counted nowhere
      expect_reg(home, REG_ERROR_INFO, 32'h8000_0000 | (32'd3 << 8) | ERROR_TIMEOUT, "ERROR_INFO of the HN timeout");
      expect_log_fields(home, x, 32'(hold.txn), "HN timeout");
      expect_counter(home, REG_ERROR_COUNT, 1, "ERROR_COUNT after the HN timeout");
      for (int p = 0; p < n - 1; p++) begin
        expect_counter(home, REG_TIMEOUTS + 4 * p, 0, "TIMEOUTS after the HN timeout");
        expect_counter(home, REG_FENCES + 4 * p, 0, "FENCES after the HN timeout");
      end
      expect_reg(requester, REG_ERROR_INFO, 0, "ERROR_INFO of the requester");
      for (int s = 0; s < n; s++) expect_fence(s, 0, "HN timeout");

      // the late answer is completed on die, and the line serves the next read
      env.die[home].port.release_hold(hold);
      env.wait_cycles(500);
      op(requester, OP_LOAD, x);
      op(2, OP_STORE, x);
      op(requester, OP_LOAD, x);
      for (int s = 0; s < n; s++) expect_fence(s, 0, "traffic after the HN timeout");
    endtask

    // first accesses after a reset of one bridge
    task automatic reset_alone();
      int victim;
      int errors_open;
      longint status_cycles;
      logic [31:0] data;
      bit err;
      longint x;
      if (!$value$plusargs("SOCKET=%d", victim)) victim = 0;
      program_all_limits();
      env.random_lines(32);
      fork
        env.traffic(cfg.ops_per_agent);
      join_none
      env.wait_cycles(1200);
      x = env.line_at(victim, 1, 901);
      errors_open = n - 1;
      fork
        bridge_reset(victim, status_cycles);
        begin
          // stretched until the sweep ends
          env.wait_cycles(5);
          env.apb[victim].read(REG_STATUS, data, err);
          if (err || data[0] !== 1'b1) env.sb.fail($sformatf("STATUS %h err %0d after the sweep", data, err));
          if (die_vif[victim].rst_status !== 1'b0) env.sb.fail("APB access completed in the sweep");
          if (fence_now > sweep_end[victim] + 3) env.sb.fail($sformatf("APB read done %0d cycles after the sweep",
                                                                       fence_now - sweep_end[victim]));
        end
        begin
          // requests and snoop queued for the first credits
          while (die_vif[victim].rst_status !== 1'b1) env.wait_cycles(1);
          env.wait_cycles(2);
          env.die[victim].hn.bridge_state[x] = ST_M;
          env.sb.poisoned[x] = 1;
          fork
            op(victim, OP_LOAD, x);
            for (int k = 0; k < n - 1; k++) begin
              fork
                automatic int h = peer(victim, k);
                begin
                  env.die[victim].cd.error_request(2 + h, OP_RD_SHARED, line(h, 310 + h));
                  errors_open--;
                end
              join_none
            end
          join_none
        end
      join
      for (int s = 0; s < n; s++) if (s != victim) wait_fence(s, index_of(s, victim), 2000, "peer");
      env.wait_cycles(400);
      check_first_transfers(victim);

      // the peers return no credits, and the reset limits let the requests wait far longer than the run
      expect_no_flits_to(victim, 4000, "reset bridge");
      if (errors_open != n - 1) begin
        env.sb.fail($sformatf("%0d requests to the fencing peers ended before the reset bridge fenced them",
                              n - 1 - errors_open));
      end
      expect_fence(victim, 0, "reset bridge before its software fence");
      clear_log(victim);
      env.apb_write(victim, REG_FENCE, (1 << (n - 1)) - 1);
      while (env.die[victim].cd.active_ops != 0) env.wait_cycles(16);
      expect_log(victim, ERROR_FENCE, 0, "software fence of every peer");
      for (int p = 0; p < n - 1; p++) expect_counter(victim, REG_FENCES + 4 * p, 1, "FENCES after the software fence");
      if (!env.die[victim].cd.poison.exists(x)) env.sb.fail("on-die snoop in the first cycles after reset not poisoned");
    endtask

    // peers keep a reset socket fenced after its links come up again
    task automatic expect_no_flits_to(int victim, int cycles, string step);
      int flits;
      flits = 0;
      repeat (cycles) begin
        @(posedge die_vif[0].clk);
        for (int s = 0; s < n; s++) begin
          if (s != victim && link_vif[env.link_index(s, victim)].tx_valid === 1'b1) flits++;
        end
      end
      if (flits != 0) env.sb.fail($sformatf("%s: %0d flits sent to the fenced s%0d", step, flits, victim));
    endtask

    // a credit seen in cycle t is used in t+1, so queued transfers leave within three cycles
    function void check_first_transfers(int s);
      bit snooped;
      snooped = 0;
      for (int l = 0; l < n - 1; l++) begin
        if (first_transfer[s][CH_REQ][l] == 0 || first_transfer[s][CH_REQ][l] > sweep_end[s] + 3) begin
          env.sb.fail($sformatf("s%0d lane %0d: first request %0d cycles after the sweep", s, l,
                                first_transfer[s][CH_REQ][l] - sweep_end[s]));
        end
        if (first_transfer[s][CH_SNP][l] != 0 && first_transfer[s][CH_SNP][l] <= sweep_end[s] + 3) snooped = 1;
      end
      if (!snooped) env.sb.fail($sformatf("s%0d: no on-die snoop in the first cycles after the sweep", s));
    endfunction

    // timed-out waits on the HN of one home
    localparam int HN_PEER = 3;

    task automatic expect_hn_timeout(int home, longint la, acb_hold hold, string step);
      logic [31:0] data;
      expect_log(home, ERROR_TIMEOUT, HN_PEER, step);
      expect_counter(home, REG_ERROR_ADDR_LO, int'(la[31:0]), {step, ": ERROR_ADDR_LO"});
      env.apb_read(home, REG_ERROR_TXN, data);
      if (data[11:0] != 12'(hold.msg.txn)) begin
        env.sb.fail($sformatf("%s: ERROR_TXN %h, expected the HN request's txn %h", step, data[11:0], hold.msg.txn));
      end
      for (int s = 0; s < n; s++) expect_fence(s, 0, step);
      for (int p = 0; p < n - 1; p++) begin
        expect_counter(home, REG_TIMEOUTS + 4 * p, 0, {step, ": TIMEOUTS"});
        expect_counter(home, REG_FENCES + 4 * p, 0, {step, ": FENCES"});
      end
      clear_log(home);
    endtask

    // a late answer is completed on die once the HN is let go
    task automatic release_late(int home, acb_hold hold);
      env.die[home].port.release_hold(hold);
      while (!env.die[home].hn.idle() || env.die[home].slots.size() != 0) env.wait_cycles(16);
    endtask

    task automatic hn_timeout_late();
      int home;
      int reader;
      int other;
      int lower;
      int upper;
      longint start;
      longint took;
      longint x;
      longint y;
      longint z;
      longint victim;
      acb_hold hold;
      acb_hold evict_holds[$];
      home = 0;
      reader = 1;
      other = n > 2 ? 2 : 0;
      program_all_limits();
      for (int s = 0; s < n; s++) clear_log(s);
      lower = TICK * (limit_h - 1);
      upper = expiry_cycles(limit_h, 0) + 4 * cfg.link_latency + 256;

      // peer read: error COMP within the HN limit, and the late GRANT acknowledged
      x = line(home, 70);
      hold = env.die[home].port.hold(CH_REQ, OP_RD_SHARED, x, 1, 1);
      start = fence_now;
      env.die[reader].cd.error_request(1, OP_RD_SHARED, x);
      took = fence_now - start;
      if (!hold.caught) env.sb.fail("peer read never reached the HN");
      if (took <= lower || took > upper) begin
        env.sb.fail($sformatf("peer read ended %0d cycles after its request, expected %0d to %0d", took, lower, upper));
      end
      expect_hn_timeout(home, x, hold, "peer read");
      env.sb.mark_suspect(x);
      release_late(home, hold);
      op(other, OP_LOAD, line(home, 72));
      expect_counter(home, REG_ERROR_INFO, 0, "ERROR_INFO after the late GRANT");

      // peer writeback: error COMP, and the late WR_GO gets the written data
      y = line(home, 71);
      op(reader, OP_STORE, y);
      env.sb.error_lines[y] = 1;
      hold = env.die[home].port.hold(CH_REQ, OP_WB_DIRTY, y, 0, 1);
      op(reader, OP_EVICT, y);
      while (!hold.caught) env.wait_cycles(16);
      while (env.die[reader].cd.wb_open.exists(y)) env.wait_cycles(16);
      expect_hn_timeout(home, y, hold, "peer writeback");
      release_late(home, hold);
      env.sb.error_lines.delete(y);
      op(other, OP_LOAD, y);
      expect_counter(home, REG_ERROR_INFO, 0, "ERROR_INFO after the late writeback");

      // peer writeback whose COMP is late: the wait after the beats times out alike
      z = line(home, 73);
      op(reader, OP_STORE, z);
      env.sb.error_lines[z] = 1;
      hold = env.die[home].port.hold(CH_RSP, OP_COMP, z);
      op(reader, OP_EVICT, z);
      while (!hold.caught) env.wait_cycles(16);
      while (env.die[reader].cd.wb_open.exists(z)) env.wait_cycles(16);
      expect_hn_timeout(home, z, hold, "peer writeback without COMP");
      release_late(home, hold);
      env.sb.error_lines.delete(z);
      op(other, OP_LOAD, z);
      expect_counter(home, REG_ERROR_INFO, 0, "ERROR_INFO after the late COMP");

      // eviction: the record is freed, and the late WR_GO gets the snooped data
      for (int k = 0; k <= cfg.sf_ways; k++) begin
        evict_holds.push_back(env.die[home].port.hold(CH_REQ, OP_WB_DIRTY, set_line(home, 30, k), 0, 1));
      end
      for (int k = 0; k <= cfg.sf_ways; k++) op(reader, OP_STORE, set_line(home, 30, k));
      hold = null;
      while (hold == null) begin
        foreach (evict_holds[i]) if (evict_holds[i].caught) hold = evict_holds[i];
        env.wait_cycles(16);
      end
      victim = hold.la;
      env.wait_cycles(upper);
      expect_hn_timeout(home, victim, hold, "eviction");
      foreach (evict_holds[i]) if (evict_holds[i] != hold) env.die[home].port.release_hold(evict_holds[i]);
      release_late(home, hold);
      op(other, OP_LOAD, victim);
      expect_counter(home, REG_ERROR_INFO, 0, "ERROR_INFO after the late eviction");
    endtask

    // A load of a line of each peer, each from its own agent. The loads are forked here rather than
    // in the caller's fork, because Verilator gives a fork nested in another the last value of the
    // outer fork's automatic variables.
    task automatic peer_loads(int socket, int index);
      for (int k = 0; k < n - 1; k++) begin
        fork
          automatic int h = peer(socket, k);
          op(socket, OP_LOAD, line(h, index), 2 + k);
        join_none
      end
    endtask

    // first accesses after a system reset
    task automatic reset_first_cycle();
      logic [31:0] data[SOCKETS_MAX];
      longint x[SOCKETS_MAX];
      env.random_lines(32);
      fork
        env.traffic(cfg.ops_per_agent);
      join_none
      env.wait_cycles(1200);
      fork
        env.system_reset();
        begin
          while (die_vif[0].rst_status !== 1'b1) env.wait_cycles(1);
          while (die_vif[0].rst_n !== 1'b1) env.wait_cycles(1);
          for (int s = 0; s < n; s++) begin
            x[s] = env.line_at(s, 0, 902);
            env.die[s].hn.bridge_state[x[s]] = ST_M;
            env.sb.poisoned[x[s]] = 1;
          end
          for (int s = 0; s < n; s++) begin
            fork
              automatic int socket = s;
              begin
                bit err;
                env.apb[socket].read(REG_STATUS, data[socket], err);
                if (err || data[socket][0] !== 1'b1) env.sb.fail($sformatf("s%0d STATUS %h after the sweep", socket,
                                                                           data[socket]));
                if (fence_now > sweep_end[socket] + 3) env.sb.fail($sformatf("s%0d APB read done %0d cycles after the sweep",
                                                                           socket, fence_now - sweep_end[socket]));
              end
              op(socket, OP_LOAD, x[socket]);
              peer_loads(socket, 320 + socket);
            join_none
          end
        end
      join
      env.wait_ready();
      env.wait_cycles(400);

      for (int s = 0; s < n; s++) begin
        check_first_transfers(s);
        if (!env.die[s].cd.poison.exists(x[s])) env.sb.fail($sformatf("s%0d snoop after reset not poisoned", s));
      end
      env.configure();
    endtask
