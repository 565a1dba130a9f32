    task automatic order_test();
      env.add_device_ranges(8);
      env.configure();
      case (name)
        "dr6": dr6();
        "dr7": dr7();
        "r2_4": r2_4();
        "ordered_page": ordered_page();
        "ordered_wrap": ordered_wrap();
        "ordered_errors": ordered_errors();
        "ordered_full": ordered_full();
        "ordered_mixed": ordered_mixed();
        default: $fatal(1, "unknown test %s", name);
      endcase
      wait_sources(20000);
    endtask

    // the specification's bound on the COMP of a stamp 32 or more ahead
    localparam int STALE_COMP_CYCLES = 32;

    // ordering sources use agents 32 and up, apart from the random traffic
    function acb_ord_source source(int socket, int src);
      return env.die[socket].cd.source(src, 32 + src);
    endfunction

    // device lines of one source, in the upper half of the home's device pages
    function longint ord_line(int home, int socket, int src, int index);
      longint base;
      base = 64'h0300_0000 + 64'h100 * home;
      return (base << 6) + 512 + socket * 128 + src * 16 + index % 16;
    endfunction

    function acb_line_t random_line();
      return {random_beat(), random_beat()};
    endfunction

    function logic [63:0] random_mask();
      if (chance(50)) return '1;
      return {$urandom, $urandom};
    endfunction

    task automatic write(int socket, int src, longint la, bit hn_err = 0);
      source(socket, src).issue(0, la, random_line(), random_mask(), hn_err);
    endtask

    task automatic fence(int socket, int src);
      source(socket, src).issue(1, 0, '0, '0);
    endtask

    function bit sources_idle();
      foreach (env.die[s]) begin
        foreach (env.die[s].cd.sources[src]) if (!env.die[s].cd.sources[src].idle()) return 0;
      end
      return 1;
    endfunction

    task automatic wait_sources(int limit);
      for (int c = 0; c < limit && !sources_idle(); c++) env.wait_cycles(1);
      if (!sources_idle()) begin
        env.sb.fail($sformatf("ordered writes or fences still open after %0d cycles", limit));
        report_sources();
      end
    endtask

    function void report_sources();
      foreach (env.die[s]) begin
        foreach (env.die[s].cd.sources[src]) begin
          $display("[test] s%0d source %0d: %0d open, %0d waiting for a resend", s, src,
                   env.die[s].cd.sources[src].open, env.die[s].cd.sources[src].retried);
        end
      end
    endfunction

    // Sources that write to changing homes wait a round trip at each change, so they can run
    // far past the random traffic. Only a source whose open count stands still fails.
    task automatic wait_sources_moving(int quiet_limit);
      longint start;
      int last[string];
      int quiet[string];
      bit stuck;
      start = env.die[0].port.cycle;
      stuck = 0;
      while (!sources_idle() && !stuck) begin
        env.wait_cycles(1);
        foreach (env.die[s]) begin
          foreach (env.die[s].cd.sources[src]) begin
            string key;
            int open;
            key = $sformatf("%0d %0d", s, src);
            open = env.die[s].cd.sources[src].open;
            quiet[key] = last.exists(key) && last[key] == open && open != 0 ? quiet[key] + 1 : 0;
            last[key] = open;
            if (quiet[key] >= quiet_limit) begin
              env.sb.fail($sformatf("s%0d source %0d: %0d open with no change for %0d cycles", s, src, open,
                                    quiet_limit));
              stuck = 1;
            end
          end
        end
      end
      if (stuck) report_sources();
      else $display("[test] ordered sources done %0d cycles after the other traffic", env.die[0].port.cycle - start);
    endtask

    task automatic wait_source(int socket, int src, int limit, string step);
      for (int c = 0; c < limit && !source(socket, src).idle(); c++) env.wait_cycles(1);
      if (!source(socket, src).idle()) env.sb.fail($sformatf("%s: s%0d source %0d has %0d open after %0d cycles", step,
                                                             socket, src, source(socket, src).open, limit));
    endtask

    // the first write of a line is kept at the home's HN port until released
    function acb_hold hold_at_hn(int home, longint la);
      return env.die[home].port.hold(CH_REQ, OP_WR_DEVICE, la, 0, 1);
    endfunction

    task automatic set_quota(int socket, int other, int offset, int floor, int cap);
      int p;
      p = peer_index(socket, other);
      env.apb_write(socket, offset + 8 * p, {7'd0, 9'(cap), 7'd0, 9'(floor)});
    endtask

    // a source at B streams to A while B's home entries at A are full
    task automatic dr6();
      int a;
      int b;
      acb_hold first;
      a = 0;
      b = 1;
      set_quota(a, b, 'h200, 1, 2);
      env.wait_cycles(20);
      first = hold_at_hn(a, ord_line(a, b, 0, 0));

      // the stream runs in its own process because the window closes while the first write is held
      fork
        for (int k = 0; k < 48; k++) write(b, 0, ord_line(a, b, 0, k));
      join_none
      if (n > 2) begin
        for (int k = 0; k < 24; k++) write(2, 0, ord_line(a, 2, 0, k));
        wait_source(2, 0, 3000, "other peer's stream while B's first write is held");
      end
      env.wait_cycles(1500);
      if (!first.caught) env.sb.fail("first ordered write never reached the HN");
      if (source(b, 0).open == 0) env.sb.fail("stream completed while its first write was held");
      env.die[a].port.release_hold(first);
      wait_source(b, 0, 10000, "stream after release");
      fence(b, 0);
    endtask

    // stamps 0 and 1 to S1, 2 to S2, then 3 and 4 to S1
    task automatic dr7();
      int s0;
      int s1;
      int s2;
      acb_hold second;
      s0 = 0;
      s1 = 1;
      s2 = 2;
      for (int round = 0; round < 3; round++) begin
        second = hold_at_hn(s1, ord_line(s1, s0, 0, 4 * round + 1));
        write(s0, 0, ord_line(s1, s0, 0, 4 * round));
        write(s0, 0, ord_line(s1, s0, 0, 4 * round + 1));
        write(s0, 0, ord_line(s2, s0, 0, round));
        write(s0, 0, ord_line(s1, s0, 0, 4 * round + 2));
        write(s0, 0, ord_line(s1, s0, 0, 4 * round + 3));
        env.wait_cycles(600);
        if (!second.caught) env.sb.fail($sformatf("round %0d: stamp 1 never reached S1's HN", round));
        if (env.sb.ord.hn_queue[env.sb.ord.home_key(s0, 0, s2)].size() != 1) begin
          env.sb.fail($sformatf("round %0d: the write to S2 reached its HN before the write to S1 completed", round));
        end
        env.die[s1].port.release_hold(second);
        if (round == 1) fence(s0, 0);
        wait_source(s0, 0, 4000, $sformatf("round %0d", round));
      end

      // the same pattern back to back, with no hold
      for (int k = 0; k < 40; k++) begin
        int home;
        home = k % 5 == 2 ? s2 : s1;
        write(s0, 1, ord_line(home, s0, 1, k));
        if (k % 9 == 8) fence(s0, 1);
      end
    endtask

    // A class member, because Verilator gives a process forked with join_none its own copy of a
    // local variable that the process only reads.
    bit flooding;

    // W1 to B and W2 to C while B's requester entries are kept busy
    task automatic r2_4();
      int a;
      int b;
      int c;
      int next_line;
      a = 0;
      b = 1;
      c = 2;
      set_quota(a, b, 'h204, 1, 1);
      env.wait_cycles(20);
      flooding = 1;
      next_line = 0;
      for (int agent = 1; agent <= 12; agent++) begin
        fork
          automatic int flood_agent = agent;
          while (flooding) begin
            longint la;
            la = env.line_at(b, next_line % NUM_SLICES, 300 + next_line);
            next_line++;
            op(a, OP_LOAD, la, flood_agent);
          end
        join_none
      end
      env.wait_cycles(400);
      for (int round = 0; round < 4; round++) begin
        write(a, 0, ord_line(b, a, 0, round));
        write(a, 0, ord_line(c, a, 0, round));
        wait_source(a, 0, 3000, $sformatf("round %0d while the home's requester entries are busy", round));
      end
      fence(a, 0);
      wait_source(a, 0, 3000, "fence");
      flooding = 0;
      if (env.sb.retries == 0) env.sb.fail("the reads toward B were never retried");
    endtask

    // ordered writes held at the HN while ordinary traffic uses the same page
    task automatic ordered_page();
      int home;
      acb_hold first;
      int done;
      int issued;
      home = 1;
      first = hold_at_hn(home, ord_line(home, 0, 0, 0));
      for (int k = 0; k < 16; k++) write(0, 0, ord_line(home, 0, 0, k));
      fence(0, 0);
      for (int k = 0; k < 12; k++) write(0, 1, ord_line(home, 0, 1, k));
      fence(0, 1);
      env.wait_cycles(100);

      // reads and unordered writes of other lines in the page, each line with one writer
      done = 0;
      issued = 0;
      for (int k = 0; k < 24; k++) begin
        int socket;
        int kind;
        longint la;
        socket = k % n == home ? 0 : k % n;
        kind = k % 3 == 0 && socket == 0 ? OP_DEV_WRITE : OP_DEV_READ;
        la = ord_line(home, 0, 3, kind == OP_DEV_WRITE ? k : 8 + k % 8);
        issued++;
        fork
          automatic int op_socket = socket;
          automatic int op_kind = kind;
          automatic longint op_line = la;
          automatic int op_agent = 1 + k % 6;
          begin
            op(op_socket, op_kind, op_line, op_agent);
            done++;
          end
        join_none
      end
      wait_source(0, 1, 3000, "other source while source 0 is held");
      for (int c = 0; c < 3000 && done < issued; c++) env.wait_cycles(1);
      if (done < issued) env.sb.fail($sformatf("%0d of %0d ordinary accesses to the page finished while an ordered write was held",
                                               done, issued));
      if (!first.caught) env.sb.fail("first ordered write never reached the HN");
      if (source(0, 0).open != 17) env.sb.fail($sformatf("%0d of 17 held writes and fence still open", source(0, 0).open));
      env.die[home].port.release_hold(first);
      wait_source(0, 0, 6000, "after release");
    endtask

    // more than 256 ordered writes, so stamps and link numbers wrap
    task automatic ordered_wrap();
      int home;
      home = n - 1;
      for (int k = 0; k < 300; k++) begin
        write(0, 0, ord_line(home, 0, 0, k));
        if (k % 37 == 36) fence(0, 0);
        if (k % 4 == 0) write(0, 1, ord_line(home, 0, 1, k));
        if (chance(20)) env.wait_cycles(rand_range(1, 8));
      end
    endtask

    // the error outcomes of acceptance and completion
    task automatic ordered_errors();
      logic [31:0] data;
      int home;
      int expected;
      home = peer(0, 0);
      expected = 0;

      // no route: normal memory, then the own socket's device range
      write(0, 0, ord_line(home, 0, 0, 0));
      write(0, 0, line(home, 40));
      write(0, 0, ord_line(home, 0, 0, 1));
      fence(0, 0);
      write(0, 0, ord_line(0, 0, 0, 2));
      write(0, 0, ord_line(home, 0, 0, 3));
      fence(0, 0);
      fence(0, 0);
      expected += 2;
      wait_source(0, 0, 3000, "routing errors");

      // error COMP from the HN keeps its place
      write(0, 0, ord_line(home, 0, 0, 4));
      write(0, 0, ord_line(home, 0, 0, 5), 1);
      write(0, 0, ord_line(home, 0, 0, 6));
      fence(0, 0);
      write(0, 0, ord_line(home, 0, 0, 7));
      fence(0, 0);
      wait_source(0, 0, 3000, "HN error");

      // stamps too far ahead and repeated
      far_stamp(0, 0, 40);
      far_stamp(0, 0, 255);
      far_stamp(0, 0, 32);
      expected += 3;
      for (int k = 8; k < 14; k++) write(0, 0, ord_line(home, 0, 0, k));
      fence(0, 0);
      wait_source(0, 0, 3000, "writes after a stamp too far off");

      env.apb_read(0, 'h330, data);
      if (data != expected) env.sb.fail($sformatf("s0: ROUTE_ERRS %0d, expected %0d", data, expected));
    endtask

    // a FENCE at distance d from the expected stamp, which is ended at once
    task automatic far_stamp(int socket, int src, int distance);
      acb_ord_source from;
      acb_slot slot;
      acb_msg_t m;
      acb_msg_t r;
      int id;
      from = source(socket, src);
      slot = new(OWNER_CD, 0);
      id = env.die[socket].alloc_id(slot);
      m = new_msg(OP_FENCE, id, 0, from.agent);
      m.src_socket = SOCKET_W'(socket);
      m.dst_socket = SOCKET_W'(socket);
      m.ordered = 1;
      m.ord_src = ORD_SRC_W'(src);
      m.ord_seq = ORD_SEQ_W'(env.sb.ord.next_stamp[env.sb.ord.key(socket, src)] + distance);
      env.die[socket].port.expect_answer(id, STALE_COMP_CYCLES);
      env.die[socket].send(CH_REQ, m);
      slot.msgs.get(r);
      if (r.opcode != OP_COMP || r.resp != RESP_ERR) begin
        env.sb.fail($sformatf("s%0d source %0d: FENCE at distance %0d answered %s %s", socket, src, distance,
                              r.opcode.name(), r.resp.name()));
      end else begin
        env.sb.error_resps++;
      end
      $display("[test] s%0d: longest answer to a stamp too far ahead %0d cycles", socket, env.die[socket].port.answer_max);
      env.die[socket].free_id(id);
    endtask

    // more ordered writes to one home than its commit-buffer cap
    task automatic ordered_full();
      acb_hold first[4];
      for (int src = 0; src < 4; src++) first[src] = hold_at_hn(1, ord_line(1, 0, src, 0));
      for (int k = 0; k < 32; k++) begin
        for (int src = 0; src < 4; src++) write(0, src, ord_line(1, 0, src, k));
      end
      env.wait_cycles(800);
      for (int k = 0; k < 16; k++) write(0, 4, ord_line(2, 0, 4, k));
      fence(0, 5);
      wait_source(0, 4, 3000, "writes to another home while the buffer is full");
      if (env.sb.ord.order_retries == 0) env.sb.fail("no order retry while the commit buffer was full");
      for (int src = 0; src < 4; src++) begin
        if (!first[src].caught) env.sb.fail($sformatf("first write of source %0d never reached the HN", src));
        env.die[1].port.release_hold(first[src]);
      end
      wait_sources(20000);
      fence(0, 5);
    endtask

    // ordered sources joining random mixed traffic
    task automatic ordered_mixed();
      cfg.hn_exclusive_pct = 50;
      cfg.rd_unique_upgrade_pct = 25;
      cfg.cache_lines = 16;
      cfg.snoop_delay_max = 8;
      cfg.ack_delay_max = 8;
      env.random_lines(48);
      ordered_traffic(2, cfg.ops_per_agent);
      env.traffic(cfg.ops_per_agent);
    endtask

    task automatic ordered_traffic(int sources, int ops);
      for (int s = 0; s < n; s++) begin
        for (int src = 0; src < sources; src++) begin
          fork
            automatic int socket = s;
            automatic int source_index = src;
            for (int k = 0; k < ops; k++) begin
              int home;
              home = peer(socket, $urandom % (n - 1));
              if (chance(15)) fence(socket, source_index);
              else write(socket, source_index, ord_line(home, socket, source_index, $urandom % 16));
              env.wait_cycles(rand_range(0, 12));
            end
          join_none
        end
      end
    endtask
