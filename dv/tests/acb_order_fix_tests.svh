    // a device page whose range names socket 3, a routing error below four sockets
    localparam longint NO_HOME_PAGE = 64'h0300_0800;

    // The bridge ends a write to a fenced home at once and sends the next order grant within a
    // few cycles. Each later write waits at most the 16-cycle admission hold and one order retry
    // and grant behind its predecessor, and the last one takes one round trip of four link
    // delays through the bridges and the HN.
    localparam int GRANT_TURN = 128;
    localparam int FENCE_END = 256;
    localparam int PER_WRITE = 64;
    localparam int BRIDGE_TRIP = 400;

    // Reads run until the ordered writes are done. The oldest waiting read and the order grants
    // are watched meanwhile, since grants counted per home cannot show a read passed over.
    localparam int READ_WAIT = 12000;
    localparam int WRITE_PHASE = 15000;

    task automatic order_fix_test();
      env.add_device_ranges(8);
      if (n < 4) env.route.set_range(7, NO_HOME_PAGE, NO_HOME_PAGE, 3, 1);
      env.configure();
      case (name)
        "r4_1": r4_1();
        "r4_2": r4_2();
        "r4_6": r4_6();
        default: $fatal(1, "unknown test %s", name);
      endcase
      wait_sources(20000);
    endtask

    function int write_bound(int stamps);
      return FENCE_END + stamps * PER_WRITE + 4 * cfg.link_latency + BRIDGE_TRIP;
    endfunction

    function longint no_route_line(int index);
      if (n < 4) return (NO_HOME_PAGE << 6) + index;
      return ord_line(0, 0, 7, index);
    endfunction

    // device lines of a home outside those of the ordering sources
    function longint spare_line(int home, int index);
      return ((64'h0300_0000 + 64'h100 * home) << 6) + 256 + index % 256;
    endfunction

    task automatic wait_idle(int socket, int src);
      while (!source(socket, src).idle()) env.wait_cycles(1);
    endtask

    function void check_done(int socket, int src, longint start, int bound, string step);
      longint took;
      took = source(socket, src).last_done_cycle - start;
      $display("[test] %s: s%0d source %0d done %0d cycles after the start, bound %0d", step, socket, src, took, bound);
      if (took > bound) env.sb.fail($sformatf("%s: s%0d source %0d took %0d cycles, bound %0d", step, socket, src, took,
                                              bound));
    endfunction

    function void check_grant_turn(int socket, int src, string step);
      acb_ord_source from;
      from = source(socket, src);
      if (from.grant_delay_max > GRANT_TURN) begin
        env.sb.fail($sformatf("%s: s%0d source %0d stamp %0d got its order grant %0d cycles after every earlier stamp had completed",
                              step, socket, src, from.grant_delay_stamp, from.grant_delay_max));
      end
    endfunction

    task automatic r4_1();
      int a;
      int b;
      int spent;
      longint start;
      longint fenced_at;
      acb_link_model to_a;
      a = 1;
      b = 2;

      // routing errors at stamp 0
      start = env.die[0].port.cycle;
      write(0, 0, no_route_line(0));
      for (int k = 0; k < 8; k++) write(0, 0, ord_line(b, 0, 0, k));
      fence(0, 0);
      write(0, 3, no_route_line(1));
      write(0, 3, no_route_line(2));
      for (int k = 0; k < 6; k++) write(0, 3, ord_line(a, 0, 3, k));
      fence(0, 3);
      wait_idle(0, 0);
      wait_idle(0, 3);
      check_done(0, 0, start, write_bound(10), "stamp 0 with a routing error");
      check_done(0, 3, start, write_bound(9), "stamps 0 and 1 with routing errors");
      check_grant_turn(0, 0, "stamp 0 with a routing error");
      check_grant_turn(0, 3, "stamps 0 and 1 with routing errors");

      // A keeps the request credits of the socket's link
      env.links[env.link_index(a, 0)].hold_credit_returns(VC_REQ, 1);
      to_a = env.links[env.link_index(0, a)];
      spent = 0;
      for (int round = 0; round < 4 && to_a.credits[VC_REQ] != 0; round++) begin
        int reads;
        int done;
        reads = to_a.credits[VC_REQ];
        done = 0;
        for (int k = 0; k < reads; k++) begin
          fork
            automatic int index = spent + k;
            begin
              op(0, OP_DEV_READ, spare_line(a, index), 1 + index % 8);
              done++;
            end
          join_none
        end
        spent += reads;
        for (int c = 0; c < 5000 && done < reads; c++) env.wait_cycles(1);
        env.wait_cycles(4 * cfg.link_latency);
      end
      if (to_a.credits[VC_REQ] != 0) env.sb.fail($sformatf("s0 still holds %0d request credits toward A",
                                                           to_a.credits[VC_REQ]));

      // A then B, and A then A then B
      write(0, 1, ord_line(a, 0, 1, 0));
      for (int k = 1; k < 9; k++) write(0, 1, ord_line(b, 0, 1, k));
      fence(0, 1);
      write(0, 2, ord_line(a, 0, 2, 0));
      write(0, 2, ord_line(a, 0, 2, 1));
      for (int k = 2; k < 8; k++) write(0, 2, ord_line(b, 0, 2, k));
      fence(0, 2);
      env.wait_cycles(1000);
      if (source(0, 1).open != 10 || source(0, 2).open != 9) begin
        env.sb.fail($sformatf("writes behind a write stuck toward A completed: %0d and %0d open", source(0, 1).open,
                              source(0, 2).open));
      end
      if (env.sb.ord.link_queue[env.sb.ord.home_key(0, 1, a)].size() != 1) begin
        env.sb.fail("the write to A entered the link without a request credit");
      end

      // fence A at the socket
      env.sb.cut_pair(0, a);
      env.sb.ord.fence_home(0, a, 1);
      env.apb_write(0, 'h038, 1 << peer_index(0, a));
      fenced_at = env.die[0].port.cycle;
      wait_idle(0, 1);
      wait_idle(0, 2);
      check_done(0, 1, fenced_at, write_bound(10), "A then B after the fence");
      check_done(0, 2, fenced_at, write_bound(9), "A then A then B after the fence");
      check_grant_turn(0, 1, "A then B");
      check_grant_turn(0, 2, "A then A then B");
    endtask

    // ordered writes alternating between A and B beside reads of A that are retried
    task automatic r4_2();
      int a;
      int b;
      a = 1;
      b = 2;
      set_quota(0, a, 'h204, 1, 1);
      env.wait_cycles(20);
      retry_phase("writes beside retried reads", a, b, 0, 4, 8, 6, 0);
      retry_phase("reads that keep the records full", a, b, 6, 2, 16, 4, 1);
      if (env.sb.ord.entry_retries == 0) env.sb.fail("no ordered write joined the retried requests of its home");
    endtask

    function bit phase_idle(int first_src, int sources);
      for (int src = first_src; src < first_src + sources; src++) if (!source(0, src).idle()) return 0;
      return 1;
    endfunction

    // The readers and the watcher stop on class members, because Verilator gives a process forked
    // with join_none its own copy of a local variable that the process only reads.
    bit reading;
    bit watching;

    task automatic retry_phase(string step, int a, int b, int first_src, int sources, int readers, int writes,
                               bit records_full);
      int live;
      int next_line;
      longint loads;
      longint oldest;
      longint cycles;
      longint waiting_cycles;
      longint started;
      reading = 1;
      live = 0;
      next_line = 0;
      loads = 0;
      for (int agent = 1; agent <= readers; agent++) begin
        fork
          automatic int reader = agent;
          begin
            live++;
            while (reading) begin
              longint la;
              la = env.line_at(a, next_line % NUM_SLICES, 300 + 1000 * first_src + next_line);
              next_line++;
              op(0, OP_LOAD, la, reader);
              loads++;
            end
            live--;
          end
        join_none
      end
      env.wait_cycles(400);

      oldest = 0;
      cycles = 0;
      waiting_cycles = 0;
      watching = 1;
      fork
        while (watching) begin
          longint age;
          env.wait_cycles(1);
          age = env.sb.die_oldest_wait(0, a, env.die[0].port.cycle);
          if (age > oldest) oldest = age;
          if (age != 0) waiting_cycles++;
          cycles++;
        end
      join_none
      started = loads;
      for (int src = first_src; src < first_src + sources; src++) begin
        fork
          automatic int ord_src = src;
          for (int k = 0; k < writes; k++) begin
            int home;
            home = k % 2 == 0 ? a : b;
            write(0, ord_src, ord_line(home, 0, ord_src, k / 2));
          end
        join_none
      end
      env.wait_cycles(1);
      for (int c = 0; c < WRITE_PHASE && !phase_idle(first_src, sources); c++) env.wait_cycles(1);
      for (int src = first_src; src < first_src + sources; src++) begin
        if (!source(0, src).idle()) env.sb.fail($sformatf("%s: s0 source %0d has %0d open after %0d cycles", step, src,
                                                          source(0, src).open, WRITE_PHASE));
      end
      watching = 0;
      started = loads - started;
      reading = 0;
      for (int c = 0; c < 20000 && live != 0; c++) env.wait_cycles(1);
      if (live != 0) env.sb.fail($sformatf("%s: %0d readers still loading", step, live));

      $display("[test] %s: %0d loads during the writes, oldest retried request of A %0d cycles, records waiting %0d of %0d cycles",
               step, started, oldest, waiting_cycles, cycles);
      if (waiting_cycles == 0) env.sb.fail($sformatf("%s: no read of A was retried", step));
      if (started == 0) env.sb.fail($sformatf("%s: no read of A finished while the writes ran", step));
      if (oldest > READ_WAIT) env.sb.fail($sformatf("%s: a retried request of A waited %0d cycles", step, oldest));
      if (records_full && waiting_cycles * 10 < cycles * 9) begin
        env.sb.fail($sformatf("%s: retried requests waited in only %0d of %0d cycles", step, waiting_cycles, cycles));
      end
      for (int src = first_src; src < first_src + sources; src++) check_grant_turn(0, src, step);
    endtask

    // writes of each source over both slices under long link stalls
    task automatic r4_6();
      int blocked;
      for (int s = 0; s < n; s++) begin
        for (int src = 0; src < 4; src++) begin
          fork
            automatic int socket = s;
            automatic int ord_src = src;
            for (int k = 0; k < 48; k++) begin
              int home;
              home = ord_src < 3 ? peer(socket, ord_src % (n - 1)) : peer(socket, (k / 6) % (n - 1));
              write(socket, ord_src, ord_line(home, socket, ord_src, k));
              if (k % 12 == 11) fence(socket, ord_src);
              if (chance(10)) env.wait_cycles(rand_range(1, 40));
            end
          join_none
        end
      end
      env.wait_cycles(1);
      wait_sources_moving(6000);

      blocked = 0;
      foreach (env.links[k]) if (env.links[k].blocked_max > blocked) blocked = env.links[k].blocked_max;
      $display("[test] longest link stall with a flit waiting %0d cycles", blocked);
      if (cfg.link_stall_run > 1 && blocked < 100) env.sb.fail($sformatf("longest link stall only %0d cycles", blocked));
      if (env.sb.ord.slice_changes == 0) env.sb.fail("no source changed slice between writes to one home");
      if (env.sb.ord.held_behind_link == 0) env.sb.fail("no write was sent on die before its predecessor's flit left");
    endtask
