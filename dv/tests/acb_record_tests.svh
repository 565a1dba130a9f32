    task automatic record_test();
      case (name)
        "clean_unique_lost": clean_unique_lost();
        "wb_snoop_twice": wb_snoop_twice();
        "bridge_fields": bridge_fields();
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

    // Fields of the RETRY, CREDIT_GRANT and own COMP messages of the bridge. Expected values are built
    // from the request and the rules of "Retry and credit grant on die", and every other field is zero.
    acb_msg_t field_requests[longint];
    bit field_route_error[longint];
    int field_plain_retries;
    int field_granted_retries;
    int field_grants;
    int field_comps;
    bit field_watch_stop;

    function acb_msg_t field_expect(int s, acb_msg_t got, acb_msg_t req);
      acb_msg_t want;
      acb_txn_t txn;
      want = '0;
      want.opcode = got.opcode;

      // src_socket means nothing on die, so zero and the own socket are both taken
      if (int'(got.src_socket) == s) want.src_socket = got.src_socket;
      case (got.opcode)
        OP_RETRY: begin
          want.txn = req.txn;
          want.agent = req.agent;
          want.addr = req.addr;
          want.dst_socket = req.dst_socket;
          if (req.ordered || req.opcode == OP_FENCE) begin
            want.ordered = got.ordered;
            want.ord_src = req.ord_src;
            want.ord_seq = req.ord_seq;
          end
        end
        OP_CREDIT_GRANT: begin
          txn = acb_txn_t'(got.txn);
          want.agent = got.agent;
          want.dst_socket = got.dst_socket;
          want.ordered = got.ordered;
          if (got.ordered) begin
            want.ord_src = got.ord_src;
            want.ord_seq = got.ord_seq;
          end
          if (!(got.ordered && got.txn == '0)) begin
            acb_txn_t slice_only;
            slice_only = '0;
            slice_only.slice = txn.slice;
            want.txn = slice_only;
          end
        end
        default: begin
          want.resp = RESP_ERR;
          want.txn = req.txn;
          want.agent = req.agent;
          if (int'(got.dst_socket) == s) want.dst_socket = got.dst_socket;
          if (got.addr == req.addr) want.addr = got.addr;
        end
      endcase
      return want;
    endfunction

    function string field_text(acb_msg_t m);
      return $sformatf("%s resp %0d state %0d data_follows %0d dirty %0d device %0d ordered %0d granted %0d src %0d dst %0d agent %0d txn %h rtxn %h ord_src %0d ord_seq %0d addr %h rsvd %h",
                       m.opcode.name(), m.resp, m.state, m.data_follows, m.dirty, m.device, m.ordered, m.granted,
                       m.src_socket, m.dst_socket, m.agent, m.txn, m.rtxn, m.ord_src, m.ord_seq, m.addr, m.rsvd);
    endfunction

    function void field_check(int s, acb_msg_t got);
      acb_msg_t req;
      acb_msg_t want;
      longint key;
      key = longint'(s) * 4096 + longint'(got.txn);
      if (got.opcode == OP_RETRY || (got.opcode == OP_COMP && field_route_error.exists(key))) begin
        if (!field_requests.exists(key)) begin
          env.sb.fail($sformatf("s%0d: %s for id %h with no request", s, got.opcode.name(), got.txn));
          return;
        end
        req = field_requests[key];
      end else if (got.opcode != OP_CREDIT_GRANT) begin
        return;
      end
      want = field_expect(s, got, req);
      if (got !== want) begin
        env.sb.fail($sformatf("s%0d: seen %s", s, field_text(got)));
        env.sb.fail($sformatf("s%0d: expected %s", s, field_text(want)));
      end
      case (got.opcode)
        OP_RETRY: begin
          if (req.granted && req.ordered) field_granted_retries++;
          else if (!req.granted && !req.ordered) field_plain_retries++;
        end
        OP_CREDIT_GRANT: field_grants++;
        default: field_comps++;
      endcase
    endfunction

    task automatic field_monitor();
      while (!field_watch_stop) begin
        @(posedge die_vif[0].clk);
        for (int s = 0; s < n; s++) begin
          if (die_vif[s].rst_status !== 1'b0) continue;
          for (int l = 0; l < n - 1; l++) begin
            if (die_vif[s].tx_valid[CH_REQ][l] === 1'b1) begin
              acb_msg_t m;
              m = die_vif[s].tx_msg[CH_REQ][l];
              field_requests[longint'(s) * 4096 + longint'(m.txn)] = m;
            end
            for (int k = 0; k < DIE_RSP_SLOTS; k++) begin
              if (die_vif[s].rx_rsp_valid[l][k] === 1'b1) field_check(s, die_vif[s].rx_rsp_msg[l][k]);
            end
          end
        end
      end
    endtask

    function int line_slice(longint la);
      return int'(slice_of(LINE_ADDR_W'(la)));
    endfunction

    task automatic bridge_fields();
      bit caught;
      int s;
      int p;
      int q;
      int src;
      longint first_read;
      longint second_read;
      longint own_line;
      acb_hold read_hold;
      acb_hold write_hold;
      acb_ord_source from;
      s = 1;
      p = 0;
      q = n > 2 ? 2 : -1;
      src = 3;
      fork
        field_monitor();
      join_none
      env.apb_write(s, REG_RT_QUOTA + 8 * peer_index(s, p), quota_value(1, 1));

      // the first read keeps the only entry of its class at the HN, and the second is retried
      first_read = device_line(p, 0);
      second_read = first_read;
      for (int k = 1; k < 64 && second_read == first_read; k++) begin
        if (line_slice(device_line(p, k)) == line_slice(first_read)) second_read = device_line(p, k);
      end
      read_hold = env.die[p].port.hold(CH_REQ, OP_RD_DEVICE, first_read, 0, 1);
      fork
        op(s, OP_DEV_READ, first_read, 1);
      join_none
      wait_caught(read_hold, 3000, "first RD_DEVICE at the HN", caught);
      fork
        op(s, OP_DEV_READ, second_read, 2);
      join_none
      for (int c = 0; c < 500 && field_plain_retries == 0; c++) env.wait_cycles(1);
      if (field_plain_retries == 0) env.sb.fail("the second RD_DEVICE was not retried");

      // A write held at home q keeps the source's next write to home p at an order retry. Its order
      // grant finds the class full, so the granted resend gets an entry retry.
      if (q >= 0) begin
        longint write_line;
        longint held_line;
        from = source(s, src);
        held_line = ord_line(q, s, src, 0);
        write_hold = env.die[q].port.hold(CH_REQ, OP_WR_DEVICE, held_line, 0, 1);
        from.issue(0, held_line, random_line(), '1);
        wait_caught(write_hold, 3000, "ordered write at home q", caught);
        write_line = 0;
        for (int k = 0; k < 16 && write_line == 0; k++) begin
          if (line_slice(ord_line(p, s, src, k)) == line_slice(first_read)) write_line = ord_line(p, s, src, k);
        end
        if (write_line == 0) $fatal(1, "no ordered write line of home %0d in the slice of %h", p, first_read);
        from.issue(0, write_line, random_line(), '1);
        env.wait_cycles(300);
        env.die[q].port.release_hold(write_hold);
        for (int c = 0; c < 3000 && field_granted_retries == 0; c++) env.wait_cycles(1);
        if (field_granted_retries == 0) env.sb.fail("no granted resend of an ordered write was retried");
      end

      env.die[p].port.release_hold(read_hold);
      wait_sources(20000);

      // routing error: a device range homed at the own socket
      own_line = device_line(s, 3);
      fork
        begin
          for (int c = 0; c < 200; c++) begin
            foreach (field_requests[key]) begin
              if (key / 4096 == s && longint'(field_requests[key].addr) == own_line) field_route_error[key] = 1;
            end
            env.wait_cycles(1);
          end
        end
      join_none
      env.die[s].cd.error_request(4, OP_RD_DEVICE, own_line);
      env.drain();
      field_watch_stop = 1;
      $display("[test] checked %0d plain RETRYs, %0d RETRYs of granted ordered writes, %0d CREDIT_GRANTs, %0d own COMPs",
               field_plain_retries, field_granted_retries, field_grants, field_comps);
      if (field_grants == 0) env.sb.fail("no CREDIT_GRANT seen");
      if (field_comps == 0) env.sb.fail("no COMP of a routing error seen");
    endtask

    // Rounds of a request that arrives as the line's owner ends its round, with an eviction of the line
    // parked between them and reads of the other peers parked ahead of the eviction. The ACK and the
    // RD_UNIQUE are held on the link and let go d cycles apart, d from 0 to 7. The rounds are counted
    // at the ports by the four_rounds bookkeeping.
    task automatic round_after_ack();
      int h;
      int r;
      int fills;
      int link;
      bit caught;
      int reached;
      h = 0;
      r = peer(h, 0);
      round_home = h;
      cfg.silent_drop_pct = 100;
      cfg.rd_unique_upgrade_pct = 100;
      cfg.hn_exclusive_pct = 0;
      link = env.link_index(r, h);
      fills = 0;
      reached = 0;
      for (int gap = 0; gap < 8; gap++) begin
        longint x;
        acb_hold hn_hold;
        acb_link_hold ack;
        acb_link_hold upgrade;
        bit eviction_after;
        x = set_line(h, 9, gap);

        // a record of X that lists R, so the next read of X finds one
        op(r, OP_LOAD, x, 1);
        op(r, OP_EVICT, x, 1);
        expect_state(r, x, ST_I, "silent drop");
        env.drain();

        // The read owns X while its HN grant is held, before it looks up the record, and misses in
        // X's set then move the record to the victim buffer.
        hn_hold = env.die[h].port.hold(CH_REQ, OP_RD_SHARED, x, 0, 1);
        ack = env.links[link].hold(OP_ACK, x);
        upgrade = env.links[link].hold(OP_RD_UNIQUE, x);
        fork
          op(r, OP_LOAD, x, 2);
        join_none
        wait_caught(hn_hold, 3000, "RD_SHARED of X at the HN", caught);
        evict_record(x, fills);
        evict_record(x, fills);
        env.wait_cycles(200);
        if (eviction_rounds(x) != 0) env.sb.fail($sformatf("gap %0d: the eviction of X started while the read owned X", gap));

        // reads of the other peers park behind the read too, so R's RD_UNIQUE meets the bound
        for (int q = 0; q < n; q++) begin
          if (q == h || q == r) continue;
          fork
            automatic int reader = q;
            op(reader, OP_LOAD, x, 4);
          join_none
        end
        env.wait_cycles(200);
        env.die[h].port.release_hold(hn_hold);

        // the ACK, and the RD_UNIQUE gap cycles behind it
        for (int c = 0; c < 3000 && ack.item == null; c++) env.wait_cycles(1);
        fork
          op(r, OP_STORE, x, 3);
        join_none
        for (int c = 0; c < 3000 && upgrade.item == null; c++) env.wait_cycles(1);
        if (ack.item == null || upgrade.item == null) env.sb.fail($sformatf("gap %0d: ACK or RD_UNIQUE not held on the link", gap));
        env.links[link].release_hold(ack);
        if (gap > 0) env.wait_cycles(gap);
        env.links[link].release_hold(upgrade);
        env.drain();

        eviction_after = 0;
        if (!line_rounds.exists(x)) line_rounds[x] = {};
        for (int i = 0; i < line_rounds[x].size(); i++) begin
          int id;
          id = line_rounds[x][i];
          if (round_kind[id] == ROUND_EVICTION && line_arrival.exists(x) && round_start[id] >= line_arrival[x]) begin
            eviction_after = 1;
          end
          $display("[test] gap %0d, round %0d of %h: kind %0d, cycles %0d to %0d", gap, i, x, round_kind[id],
                   round_start[id], round_end[id]);
        end
        $display("[test] gap %0d: RD_UNIQUE received at cycle %0d", gap, line_arrival.exists(x) ? line_arrival[x] : -1);
        if (eviction_rounds(x) == 0) env.sb.fail($sformatf("gap %0d: no eviction of X was created", gap));
        else if (!eviction_after) env.sb.fail($sformatf("gap %0d: the RD_UNIQUE did not arrive ahead of the eviction's round", gap));
        else reached++;
        read_everywhere(x);
      end
      $display("[test] %0d of 8 passes had the eviction's round between the read and the RD_UNIQUE", reached);
      env.drain();
      rounds_report();
    endtask

    function bit hot_beat(acb_beat_tag_t tag, int slice);
      acb_txn_t txn;
      txn = acb_txn_t'(tag.txn);
      return int'(txn.slice) == slice;
    endfunction

    // Links of the home fall one after another, each in the cycle after a beat of its peer met beats
    // of other sources for the slice, while the writebacks and snoop answers of every peer go to one
    // slice of the home and keep it busy. From three sockets on, every link of the home falls in turn.
    task automatic link_down_beats();
      int home;
      int first;
      int slice;
      int delay;
      int crowd;
      bit cut[SOCKETS_MAX];
      logic [31:0] home_fences;
      longint hot[$];
      home = 0;
      first = $urandom % (n - 1);
      slice = $urandom % NUM_SLICES;
      if (!$value$plusargs("FALL_DELAY=%d", delay)) delay = 1;
      if (!$value$plusargs("CROWD=%d", crowd)) crowd = n > 2 ? 2 : 1;
      program_all_limits();
      for (int i = 0; i < 24; i++) hot.push_back(env.line_at(home, slice, 300 + i));
      foreach (env.die[s]) env.die[s].cd.lines = hot;
      cfg.cache_lines = 12;
      cfg.store_pct = 60;
      cfg.evict_pct = 25;
      cfg.silent_drop_pct = 0;
      cfg.hn_snp_inv_pct = 30;
      cfg.num_agents = 16;
      cfg.agent_outstanding = 8;
      cfg.issue_gap_max = 0;
      cfg.ack_delay_max = 0;
      cfg.snoop_delay_max = 0;
      fork
        env.traffic(cfg.ops_per_agent);
      join_none
      env.wait_cycles(1500 + $urandom % 1500);

      home_fences = 0;
      for (int round = 0; round < n - 1; round++) begin
        int p;
        int k;
        int beats;
        int skip;
        int wait_after;
        int most;
        int busy_before;
        int in_flight;
        int needed;
        p = peer(home, (first + round) % (n - 1));
        k = env.link_index(p, home);
        skip = 20 + $urandom % 200;
        wait_after = delay;
        needed = crowd > round + 1 ? crowd - round : 1;
        beats = 0;
        in_flight = 0;
        busy_before = 0;
        most = 0;
        for (int c = 0; c < 50000 && in_flight == 0; c++) begin
          int others;
          bit from_peer;
          @(posedge die_vif[0].clk);
          others = 0;
          for (int l = 0; l < n - 1; l++) begin
            if (die_vif[home].tx_dat_valid[l] === 1'b1 && hot_beat(die_vif[home].tx_dat_beat[l].tag, slice)) others++;
          end
          for (int q = 0; q < n; q++) begin
            int m;
            if (q == home || q == p) continue;
            m = env.link_index(q, home);
            if (link_vif[m].up === 1'b1 && link_vif[m].rx_valid === 1'b1 && link_vif[m].rx_flit.hdr.kind == FLIT_DATA &&
                hot_beat(link_vif[m].rx_flit.hdr.tag, slice)) others++;
          end
          from_peer = link_vif[k].up === 1'b1 && link_vif[k].rx_valid === 1'b1 &&
                      link_vif[k].rx_flit.hdr.kind == FLIT_DATA && hot_beat(link_vif[k].rx_flit.hdr.tag, slice);
          if (from_peer) begin
            beats++;
            if (others > most) most = others;
            if (others >= needed && busy_before >= needed && beats >= skip) in_flight = others + 1;
          end
          busy_before = others + from_peer;
        end
        if (in_flight == 0) begin
          env.sb.fail($sformatf("no beat of s%0d for slice %0d of s%0d came with %0d others after a busy cycle, at most %0d",
                                p, slice, home, needed, most));
        end
        if (wait_after > 0) env.wait_cycles(wait_after);
        env.cut_link(home, p);
        cut[p] = 1;
        home_fences |= 32'd1 << index_of(home, p);
        $display("[test] link between s%0d and s%0d down at cycle %0d, %0d cycles after beat %0d of s%0d for slice %0d came with %0d beats for the slice",
                 home, p, fence_now, wait_after, beats, p, slice, in_flight);
        wait_fence(home, index_of(home, p), 512, "home");
        wait_fence(p, index_of(p, home), 512, "peer");
        if (round == 0) expect_log(home, ERROR_LINK_DOWN, index_of(home, p), "home");
        expect_log(p, ERROR_LINK_DOWN, index_of(p, home), "peer");
      end

      foreach (env.die[s]) while (env.die[s].cd.agents_live != 0) env.wait_cycles(16);
      env.drain(200000);
      foreach (txn_issue[key]) begin
        if (!txn_end.exists(key)) env.sb.fail($sformatf("s%0d id %h issued at cycle %0d never ended", key / 4096,
                                                        key % 4096, txn_issue[key]));
      end
      expect_fence(home, home_fences, "home");
      for (int s = 0; s < n; s++) begin
        if (s == home) continue;
        expect_fence(s, cut[s] ? 32'd1 << index_of(s, home) : 32'd0, "peer");
      end
    endtask
