    task automatic record_test();
      case (name)
        "clean_unique_lost": clean_unique_lost();
        "wb_snoop_twice": wb_snoop_twice();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

    // snoops a home sent on its links for a watched line, from one place in the list on
    function int home_snoops(int home, longint la, int first);
      int count;
      count = 0;
      for (int i = first; i < env.sb.seen[la].size(); i++) begin
        if (env.sb.seen[la][i].src == home && is_snoop(env.sb.seen[la][i].msg.opcode)) count++;
      end
      return count;
    endfunction

    // evictions of a watched line at its home: SNP_INV on a link, or a writeback of an engine entry on die
    int eviction_writebacks[longint];

    task automatic eviction_monitor(int home);
      forever begin
        @(posedge die_vif[home].clk);
        for (int l = 0; l < n - 1; l++) begin
          acb_msg_t m;
          acb_txn_t txn;
          if (die_vif[home].rx_valid[CH_REQ][l] !== 1'b1) continue;
          m = die_vif[home].rx_msg[CH_REQ][l];
          txn = acb_txn_t'(m.txn);
          if (m.opcode inside {OP_WB_DIRTY, OP_WB_CLEAN} && txn.unit == UNIT_SNP) begin
            if (eviction_writebacks.exists(longint'(m.addr))) eviction_writebacks[longint'(m.addr)]++;
            else eviction_writebacks[longint'(m.addr)] = 1;
          end
        end
      end
    endtask

    function int evictions_of(int home, longint la);
      int count;
      count = eviction_writebacks.exists(la) ? eviction_writebacks[la] : 0;
      if (!env.sb.seen.exists(la)) return count;
      for (int i = 0; i < env.sb.seen[la].size(); i++) begin
        if (env.sb.seen[la][i].src == home && env.sb.seen[la][i].msg.opcode == OP_SNP_INV) count++;
      end
      return count;
    endfunction

    task automatic read_everywhere(longint la);
      for (int s = 0; s < n; s++) op(s, OP_LOAD, la, 1);
    endtask

    // An HN snoop takes the requester's shared copy while its CLEAN_UNIQUE waits for the HN grant, and an
    // eviction of the line is parked behind the upgrade. The upgrade then finds the requester gone and
    // must be answered as a RD_UNIQUE.
    task automatic clean_unique_lost();
      bit caught;
      int h;
      int r;
      int set_index;
      longint x;
      acb_hold hn_hold;
      acb_hold acks[$];
      bit upgraded;
      h = 0;
      r = peer(h, 0);
      set_index = 5;
      cfg.hn_exclusive_pct = 0;
      cfg.rd_unique_upgrade_pct = 0;
      cfg.hn_snp_inv_pct = 0;
      cfg.silent_drop_pct = 0;
      x = set_line(h, set_index, 0);
      env.sb.watched[x] = 1;
      fork
        eviction_monitor(h);
      join_none

      op(r, OP_LOAD, x, 1);
      expect_state(r, x, ST_S, "RD_SHARED");

      // upgrade held at the HN
      hn_hold = env.die[h].port.hold(CH_REQ, OP_RD_UNIQUE, x, 0, 1);
      upgraded = 0;
      fork
        named_read_watch(r, x, 2);
        begin
          op(r, OP_STORE, x, 2);
          upgraded = 1;
        end
      join_none
      wait_caught(hn_hold, 3000, "RD_UNIQUE of the CLEAN_UNIQUE at the HN", caught);
      if (named_txn < 0) env.sb.fail("the upgrade left no request on the die");

      // pinned ways, then the read that evicts X
      for (int k = 1; k < cfg.sf_ways; k++) begin
        acb_hold ack;
        ack = env.die[r].port.hold(CH_RSP, OP_ACK, set_line(h, set_index, k));
        acks.push_back(ack);
        op(r, OP_LOAD, set_line(h, set_index, k), 3);
        if (!ack.caught) env.sb.fail($sformatf("ACK of set line %0d not held", k));
      end
      op(r, OP_LOAD, set_line(h, set_index, cfg.sf_ways), 4);
      env.wait_cycles(200);
      if (evictions_of(h, x) != 0) env.sb.fail("the eviction of X ran ahead of the CLEAN_UNIQUE that owns X");

      // HN snoop from a home store, then the HN grant
      op(h, OP_STORE, x, 5);
      expect_state(r, x, ST_I, "HN SNP_UNIQUE");
      if (named_ended) env.sb.fail("the CLEAN_UNIQUE was answered before its HN grant");
      env.die[h].port.release_hold(hn_hold);
      for (int c = 0; c < 5000 && !upgraded; c++) env.wait_cycles(1);
      if (!upgraded) env.sb.fail("the CLEAN_UNIQUE never completed");

      // the HN held I after the snoop and grants E, and no peer gave data, so the RD_UNIQUE row gives E
      if (!named_ended) begin
        env.sb.fail("no answer to the CLEAN_UNIQUE on the die");
      end else if (named_answer.opcode != OP_GRANT || !named_answer.data_follows || named_answer.state != ST_E ||
                   named_answer.resp != RESP_OK) begin
        env.sb.fail($sformatf("CLEAN_UNIQUE after the requester lost its copy: seen %s %s state %s data_follows %0d, expected GRANT RESP_OK state E with data",
                              named_answer.opcode.name(), named_answer.resp.name(), state_name(named_answer.state),
                              named_answer.data_follows));
      end
      for (int c = 0; c < 200 && named_beats < 2; c++) env.wait_cycles(1);
      if (named_beats != 2) env.sb.fail($sformatf("%0d beats with the answer to the CLEAN_UNIQUE, expected 2", named_beats));
      named_watch_stop = 1;
      expect_state(r, x, ST_M, "store after the CLEAN_UNIQUE");

      foreach (acks[k]) env.die[r].port.release_hold(acks[k]);
      env.drain();
      if (evictions_of(h, x) == 0) env.sb.fail("no eviction of X was created");
      $display("[test] answer %s state %s, %0d beats, %0d eviction messages of %h", named_answer.opcode.name(),
               state_name(named_answer.state), named_beats, evictions_of(h, x), x);
      read_everywhere(x);
    endtask

    // The HN snoops the bridge twice while it keeps back the WR_GO of the peer's writeback. The first
    // snoop takes the writeback's data and drops the peer from the record, so neither snoops the peer.
    task automatic wb_snoop_twice();
      bit caught;
      int h;
      int r;
      int first;
      longint x;
      acb_hold wr_go;
      acb_msg_t answer;
      bit ok;
      h = 0;
      r = peer(h, 0);
      x = line(h, 90);
      env.sb.watched[x] = 1;
      op(r, OP_STORE, x, 1);
      expect_state(r, x, ST_M, "store");

      wr_go = env.die[h].port.hold(CH_RSP, OP_WR_GO, x);
      op(r, OP_EVICT, x, 2);
      wait_caught(wr_go, 3000, "WR_GO of the home's WB_DIRTY", caught);

      first = env.sb.seen[x].size();
      env.die[h].hn.snoop_bridge(OP_SNP_SHARED, x, answer, ok);
      if (!ok) env.sb.fail("SNP_SHARED not answered");
      else if (answer.state != ST_S || !answer.data_follows || !answer.dirty) begin
        env.sb.fail($sformatf("SNP_SHARED answered %s data_follows %0d dirty %0d, expected S with the writeback's data",
                              state_name(answer.state), answer.data_follows, answer.dirty));
      end
      if (home_snoops(h, x, first) != 0) begin
        env.sb.fail($sformatf("SNP_SHARED: the home snooped %0d peers, expected none", home_snoops(h, x, first)));
      end

      first = env.sb.seen[x].size();
      env.die[h].hn.snoop_bridge(OP_SNP_UNIQUE, x, answer, ok);
      if (!ok) env.sb.fail("SNP_UNIQUE not answered");
      else if (answer.state != ST_I) env.sb.fail($sformatf("SNP_UNIQUE answered %s", state_name(answer.state)));
      for (int i = first; i < env.sb.seen[x].size(); i++) begin
        if (env.sb.seen[x][i].src == h && is_snoop(env.sb.seen[x][i].msg.opcode)) begin
          env.sb.fail($sformatf("SNP_UNIQUE: the home sent %s to s%0d, expected no snoop",
                                env.sb.seen[x][i].msg.opcode.name(), env.sb.seen[x][i].dst));
        end
      end

      env.die[h].port.release_hold(wr_go);
      env.drain();
      read_everywhere(x);
    endtask

