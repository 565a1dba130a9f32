    // directed operations forked and counted
    int ops_open;
    int op_worst;

    task automatic fork_op(int socket, int kind, longint la, int agent);
      ops_open++;
      fork
        begin
          op(socket, kind, la, agent);
          ops_open--;
        end
      join_none
    endtask

    task automatic wait_ops(int limit, string step);
      for (int c = 0; c < limit && ops_open != 0; c += 16) env.wait_cycles(16);
      if (ops_open != 0) env.sb.fail($sformatf("%s: %0d operations still open", step, ops_open));
    endtask

    task automatic timed_op(int socket, int kind, longint la, int agent);
      longint start;
      int took;
      start = fence_now;
      op(socket, kind, la, agent);
      took = int'(fence_now - start);
      if (took > op_worst) op_worst = took;
      if (took > 1000) $display("[test] s%0d %s of %h took %0d cycles", socket, kind == OP_STORE ? "store" : "load", la, took);
    endtask

    // a request of the victim for the offender's line, kept on the link once the bridge has sent it
    task automatic open_entry(int victim, int offender, int kind, acb_opcode_e opcode, longint la,
                              output acb_link_hold request_hold);
      if (kind == OP_STORE) begin
        op(victim, OP_STORE, la);
        kind = OP_EVICT;
      end
      request_hold = env.links[env.link_index(victim, offender)].hold(opcode, la);
      fork_op(victim, kind, la, 6);
      for (int t = 0; t < 2000 && request_hold.item == null; t++) env.wait_cycles(1);
      if (request_hold.item == null) $fatal(1, "%s of %h never reached the link", opcode.name(), la);
    endtask

    // Injected responses and beats pass the unpacker's credit check, and a bridge that takes one
    // returns its credit, so the offender's count is spent for them.
    function void spend_injected(int victim, int offender, int responses, int beats);
      env.links[env.link_index(offender, victim)].credits[VC_RSP] -= responses;
      env.links[env.link_index(offender, victim)].credits[VC_DAT] -= beats;
    endfunction

    // whether a line shares the slice, bank and set of one of the given lines
    function bit shares_set(longint la, lines_queue lines);
      int set_bits;
      longint mask;
      set_bits = $clog2(cfg.sf_entries / (8 * cfg.sf_ways));
      mask = (longint'(1) << (set_bits + 1)) - 1;
      foreach (lines[i]) begin
        if (slice_of(la[LINE_ADDR_W-1:0]) == slice_of(lines[i][LINE_ADDR_W-1:0]) &&
            ((la >> 2) & mask) == ((lines[i] >> 2) & mask)) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // a line of the slice outside the sets of the given lines
    function longint line_apart(int home, int slice, int index, lines_queue taken);
      longint la;
      do la = env.line_at(home, slice, index); while (shares_set(la, taken));
      return la;
    endfunction

    // peer reads and HN snoops of fresh lines of one slice, each timed
    task automatic slice_traffic(int home, int slice, int base, lines_queue avoid, output int worst);
      longint snooped[4];
      longint fresh[8];
      for (int k = 0; k < 4; k++) begin
        snooped[k] = line_apart(home, slice, base + k, avoid);
        fresh[k] = line_apart(home, slice, base + 8 + k, avoid);
        fresh[4 + k] = line_apart(home, slice, base + 16 + k, avoid);
        op(peer(home, 1), OP_LOAD, snooped[k], 2);
      end
      op_worst = 0;
      for (int k = 0; k < 4; k++) begin
        fork
          timed_op(home, OP_STORE, snooped[k], 3);
          timed_op(peer(home, 2), OP_LOAD, fresh[k], 4);
          timed_op(peer(home, 1), OP_LOAD, fresh[4 + k], 5);
        join
      end
      worst = op_worst;
    endtask

    // Held lines of one slice and unrelated traffic of the same slice, which must not wait for the
    // hold. Sixteen on-die snoops and four peer reads of B's lines are held, and reads of sets where
    // one record does not list B displace that record. Every other line of the test is kept out of
    // those sets, because a record of C there would be as valid a victim as D's.
    task automatic hold_other_lines();
      longint held[$];
      longint mixed[$];
      longint fenced_at;
      longint spent;
      int a;
      int b;
      int c;
      int d;
      int s;
      int unfenced;
      int fenced;
      int limit;
      program_all_limits();
      cfg.hn_exclusive_pct = 0;
      a = 0;
      b = 1;
      c = 2;
      d = 3;
      s = int'(slice_of(set_line(a, 50, 0)));
      for (int set_index = 50; set_index < 54; set_index++) mixed.push_back(set_line(a, set_index, cfg.sf_ways - 1));
      for (int k = 0; k < 20; k++) begin
        held.push_back(line_apart(a, s, 500 + k, mixed));
        op(b, OP_LOAD, held[k]);
      end
      for (int set_index = 50; set_index < 54; set_index++) begin
        for (int k = 0; k < cfg.sf_ways; k++) op(k < cfg.sf_ways - 1 ? b : d, OP_LOAD, set_line(a, set_index, k));
      end
      slice_traffic(a, s, 600, mixed, unfenced);
      $display("[test] worst unrelated operation of slice %0d without a fence: %0d cycles", s, unfenced);

      env.cut_link(a, b);
      fenced_at = fence_now;
      wait_fence(a, index_of(a, b), 256, "home");
      for (int k = 0; k < 16; k++) fork_op(a, OP_STORE, held[k], 8 + k);
      for (int k = 16; k < 20; k++) fork_op(c, OP_LOAD, held[k], 8 + k);
      env.wait_cycles(TICK);
      slice_traffic(a, s, 700, mixed, fenced);

      // a new line in each mixed set evicts D's record, whose eviction is not held
      for (int set_index = 50; set_index < 54; set_index++) begin
        op_worst = fenced;
        timed_op(c, OP_LOAD, set_line(a, set_index, cfg.sf_ways), 2);
        fenced = op_worst;
      end
      env.wait_cycles(1000);
      spent = fence_now - fenced_at;
      $display("[test] worst unrelated operation during the hold: %0d cycles, done %0d cycles after the fence", fenced,
               spent);
      limit = 2 * unfenced + 256;
      if (spent >= TICK * (hold_ticks() - 1)) env.sb.fail("unrelated traffic outlasted the hold, so it was not measured in it");
      if (fenced > limit) begin
        env.sb.fail($sformatf("unrelated operation of the held slice took %0d cycles during the hold, %0d without, limit %0d",
                              fenced, unfenced, limit));
      end
      foreach (mixed[i]) expect_state(d, mixed[i], ST_I, "D's line in a set full of held records, during the hold");
      wait_ops(TICK * (hold_ticks() + 4), "held operations");
      if (fence_now - fenced_at <= (hold_ticks() - 1) * TICK) env.sb.fail("held operations ended before the hold did");
      expect_fence(c, 0, "C");
      expect_fence(d, 0, "D");
    endtask

    // a read parked behind a held read is held again for a second fence, and its requester must not
    // time out on the healthy home
    task automatic hold_parked_read();
      longint x;
      longint fenced_at;
      longint issued_at;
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
      cfg.watchdog = 400000;
      cfg.hn_exclusive_pct = 0;
      a = 0;
      b = 1;
      c = 2;
      d = 3;
      x = line(a, 96);
      op(b, OP_LOAD, x);
      expect_state(b, x, ST_S, "B reads");
      env.cut_link(a, b);
      fenced_at = fence_now;
      wait_fence(a, index_of(a, b), 256, "home");

      // C's read is held for B, D's read parks behind it, and C is fenced late in the hold
      fork
        op(c, OP_LOAD, x, 2);
        begin
          env.wait_cycles(200);
          issued_at = fence_now;
          op(d, OP_LOAD, x, 3);
          took = fence_now - issued_at;
        end
        begin
          env.wait_cycles((hold_ticks() - 5) * TICK);
          env.sb.broken[c] = 1;
          env.mark_held(c, a, 1);
          env.sb.cut_pair(a, c);
          env.apb_write(a, REG_FENCE, 1 << index_of(a, c));
        end
      join
      $display("[test] parked read ended %0d cycles after its issue, remote-home wait expires after %0d", took,
               earliest_expiry(limit_r, 1));
      expect_fence(d, 0, "D");
      expect_counter(d, REG_TIMEOUTS + 4 * index_of(d, a), 0, "TIMEOUTS of the home at D");
      expect_fence(a, (1 << index_of(a, b)) | (1 << index_of(a, c)), "home");
    endtask

    // B is fenced, D's read evicts a record listing B and C, and the eviction is held for B. C is
    // fenced late in that hold and the home's stores follow, so their on-die snoops are held for C.
    // B's hold ends first: the eviction sends its writeback to the HN, which orders it behind the
    // snoop of its line, and its HN wait stands still until C's hold ends.
    task automatic hold_evict_hn_wait();
      longint fenced_at;
      longint second_at;
      longint written_at;
      int a;
      int b;
      int c;
      int d;
      program_all_limits();
      cfg.hn_exclusive_pct = 0;
      cfg.hn_snp_inv_pct = 0;
      a = 0;
      b = 1;
      c = 2;
      d = 3;
      for (int k = 0; k < cfg.sf_ways; k++) begin
        op(b, OP_LOAD, set_line(a, 40, k));
        op(c, OP_LOAD, set_line(a, 40, k));
      end

      // the home alone fences B, then C
      env.sb.broken[b] = 1;
      env.mark_held(b, a, 1);
      env.sb.cut_pair(a, b);
      env.apb_write(a, REG_FENCE, 1 << index_of(a, b));
      fenced_at = fence_now;
      fork_op(d, OP_LOAD, set_line(a, 40, cfg.sf_ways), 4);
      while (fence_now - fenced_at < TICK * (hold_ticks() - 5)) env.wait_cycles(16);
      env.sb.broken[c] = 1;
      env.mark_held(c, a, 1);
      env.sb.cut_pair(a, c);
      env.apb_write(a, REG_FENCE, 1 << index_of(a, c));
      second_at = fence_now;
      clear_log(a);
      env.wait_cycles(300);
      for (int k = 0; k < cfg.sf_ways; k++) fork_op(a, OP_STORE, set_line(a, 40, k), 5 + k);

      // the eviction's writeback reaches the HN
      written_at = 0;
      fork
        while (written_at == 0) begin
          @(posedge die_vif[a].clk);
          for (int l = 0; l < n - 1; l++) begin
            if (die_vif[a].rx_valid[CH_REQ][l] === 1'b1 && die_vif[a].rx_msg[CH_REQ][l].opcode inside {OP_WB_CLEAN, OP_WB_DIRTY}) begin
              written_at = fence_now;
            end
          end
        end
      join_none
      wait_ops(TICK * (2 * hold_ticks() + 8), "eviction and stores");
      check_hold(fence_now - second_at, "stores of lines B and C held, one behind the eviction");
      $display("[test] eviction's writeback at the HN %0d cycles after the first fence, stores done %0d cycles later",
               written_at - fenced_at, fence_now - written_at);
      if (written_at == 0 || fence_now - written_at < TICK * limit_h) begin
        env.sb.fail("the eviction's writeback did not wait at the HN behind a held snoop for the HN limit");
      end
      expect_counter(a, REG_ERROR_COUNT, 0, "ERROR_COUNT of the home after the held snoops");
      expect_reg(a, REG_ERROR_INFO, 0, "ERROR_INFO of the home after the held snoops");
      for (int k = 0; k <= cfg.sf_ways; k++) op(d, OP_LOAD, set_line(a, 40, k));
    endtask

    // On-die snoops meet the eviction of a line whose fenced owner is lost: after the eviction has
    // read its record, ahead of its creation, and while the eviction is parked behind a peer read
    // that waits for the HN. Each line is poisoned once.
    task automatic hold_evict_poison_once();
      acb_hold reads[$];
      longint fenced_at;
      int stores_open;
      int sets[3];
      int a;
      int b;
      int c;
      int d;
      int p;
      program_all_limits();
      a = 0;
      b = 1;
      c = 2;
      d = 3;
      p = index_of(a, b);
      sets = '{44, 46, 48};
      foreach (sets[i]) begin
        for (int k = 0; k < cfg.sf_ways; k++) begin
          op(b, OP_STORE, set_line(a, sets[i], k));
          expect_state(b, set_line(a, sets[i], k), ST_M, "B stores");
        end
      end

      // the home alone fences the owner
      env.sb.broken[b] = 1;
      env.mark_held(b, a, 1);
      env.sb.cut_pair(a, b);
      env.apb_write(a, REG_FENCE, 1 << p);
      fenced_at = fence_now;
      clear_log(a);

      // the poison of code 7 would be cleared by the fence interrupt, so its interrupt stays off
      env.apb_write(a, REG_IRQ_ENABLE, 32'hBF);

      // D's read evicts one of B's lines of each set, and the home's stores snoop every one of them
      fork_op(d, OP_LOAD, set_line(a, sets[0], cfg.sf_ways), 4);
      env.wait_cycles(300);
      for (int k = 0; k < cfg.sf_ways; k++) fork_op(a, OP_STORE, set_line(a, sets[0], k), 5 + k);
      for (int k = 0; k < cfg.sf_ways; k++) fork_op(a, OP_STORE, set_line(a, sets[1], k), 12 + k);
      env.wait_cycles(300);
      fork_op(d, OP_LOAD, set_line(a, sets[1], cfg.sf_ways), 20);

      // C's reads own the third set's lines and wait at the HN, the eviction parks behind one of them,
      // and the stores' snoops are answered from the records as they stand
      for (int k = 0; k < cfg.sf_ways; k++) begin
        reads.push_back(env.die[a].port.hold(CH_REQ, OP_RD_SHARED, set_line(a, sets[2], k), 1, 1));
        fork_op(c, OP_LOAD, set_line(a, sets[2], k), 24 + k);
      end
      foreach (reads[i]) while (!reads[i].caught) env.wait_cycles(1);
      fork_op(d, OP_LOAD, set_line(a, sets[2], cfg.sf_ways), 21);
      env.wait_cycles(300);
      stores_open = cfg.sf_ways;
      for (int k = 0; k < cfg.sf_ways; k++) begin
        fork
          automatic int index = k;
          begin
            op(a, OP_STORE, set_line(a, sets[2], index), 28 + index);
            stores_open--;
          end
        join_none
      end

      // the reads' HN waits stood still while the snoops were held and start afresh now
      while (stores_open != 0 && fence_now - fenced_at < TICK * (hold_ticks() + 4)) env.wait_cycles(1);
      foreach (reads[i]) env.die[a].port.release_hold(reads[i]);
      wait_ops(TICK * 8, "stores of the fenced owner's lines");
      expect_counter(a, REG_POISONED + 4 * p, 3 * cfg.sf_ways, "POISONED after the stores");
      expect_counter(a, REG_ERROR_COUNT, 3 * cfg.sf_ways, "ERROR_COUNT after the stores");
      env.apb_write(a, REG_IRQ_ENABLE, 32'hFF);
      foreach (sets[i]) for (int k = 0; k <= cfg.sf_ways; k++) op(c, OP_LOAD, set_line(a, sets[i], k));
      expect_counter(a, REG_POISONED + 4 * p, 3 * cfg.sf_ways, "POISONED after later reads");
    endtask

    // A snoop from the home and a local read of the line reach the requester at every offset around
    // the writes of a writeback's beats into its line buffer. The writeback entry answers the snoop
    // with its data, and the read parks behind the entry.
    task automatic written_beats();
      int h;
      int r;
      int round;
      int writer;
      int answered;
      h = 0;
      r = 1;
      writer = 7;
      cfg.snoop_delay_max = 0;
      cfg.hn_snp_inv_pct = 0;
      round = 0;
      for (int k = 0; k < 2; k++) begin
        for (int offset = -16; offset <= 12; offset++) begin
          acb_link_hold snoop;
          acb_beat_t beats[2];
          longint x;
          int at[2];
          x = line(h, 800 + round);
          round++;
          op(r, OP_STORE, x);
          snoop = env.links[env.link_index(h, r)].hold(OP_SNP_UNIQUE, x);
          fork_op(h, OP_STORE, x, 2);
          for (int t = 0; t < 2000 && snoop.item == null; t++) env.wait_cycles(1);
          if (snoop.item == null) begin
            env.sb.fail($sformatf("round %0d: the home sent no snoop of %h", round, x));
            return;
          end

          env.die[r].port.keep_agent = writer;
          fork_op(r, OP_EVICT, x, writer);
          for (int t = 0; t < 2000 && env.die[r].port.kept_beats.size() < 2; t++) env.wait_cycles(1);
          if (env.die[r].port.kept_beats.size() < 2) begin
            env.sb.fail($sformatf("round %0d: the writeback of %h got no WR_GO", round, x));
            return;
          end
          env.die[r].port.keep_agent = -1;
          foreach (env.die[r].port.kept_beats[i]) beats[env.die[r].port.kept_beats[i].tag.beat] = env.die[r].port.kept_beats[i];
          env.die[r].port.kept_beats.delete();

          // the home's answer to its HN carries the writeback's data
          answered = 0;
          fork
            begin
              for (int t = 0; t < 20000 && answered == 0; t++) begin
                @(posedge die_vif[h].clk);
                for (int l = 0; l < n - 1; l++) begin
                  for (int slot = 0; slot < DIE_RSP_SLOTS; slot++) begin
                    if (die_vif[h].rx_rsp_valid[l][slot] === 1'b1 && die_vif[h].rx_rsp_msg[l][slot].opcode == OP_SNP_RESP &&
                        longint'(die_vif[h].rx_rsp_msg[l][slot].addr) == x) begin
                      answered = die_vif[h].rx_rsp_msg[l][slot].data_follows ? 1 : 2;
                    end
                  end
                end
              end
            end
          join_none

          // beat k at cycle 0, the other beat 40 cycles away, snoop and read at the offset
          at[k] = 0;
          at[1-k] = k == 0 ? 40 : -40;
          for (int t = -40; t <= 40; t++) begin
            foreach (beats[i]) if (at[i] == t) env.die[r].port.tx_beats.push_back(beats[i]);
            if (t == offset) begin
              env.links[env.link_index(h, r)].release_hold(snoop);
              fork_op(r, OP_LOAD, x, 9);
            end
            env.wait_cycles(1);
          end
          wait_ops(20000, $sformatf("beat %0d offset %0d", k, offset));
          if (answered != 1) env.sb.fail($sformatf("beat %0d offset %0d: the home answered its HN %s", k, offset,
                                                   answered == 0 ? "not at all" : "without the writeback's data"));
          expect_fence(h, 0, "home");
          expect_fence(r, 0, "requester");
        end
      end
    endtask

    // the home alone fences a peer
    task automatic fence_at_home(int home, int socket);
      env.sb.broken[socket] = 1;
      env.mark_held(socket, home, 1);
      env.sb.cut_pair(home, socket);
      env.apb_write(home, REG_FENCE, 1 << index_of(home, socket));
    endtask

    // every line of a slice of the home, one set and way per index: the bank and set bits sit
    // just above the two home bits, which the interleave leaves to the home
    function longint slice_set_line(int home, int set_index, int k);
      int set_bits;
      int pos;
      int tag;
      longint la;
      set_bits = $clog2(cfg.sf_entries / (8 * cfg.sf_ways));
      la = longint'(home) | (longint'(set_index % (1 << (set_bits + 1))) << 2);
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

    // loads forked sixteen at a time
    task automatic load_all(int socket, lines_queue lines);
      for (int first = 0; first < lines.size(); first += 16) begin
        for (int k = first; k < first + 16 && k < lines.size(); k++) fork_op(socket, OP_LOAD, lines[k], 8 + k - first);
        wait_ops(40000, "loads");
      end
    endtask

    // C's home entries at A are all held for B, so C's next read waits in the link's request FIFO.
    // D is fenced late in B's hold while that read waits, and the read must not be held for D.
    task automatic hold_request_fifo();
      longint held[4];
      longint x;
      longint fenced_at;
      longint issued_at;
      longint took;
      int a;
      int b;
      int c;
      int d;
      int s;
      limit_s = 2;
      limit_h = 3;
      limit_f = 1;
      limit_t = 1;
      limit_r = 100;
      program_all_limits();
      cfg.watchdog = 400000;
      cfg.hn_exclusive_pct = 0;
      a = 0;
      b = 1;
      c = 2;
      d = 3;
      x = line(a, 97);
      s = int'(slice_of(x));
      set_quota(a, c, REG_HT_QUOTA, 1, $size(held));
      foreach (held[k]) begin
        held[k] = env.line_at(a, s, 520 + k);
        op(b, OP_LOAD, held[k]);
      end
      op(d, OP_LOAD, x);
      env.cut_link(a, b);
      fenced_at = fence_now;
      wait_fence(a, index_of(a, b), 256, "home");

      // C's reads of B's lines take C's every entry of the slice and are held
      foreach (held[k]) fork_op(c, OP_LOAD, held[k], 2 + k);
      env.wait_cycles(300);
      fork
        begin
          issued_at = fence_now;
          op(c, OP_LOAD, x, 7);
          took = fence_now - issued_at;
        end
        begin
          while (fence_now - fenced_at < TICK * (hold_ticks() - 5)) env.wait_cycles(16);
          fence_at_home(a, d);
        end
      join
      wait_ops(TICK * 8, "held reads");
      $display("[test] read behind the held entries ended %0d cycles after its issue, remote-home wait expires after %0d",
               took, earliest_expiry(limit_r, 1));
      if (took > TICK * hold_ticks() + HOLD_SERVICE) begin
        env.sb.fail($sformatf("C's read took %0d cycles, past the hold of %0d ticks that began before it", took,
                              hold_ticks()));
      end
      expect_fence(c, 0, "C");
      expect_counter(c, REG_TIMEOUTS + 4 * index_of(c, a), 0, "TIMEOUTS of the home at C");
      expect_fence(a, (1 << index_of(a, b)) | (1 << index_of(a, d)), "home");
    endtask

    // As above, but the home's store of the line follows D's fence while C's read still waits in the
    // request FIFO, so its on-die snoop arrives held for D before the read takes its entry. The read
    // must not wait for D's hold, and the home must stay healthy at C.
    task automatic hold_second_fence();
      longint held[4];
      longint x;
      longint fenced_at;
      longint second_at;
      longint issued_at;
      longint took;
      int a;
      int b;
      int c;
      int d;
      int s;
      limit_s = 2;
      limit_h = 3;
      limit_f = 1;
      limit_t = 1;
      limit_r = 100;
      program_all_limits();
      cfg.watchdog = 400000;
      cfg.hn_exclusive_pct = 0;
      cfg.hn_snp_inv_pct = 0;
      a = 0;
      b = 1;
      c = 2;
      d = 3;
      x = line(a, 99);
      s = int'(slice_of(x));
      set_quota(a, c, REG_HT_QUOTA, 1, $size(held));
      foreach (held[k]) begin
        held[k] = env.line_at(a, s, 560 + k);
        op(b, OP_LOAD, held[k]);
      end
      op(d, OP_LOAD, x);
      env.cut_link(a, b);
      fenced_at = fence_now;
      wait_fence(a, index_of(a, b), 256, "home");

      foreach (held[k]) fork_op(c, OP_LOAD, held[k], 2 + k);
      env.wait_cycles(300);
      fork
        begin
          issued_at = fence_now;
          op(c, OP_LOAD, x, 7);
          took = fence_now - issued_at;
        end
        begin
          while (fence_now - fenced_at < TICK * (hold_ticks() - 5)) env.wait_cycles(16);
          fence_at_home(a, d);
          second_at = fence_now;
          env.wait_cycles(300);
          fork_op(a, OP_STORE, x, 8);
        end
      join
      wait_ops(TICK * (hold_ticks() + 8), "held reads and the home's store");
      $display("[test] read behind the held entries ended %0d cycles after its issue, %0d after the second fence",
               took, issued_at + took - second_at);
      if (took > TICK * hold_ticks() + HOLD_SERVICE) begin
        env.sb.fail($sformatf("C's read took %0d cycles, past the hold of %0d ticks that began before it", took,
                              hold_ticks()));
      end
      expect_fence(c, 0, "C");
      expect_counter(c, REG_TIMEOUTS + 4 * index_of(c, a), 0, "TIMEOUTS of the home at C");
      expect_fence(a, (1 << index_of(a, b)) | (1 << index_of(a, d)), "home");
    endtask

    // C's reads displace records that list only B, one in each of as many sets of a slice as the
    // victim buffer has records. A read whose victim lists no held peer must still go on at normal
    // latency.
    task automatic hold_victim_share();
      lines_queue b_lines;
      lines_queue c_lines;
      lines_queue d_lines;
      int a;
      int b;
      int c;
      int d;
      int sets;
      int unfenced;
      int fenced;
      int limit;
      program_all_limits();
      cfg.cache_lines = 1 << 20;
      cfg.hn_exclusive_pct = 0;
      cfg.watchdog = 400000;
      a = 0;
      b = 1;
      c = 2;
      d = n > 3 ? 3 : 2;
      sets = 2 * cfg.sf_entries / (8 * cfg.sf_ways);
      if (sets < SF_VB_DEPTH + 2) $fatal(1, "%0d sets per slice cannot fill a victim buffer of %0d", sets, SF_VB_DEPTH);
      for (int set_index = 0; set_index < SF_VB_DEPTH; set_index++) begin
        for (int k = 0; k < cfg.sf_ways; k++) b_lines.push_back(slice_set_line(a, set_index, k));
        c_lines.push_back(slice_set_line(a, set_index, cfg.sf_ways));
      end
      for (int set_index = SF_VB_DEPTH; set_index < SF_VB_DEPTH + 2; set_index++) begin
        for (int k = 0; k < cfg.sf_ways; k++) d_lines.push_back(slice_set_line(a, set_index, k));
      end
      load_all(b, b_lines);
      load_all(d, d_lines);

      // a read that displaces D's record, without a fence
      op_worst = 0;
      timed_op(c, OP_LOAD, slice_set_line(a, SF_VB_DEPTH, cfg.sf_ways), 2);
      unfenced = op_worst;

      env.cut_link(a, b);
      wait_fence(a, index_of(a, b), 256, "home");
      load_all(c, c_lines);
      op_worst = 0;
      timed_op(c, OP_LOAD, slice_set_line(a, SF_VB_DEPTH + 1, cfg.sf_ways), 3);
      fenced = op_worst;
      limit = 2 * unfenced + 256;
      $display("[test] read over an unheld victim: %0d cycles without a fence, %0d after %0d victims that list B, limit %0d",
               unfenced, fenced, SF_VB_DEPTH, limit);
      if (fenced > limit) env.sb.fail($sformatf("read over an unheld victim took %0d cycles, limit %0d", fenced, limit));
      env.wait_cycles(TICK * (hold_ticks() + 2));
      expect_fence(c, 0, "C");
      if (d != c) expect_fence(d, 0, "D");
      expect_fence(a, 1 << index_of(a, b), "home");
    endtask

    // Sixteen evictions of B's lines reach the HN before B's fence, and the home's stores of their
    // lines then snoop on the eviction's record after the fence. The held share fills with evictions
    // of records that list B, and C's reads fill the rest of the victim buffer with evictions kept
    // at the HN. A read over an unheld victim must still find a record at normal latency.
    task automatic hold_victim_records();
      acb_hold waiting[$];
      acb_hold writebacks[$];
      lines_queue b_lines;
      lines_queue d_lines;
      longint evicted[$];
      longint fenced_at;
      longint probe_at;
      int a;
      int b;
      int c;
      int d;
      int unfenced;
      int fenced;
      int limit;
      limit_s = 2;
      limit_h = 64;
      limit_f = 1;
      limit_t = 1;
      limit_r = 583;
      program_all_limits();
      cfg.cache_lines = 1 << 20;
      cfg.hn_exclusive_pct = 0;
      cfg.watchdog = 400000;
      a = 0;
      b = 1;
      c = 2;
      d = 3;
      if (2 * cfg.sf_entries / (8 * cfg.sf_ways) < 106) $fatal(1, "the test needs 106 sets in a slice");
      for (int set_index = 0; set_index < 40; set_index++) begin
        for (int k = 0; k < cfg.sf_ways; k++) b_lines.push_back(slice_set_line(a, set_index, k));
      end
      for (int set_index = 40; set_index < 106; set_index++) begin
        for (int k = 0; k < cfg.sf_ways; k++) d_lines.push_back(slice_set_line(a, set_index, k));
      end
      load_all(b, b_lines);
      load_all(d, d_lines);

      op_worst = 0;
      timed_op(d, OP_LOAD, slice_set_line(a, 105, cfg.sf_ways), 2);
      unfenced = op_worst;

      // C's reads evict one of B's lines in each of sets 0 to 15, and the HN keeps their writebacks
      for (int set_index = 0; set_index < 16; set_index++) begin
        for (int k = 0; k < cfg.sf_ways; k++) waiting.push_back(env.die[a].port.hold(CH_REQ, OP_WB_CLEAN, slice_set_line(a, set_index, k), 1, 1));
      end
      for (int set_index = 0; set_index < 16; set_index++) start_read(c, slice_set_line(a, set_index, cfg.sf_ways), 8 + set_index);
      for (int t = 0; t < 40000 && (reads_open != 0 || caught(waiting) < 16); t += 16) env.wait_cycles(16);
      foreach (waiting[i]) begin
        if (waiting[i].caught) writebacks.push_back(waiting[i]);
        else env.die[a].port.release_hold(waiting[i]);
      end
      if (writebacks.size() != 16) begin
        env.sb.fail($sformatf("%0d of 16 evictions reached the HN before the fence", writebacks.size()));
        foreach (writebacks[i]) env.die[a].port.release_hold(writebacks[i]);
        return;
      end
      foreach (writebacks[i]) evicted.push_back(writebacks[i].la);

      // the home's stores snoop the evicted lines after the fence, then the writebacks go on to the HN
      env.cut_link(a, b);
      fenced_at = fence_now;
      wait_fence(a, index_of(a, b), 256, "home");
      foreach (evicted[i]) fork_op(a, OP_STORE, evicted[i], 8 + i);
      env.wait_cycles(1000);
      foreach (writebacks[i]) env.die[a].port.release_hold(writebacks[i]);

      // 24 victims that list B take the held share, while the home's stores may still wait
      for (int first = 16; first < 40; first += 12) begin
        for (int set_index = first; set_index < first + 12; set_index++) start_read(c, slice_set_line(a, set_index, cfg.sf_ways), 8 + set_index - first);
        wait_reads(4000, "reads over held victims");
      end

      // 64 victims that list only D, whose writebacks the HN keeps, take most of the rest
      waiting.delete();
      for (int set_index = 40; set_index < 104; set_index++) begin
        for (int k = 0; k < cfg.sf_ways; k++) waiting.push_back(env.die[a].port.hold(CH_REQ, OP_WB_CLEAN, slice_set_line(a, set_index, k), 1, 1));
      end
      for (int first = 40; first < 104; first += 16) begin
        for (int set_index = first; set_index < first + 16; set_index++) start_read(c, slice_set_line(a, set_index, cfg.sf_ways), 8 + set_index - first);
        for (int t = 0; t < 4000 && reads_open != 0; t += 16) env.wait_cycles(16);
      end
      env.wait_cycles(2000);

      probe_at = fence_now;
      op_worst = 0;
      timed_op(d, OP_LOAD, slice_set_line(a, 104, cfg.sf_ways), 3);
      fenced = op_worst;
      limit = 2 * unfenced + 256;
      $display("[test] read over an unheld victim: %0d cycles without a fence, %0d with the victim buffer taken, limit %0d, %0d reads of C open",
               unfenced, fenced, limit, reads_open);
      if (probe_at - fenced_at >= TICK * (hold_ticks() - 1)) env.sb.fail("the read over an unheld victim was issued after the hold");
      if (fenced > limit) env.sb.fail($sformatf("read over an unheld victim took %0d cycles during the hold, limit %0d", fenced, limit));

      foreach (waiting[i]) env.die[a].port.release_hold(waiting[i]);
      for (int t = 0; t < TICK * (hold_ticks() + 8) && reads_open != 0; t += 16) env.wait_cycles(16);
      if (reads_open != 0) env.sb.fail($sformatf("%0d reads of C still open", reads_open));
      wait_ops(TICK * (hold_ticks() + 8), "stores of the evicted lines");
      expect_fence(c, 0, "C");
      expect_fence(d, 0, "D");
      expect_fence(a, 1 << index_of(a, b), "home");
    endtask

    // Twenty HN snoops of B's lines in one slice are held, more than the hold queue and the
    // engine's on-die entries take. An HN snoop of another line of the slice and D's read ordered
    // behind it at the HN must go on at normal latency.
    task automatic hold_queue_full();
      longint held[20];
      longint other[2];
      int a;
      int b;
      int c;
      int d;
      int s;
      int took[2];
      int limit;
      program_all_limits();
      cfg.hn_exclusive_pct = 0;
      cfg.hn_snp_inv_pct = 0;
      a = 0;
      b = 1;
      c = 2;
      d = 3;
      s = int'(slice_of(line(a, 98)));
      foreach (held[k]) begin
        held[k] = env.line_at(a, s, 540 + k);
        op(b, OP_LOAD, held[k]);
      end
      foreach (other[i]) begin
        other[i] = env.line_at(a, s, 580 + i);
        op(c, OP_LOAD, other[i]);
      end

      // the home's store snoops C's line and D's read follows it, once without a fence
      for (int i = 0; i < 2; i++) begin
        if (i == 1) begin
          env.cut_link(a, b);
          wait_fence(a, index_of(a, b), 256, "home");
          foreach (held[k]) fork_op(a, OP_STORE, held[k], 8 + k);
          env.wait_cycles(2000);
        end
        fork_op(a, OP_STORE, other[i], 3);
        env.wait_cycles(200);
        op_worst = 0;
        timed_op(d, OP_LOAD, other[i], 4);
        took[i] = op_worst;
      end
      limit = 2 * took[0] + 256;
      $display("[test] read behind an HN snoop: %0d cycles without a fence, %0d with %0d snoops held, limit %0d",
               took[0], took[1], $size(held), limit);
      if (took[1] > limit) env.sb.fail($sformatf("read behind an HN snoop took %0d cycles, limit %0d", took[1], limit));
      wait_ops(TICK * (hold_ticks() + 8), "held stores");
      expect_fence(d, 0, "D");
      expect_fence(c, 0, "C");
      expect_fence(a, 1 << index_of(a, b), "home");
    endtask

    // An HN snoop of a line whose eviction is parked behind a peer read that waits at the HN. The
    // snoop writes the buffered record without B, so neither the read nor the eviction snoops B
    // again. In the second round B is fenced first, and its poison is taken once.
    task automatic r7_10();
      int a;
      int b;
      int c;
      int d;
      a = 0;
      b = 1;
      c = 2;
      d = 3;
      // a hold of one tick
      limit_h = 16;
      limit_r = 140;
      program_all_limits();
      cfg.hn_snp_inv_pct = 0;
      cfg.silent_drop_pct = 100;
      parked_eviction(a, b, c, d, 60, 0);
      parked_eviction(a, b, c, d, 62, 1);
    endtask

    task automatic parked_eviction(int a, int b, int c, int d, int set_index, bit fenced);
      longint x;
      acb_hold read;
      acb_link_seen snoops[$];
      string step;
      int held;
      int loads;
      int p;
      bit stored;
      p = index_of(a, b);
      step = fenced ? "fenced owner" : "healthy owner";
      x = set_line(a, set_index, 0);
      env.sb.watched[x] = 1;
      op(b, OP_STORE, x);
      expect_state(b, x, ST_M, {step, ": B stores"});
      for (int k = 1; k < cfg.sf_ways; k++) op(d, OP_LOAD, set_line(a, set_index, k));

      // C's read owns the line and waits at the HN
      read = env.die[a].port.hold(CH_REQ, OP_RD_SHARED, x, 1, 1);
      fork_op(c, OP_LOAD, x, 4);
      for (int t = 0; t < 2000 && !read.caught; t++) env.wait_cycles(1);
      if (!read.caught) $fatal(1, "%s: C's read of %h never reached the HN", step, x);

      // D's reads of new lines of the set go on until every way holds one of D's records, so X's
      // record is in the victim buffer and its eviction is parked behind C's read
      loads = 0;
      do begin
        op(d, OP_LOAD, set_line(a, set_index, cfg.sf_ways + loads), 5);
        loads++;
        env.wait_cycles(400);
        held = 0;
        for (int k = 1; k < cfg.sf_ways + loads; k++) held += state(d, set_line(a, set_index, k)) != ST_I;
      end while (held < cfg.sf_ways && loads < 3 * cfg.sf_ways);
      if (held < cfg.sf_ways) $fatal(1, "%s: X's record was not displaced after %0d reads", step, loads);
      $display("[test] %s: X's record displaced after %0d reads of new lines", step, loads);

      if (fenced) begin
        clear_log(a);
        env.cut_link(a, b);
        wait_fence(a, p, 256, step);
      end

      // the home's store snoops the bridge, which answers beside the read and the parked eviction
      stored = 0;
      fork
        begin
          op(a, OP_STORE, x, 6);
          stored = 1;
        end
      join_none
      for (int t = 0; t < 3000 && !stored; t++) env.wait_cycles(1);
      if (!stored) env.sb.fail($sformatf("%s: the HN snoop of %h waited for the parked eviction or the read", step, x));
      if (fenced) begin
        expect_counter(a, REG_POISONED + 4 * p, 1, {step, ": POISONED after the HN snoop"});
        expect_counter(a, REG_ERROR_COUNT, 2, {step, ": ERROR_COUNT after the HN snoop"});
        expect_log(a, ERROR_LINK_DOWN, p, step);
      end else begin
        expect_state(b, x, ST_I, {step, ": B after the HN snoop"});
      end

      env.die[a].port.release_hold(read);
      wait_ops(TICK * 8, {step, ": C's read"});
      for (int t = 0; t < TICK * 8 && !stored; t += 16) env.wait_cycles(16);
      env.wait_cycles(2000);
      expect_state(c, x, ST_I, {step, ": C after the eviction"});

      // the read took the record as the snoop wrote it, and the eviction the record the read wrote
      for (int i = 0; i < env.sb.seen[x].size(); i++) begin
        if (is_snoop(env.sb.seen[x][i].msg.opcode)) snoops.push_back(env.sb.seen[x][i]);
      end
      if (fenced) begin
        expect_counter(a, REG_POISONED + 4 * p, 1, {step, ": POISONED after the read and the eviction"});
        expect_counter(a, REG_ERROR_COUNT, 2, {step, ": ERROR_COUNT after the read and the eviction"});
        if (snoops.size() != 1 || snoops[0].dst != c || snoops[0].msg.opcode != OP_SNP_INV) begin
          env.sb.fail($sformatf("%s: %0d snoops of %h, expected SNP_INV to C only", step, snoops.size(), x));
        end
      end else if (snoops.size() != 2 || snoops[0].dst != b || snoops[0].msg.opcode != OP_SNP_UNIQUE ||
                   snoops[1].dst != c || snoops[1].msg.opcode != OP_SNP_INV) begin
        env.sb.fail($sformatf("%s: %0d snoops of %h, expected SNP_UNIQUE to B, then SNP_INV to C", step,
                              snoops.size(), x));
      end
      foreach (snoops[i]) begin
        $display("[test] %s: snoop %0d of %h: %s to s%0d", step, i, x, snoops[i].msg.opcode.name(), snoops[i].dst);
      end
    endtask

    // slice, bank and set of a line as the interface specification folds them
    function longint sf_set_key(longint la);
      int set_bits;
      longint slice;
      longint set_index;
      set_bits = $clog2(cfg.sf_entries / (8 * cfg.sf_ways));
      slice = (la ^ (la >> 11) ^ (la >> 22) ^ (la >> 33)) & 3;
      set_index = (la >> 3) & ((longint'(1) << set_bits) - 1);
      return (slice << 32) | (((la >> 2) & 1) << 31) | set_index;
    endfunction

    // Every record of one set lists C, and B's reads of those lines wait in C's hold. D's read of
    // another line of the set must displace one of them and go on at normal latency, because a hold
    // never reaches reads outside its hold set through a set's capacity. At three sockets B is D.
    task automatic hold_full_set();
      lines_queue held;
      longint fresh;
      longint fenced_at;
      int a;
      int b;
      int c;
      int d;
      int unfenced;
      int fenced;
      int limit;
      int kept;
      program_all_limits();
      cfg.hn_exclusive_pct = 0;
      cfg.watchdog = 400000;
      a = 0;
      b = 1;
      c = 2;
      d = n > 3 ? 3 : 1;
      for (int k = 0; k < cfg.sf_ways; k++) held.push_back(set_line(a, 20, k));
      fresh = set_line(a, 20, cfg.sf_ways);

      // the lines share one set, and the baseline set is another
      foreach (held[k]) begin
        if (sf_set_key(held[k]) != sf_set_key(fresh)) $fatal(1, "%h and %h are in different sets", held[k], fresh);
      end
      if (sf_set_key(set_line(a, 21, 0)) == sf_set_key(fresh)) $fatal(1, "baseline set equals the held set");

      // a read that displaces one of C's records, without a fence
      for (int k = 0; k < cfg.sf_ways; k++) op(c, OP_LOAD, set_line(a, 21, k));
      op_worst = 0;
      timed_op(d, OP_LOAD, set_line(a, 21, cfg.sf_ways), 2);
      unfenced = op_worst;

      // C's records fill the set, then C is fenced and B's reads of those lines are held
      foreach (held[k]) op(c, OP_LOAD, held[k]);
      env.cut_link(a, c);
      fenced_at = fence_now;
      wait_fence(a, index_of(a, c), 256, "home");
      foreach (held[k]) fork_op(b, OP_LOAD, held[k], 8 + k);
      env.wait_cycles(2000);
      if (ops_open != cfg.sf_ways) env.sb.fail($sformatf("%0d of B's %0d reads still open before D's read", ops_open,
                                                         cfg.sf_ways));

      op_worst = 0;
      timed_op(d, OP_LOAD, fresh, 3);
      fenced = op_worst;
      limit = 2 * unfenced + 256;
      $display("[test] read of a fifth line of the set: %0d cycles without a fence, %0d with every record held, limit %0d",
               unfenced, fenced, limit);
      if (fence_now - fenced_at >= TICK * (hold_ticks() - 1)) env.sb.fail("D's read ended after the hold, so it waited for it");
      if (fenced > limit) env.sb.fail($sformatf("D's read of %h took %0d cycles during the hold, limit %0d", fresh, fenced,
                                                limit));
      expect_state(d, fresh, ST_S, "D's read of a fifth line");

      // B's reads go on after the hold, and the eviction of the displaced record takes one line back
      wait_ops(TICK * (hold_ticks() + 4), "B's held reads");
      check_hold(fence_now - fenced_at, "B's held reads");
      env.wait_cycles(2000);
      kept = state(d, fresh) != ST_I;
      foreach (held[k]) kept += state(b, held[k]) != ST_I;
      if (kept != cfg.sf_ways) env.sb.fail($sformatf("B and D hold %0d lines of the set, expected %0d", kept, cfg.sf_ways));
      expect_counter(d, REG_TIMEOUTS + 4 * index_of(d, a), 0, "TIMEOUTS of the home at D");
      expect_counter(b, REG_TIMEOUTS + 4 * index_of(b, a), 0, "TIMEOUTS of the home at B");
      expect_fence(b, 0, "B");
      expect_fence(d, 0, "D");
      expect_fence(a, 1 << index_of(a, c), "home");
    endtask
