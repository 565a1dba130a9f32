    task automatic order_err_test();
      env.add_device_ranges(8);
      env.configure();
      case (name)
        "r5_5": r5_5();
        "ordered_accept": ordered_accept();
        "ordered_pool": ordered_pool();
        "ordered_route_first": ordered_route_first();
        "ordered_slot_cap": ordered_slot_cap();
        "ordered_after_flit": ordered_after_flit();
        default: $fatal(1, "unknown test %s", name);
      endcase
      wait_sources(20000);
    endtask

    function acb_ord_write last_issued(int socket, int src);
      int k;
      k = env.sb.ord.key(socket, src);
      return env.sb.ord.issued[k][env.sb.ord.issued[k].size() - 1];
    endfunction

    task automatic wait_held(acb_hold h, int limit, string step);
      for (int c = 0; c < limit && !h.caught; c++) env.wait_cycles(1);
      if (!h.caught) env.sb.fail($sformatf("%s: write %h never reached the HN", step, h.la));
    endtask

    task automatic wait_answer(acb_slot slot, int limit, output acb_msg_t r, output bit got);
      got = 0;
      for (int c = 0; c < limit && !got; c++) begin
        if (slot.msgs.try_get(r)) got = 1;
        else env.wait_cycles(1);
      end
    endtask

    // the source's id is known once its request has been built
    task automatic wait_id(acb_ord_write w);
      for (int c = 0; c < 100 && w.txn < 0; c++) env.wait_cycles(1);
      if (w.txn < 0) env.sb.fail($sformatf("stamp %0d of source %0d was never sent", w.stamp, w.src));
    endtask

    // a routing error is counted at acceptance, so the count is polled while later COMPs are held
    task automatic wait_route_errs(int s, int want, int limit, string step);
      logic [31:0] data;
      data = 0;
      for (int c = 0; c < limit; c += 8) begin
        env.apb_read(s, REG_ROUTE_ERRS, data);
        if (data >= want) break;
        env.wait_cycles(8);
      end
      if (data != want) env.sb.fail($sformatf("%s: s%0d ROUTE_ERRS %0d, expected %0d", step, s, data, want));
    endtask

    task automatic expect_route_log(int s, longint la, int txn, int agent, int count, string step);
      expect_reg(s, REG_ERROR_INFO, 32'h8000_0000 | ERROR_ROUTE, {step, ": ERROR_INFO"});
      expect_log_fields(s, la, (32'(agent) << 16) | 32'(txn), step);
      expect_reg(s, REG_ERROR_COUNT, count, {step, ": ERROR_COUNT"});
      expect_reg(s, REG_IRQ_STATUS, 32'h1, {step, ": IRQ_STATUS"});
      if (die_vif[s].irq !== 1'b1) env.sb.fail($sformatf("%s: s%0d irq_o low after a routing error", step, s));
    endtask

    task automatic expect_no_log(int s, string step);
      expect_reg(s, REG_ERROR_INFO, 0, {step, ": ERROR_INFO"});
      expect_reg(s, REG_ERROR_COUNT, 0, {step, ": ERROR_COUNT"});
      expect_reg(s, REG_IRQ_STATUS, 0, {step, ": IRQ_STATUS"});
      if (die_vif[s].irq !== 1'b0) env.sb.fail($sformatf("%s: s%0d irq_o high with nothing logged", step, s));
    endtask

    task automatic clear_errors(int s);
      env.apb_write(s, REG_ERROR_INFO, 32'h8000_0000);
      env.apb_write(s, REG_IRQ_STATUS, 32'hFF);
    endtask

    function acb_msg_t ordered_msg(int socket, int agent, acb_opcode_e opcode, longint la, int id, int src, int seq);
      acb_msg_t m;
      int home;
      home = opcode == OP_FENCE ? socket : env.route.home(la);
      m = new_msg(opcode, id, opcode == OP_FENCE ? 0 : la, agent);
      m.src_socket = SOCKET_W'(socket);
      m.dst_socket = SOCKET_W'(home < 0 ? 0 : home);
      m.device = opcode inside {OP_RD_DEVICE, OP_WR_DEVICE};
      m.ordered = 1;
      m.ord_src = ORD_SRC_W'(src);
      m.ord_seq = ORD_SEQ_W'(seq);
      return m;
    endfunction

    // a write or FENCE of the source at a distance from its expected stamp, answered at once
    task automatic far_request(int socket, int src, acb_opcode_e opcode, longint la, int distance, output int id);
      acb_ord_source from;
      acb_slot slot;
      acb_msg_t m;
      acb_msg_t r;
      bit got;
      int seq;
      from = source(socket, src);
      seq = (env.sb.ord.next_stamp[env.sb.ord.key(socket, src)] + distance) % ORD_STAMPS;
      slot = new(OWNER_CD, la);
      id = env.die[socket].alloc_id(slot);
      m = ordered_msg(socket, from.agent, opcode, la, id, src, seq);
      env.die[socket].port.expect_answer(id, STALE_COMP_CYCLES);
      env.die[socket].send(CH_REQ, m);
      wait_answer(slot, 300, r, got);
      if (!got) begin
        env.sb.fail($sformatf("s%0d source %0d: %s at distance %0d not answered within 300 cycles", socket, src,
                              opcode.name(), distance));
        return;
      end
      if (r.opcode != OP_COMP || r.resp != RESP_ERR || !r.ordered || int'(r.ord_src) != src ||
          int'(r.ord_seq) != seq || int'(r.agent) != from.agent) begin
        env.sb.fail($sformatf("s%0d source %0d: %s at distance %0d answered %s %s ordered %0d ord_src %0d ord_seq %0d agent %0d",
                              socket, src, opcode.name(), distance, r.opcode.name(), r.resp.name(), r.ordered,
                              r.ord_src, r.ord_seq, r.agent));
      end else begin
        env.sb.error_resps++;
      end

      // a write taken by mistake still gets its data, so that the bridge can finish it
      if (r.opcode == OP_WR_GO) begin
        env.die[socket].send_line(int'(r.rtxn), from.agent, '0, 0);
        wait_answer(slot, 3000, r, got);
      end
      $display("[test] s%0d: longest answer to a stamp too far ahead %0d cycles", socket, env.die[socket].port.answer_max);
      env.die[socket].free_id(id);
    endtask

    // A stamp 40 or more ahead and a read homed at the own socket reach the admission checks of two
    // lanes in one cycle. The ordered routing error is taken ahead of the other lane, so the log
    // keeps it whichever lane it used.
    task automatic ordered_route_first();
      acb_ord_source from;
      int s;
      int src;
      int same;
      s = 0;
      src = 5;
      from = source(s, src);
      same = 0;
      for (int round = 0; round < 16; round++) begin
        acb_slot slots[2];
        acb_msg_t m[2];
        acb_msg_t r;
        longint la[2];
        longint sent_at[2];
        longint cycle;
        int id[2];
        int lane[2];
        int seq;
        bit got;
        clear_errors(s);
        seq = (40 + round) % ORD_STAMPS;
        if (env.sb.ord.next_stamp.exists(env.sb.ord.key(s, src))) seq = (env.sb.ord.next_stamp[env.sb.ord.key(s, src)] + seq) % ORD_STAMPS;
        la[0] = ord_line(peer(s, 0), s, src, round);
        la[1] = line(s, 300 + round);
        foreach (slots[k]) begin
          slots[k] = new(OWNER_CD, la[k]);
          id[k] = env.die[s].alloc_id(slots[k]);
        end
        m[0] = ordered_msg(s, from.agent, OP_WR_DEVICE, la[0], id[0], src, seq);
        m[1] = new_msg(OP_RD_SHARED, id[1], la[1], 3);
        m[1].src_socket = SOCKET_W'(s);
        m[1].dst_socket = SOCKET_W'(s);

        // queued together in either order, so the lanes they take vary
        env.wait_cycles(1);
        env.die[s].send(CH_REQ, m[round % 2]);
        env.die[s].send(CH_REQ, m[1 - round % 2]);
        sent_at = '{0, 0};
        cycle = 0;
        while ((sent_at[0] == 0 || sent_at[1] == 0) && cycle < 200) begin
          @(posedge die_vif[s].clk);
          cycle++;
          for (int l = 0; l < n - 1; l++) begin
            if (die_vif[s].tx_valid[CH_REQ][l] === 1'b1) begin
              for (int k = 0; k < 2; k++) begin
                if (int'(die_vif[s].tx_msg[CH_REQ][l].txn) == id[k] && longint'(die_vif[s].tx_msg[CH_REQ][l].addr) == la[k]) begin
                  sent_at[k] = cycle;
                  lane[k] = l;
                end
              end
            end
          end
        end
        foreach (slots[k]) begin
          wait_answer(slots[k], 300, r, got);
          if (!got || r.opcode != OP_COMP || r.resp != RESP_ERR) begin
            env.sb.fail($sformatf("round %0d: request %0d for %h not ended with an error COMP", round, k, la[k]));
          end else begin
            env.sb.error_resps++;
          end
          env.die[s].free_id(id[k]);
        end
        if (sent_at[0] == 0 || sent_at[0] != sent_at[1]) begin
          $display("[test] round %0d: requests left in cycles %0d and %0d, not compared", round, sent_at[0], sent_at[1]);
          continue;
        end
        same++;
        expect_reg(s, REG_ERROR_INFO, 32'h8000_0000 | ERROR_ROUTE, $sformatf("round %0d: ERROR_INFO", round));
        expect_log_fields(s, la[0], (32'(from.agent) << 16) | 32'(id[0]),
                          $sformatf("round %0d, stamp on lane %0d, read on lane %0d", round, lane[0], lane[1]));
        expect_reg(s, REG_ERROR_COUNT, 2, $sformatf("round %0d: ERROR_COUNT", round));
      end
      if (same < 8) env.sb.fail($sformatf("only %0d of 16 rounds sent both requests in one cycle", same));
      clear_errors(s);
    endtask

    // Routing errors, stamps too far ahead, an HN error and a fenced home, each with the
    // routing-error count and the error log read back.
    task automatic r5_5();
      int s;
      int src;
      int h;
      int h2;
      int p;
      int errs;
      int id;
      int first_id;
      longint la;
      acb_hold first;
      acb_ord_source from;
      acb_ord_write bad[$];
      acb_ord_write failed;
      acb_ord_write late;
      s = 0;
      src = 0;
      h = peer(s, 0);
      h2 = peer(s, n - 2);
      from = source(s, src);
      expect_no_log(s, "after configuration");
      expect_reg(s, REG_ROUTE_ERRS, 0, "ROUTE_ERRS after configuration");
      if (n < 4) begin
        env.route.set_range(7, 64'h0400_0000, 64'h0400_000F, 3, 1);
        env.configure();
      end

      // writes that fail the routing check, behind a write held at the HN
      first = hold_at_hn(h, ord_line(h, s, src, 0));
      write(s, src, ord_line(h, s, src, 0));
      wait_held(first, 1000, "routing errors");
      write(s, src, line(h, 40));
      bad.push_back(last_issued(s, src));
      write(s, src, ord_line(s, s, src, 1));
      bad.push_back(last_issued(s, src));
      if (n < 4) begin
        write(s, src, 64'h0400_0000 << 6);
        bad.push_back(last_issued(s, src));
      end
      errs = bad.size();
      foreach (bad[i]) begin
        wait_id(bad[i]);
        if (!bad[i].route_err) env.sb.fail($sformatf("write %h has no routing error in the route model", bad[i].la));
      end
      wait_route_errs(s, errs, 800, "routing errors behind a held write");
      foreach (bad[i]) begin
        if (bad[i].done) env.sb.fail($sformatf("write %h with a routing error completed ahead of the held write",
                                               bad[i].la));
      end
      expect_route_log(s, bad[0].la, bad[0].txn, from.agent, errs, "routing errors behind a held write");
      env.die[h].port.release_hold(first);
      fence(s, src);
      wait_source(s, src, 3000, "routing errors");
      expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS after the FENCE of failed writes");
      expect_reg(s, REG_ERROR_COUNT, errs, "ERROR_COUNT after the FENCE of failed writes");
      clear_errors(s);

      // stamps 32 or more ahead, and a repeated stamp, while an earlier write is held
      first = hold_at_hn(h, ord_line(h, s, src, 3));
      write(s, src, ord_line(h, s, src, 3));
      wait_held(first, 1000, "stamps too far ahead");
      far_request(s, src, OP_WR_DEVICE, ord_line(h, s, 7, 0), 40, first_id);
      far_request(s, src, OP_FENCE, 0, 32, id);
      far_request(s, src, OP_WR_DEVICE, ord_line(h, s, 7, 1), 255, id);
      if (from.open != 1) begin
        env.sb.fail($sformatf("%0d requests of the source open beside the held write", from.open - 1));
      end
      expect_reg(s, REG_ROUTE_ERRS, errs + 3, "ROUTE_ERRS after stamps too far ahead");
      expect_route_log(s, ord_line(h, s, 7, 0), first_id, from.agent, 3, "stamps too far ahead");
      errs += 3;
      env.die[h].port.release_hold(first);
      write(s, src, ord_line(h, s, src, 4));
      fence(s, src);
      wait_source(s, src, 3000, "stamps too far ahead");
      expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS after writes that follow stamps too far ahead");
      clear_errors(s);

      // an HN error keeps its place and is neither counted nor logged
      first = hold_at_hn(h, ord_line(h, s, src, 5));
      write(s, src, ord_line(h, s, src, 5));
      wait_held(first, 1000, "HN error");
      la = ord_line(h, s, src, 6);
      write(s, src, la, 1);
      failed = last_issued(s, src);
      write(s, src, ord_line(h, s, src, 7));
      fence(s, src);
      write(s, src, ord_line(h, s, src, 8));
      fence(s, src);
      for (int c = 0; c < 2000 && env.sb.ord.hn_fail.exists(la); c++) env.wait_cycles(1);
      if (env.sb.ord.hn_fail.exists(la)) env.sb.fail($sformatf("write %h never reached the HN", la));
      env.wait_cycles(300);
      if (failed.done) env.sb.fail("write ended by the HN completed ahead of the held write");
      expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS after an HN error");
      expect_no_log(s, "HN error");
      env.die[h].port.release_hold(first);
      wait_source(s, src, 3000, "HN error");
      expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS after the FENCE of a write ended by the HN");
      expect_no_log(s, "FENCE after an HN error");

      // home fenced after the write was accepted: the fence is logged, the write is not
      p = index_of(s, h2);
      first = hold_at_hn(h2, ord_line(h2, s, src, 9));
      write(s, src, ord_line(h2, s, src, 9));
      wait_held(first, 1000, "home fenced after acceptance");
      fence(s, src);
      env.sb.cut_pair(s, h2);
      env.sb.ord.fence_home(s, h2);
      env.apb_write(s, REG_FENCE, 1 << p);
      wait_source(s, src, 3000, "home fenced after acceptance");
      expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS after a home fenced under a write");
      expect_reg(s, REG_ERROR_INFO, 32'h8000_0000 | (p << 8) | ERROR_FENCE,
                 "ERROR_INFO after a home fenced under a write");
      expect_reg(s, REG_ERROR_COUNT, 1, "ERROR_COUNT after a home fenced under a write");
      expect_reg(s, REG_IRQ_STATUS, 32'h1 << (ERROR_FENCE - 1), "IRQ_STATUS after a home fenced under a write");
      expect_reg(s, REG_FENCES + 4 * p, 1, "FENCES of the fenced home");
      env.die[h2].port.release_hold(first);
      clear_errors(s);

      // a write to the fenced home is a routing error, behind a held write to a healthy home
      if (n > 2) begin
        first = hold_at_hn(h, ord_line(h, s, src, 10));
        write(s, src, ord_line(h, s, src, 10));
        wait_held(first, 1000, "write to a fenced home");
      end
      write(s, src, ord_line(h2, s, src, 11));
      late = last_issued(s, src);
      wait_id(late);
      if (!late.route_err) env.sb.fail("write to a fenced home has no routing error in the reference");
      wait_route_errs(s, errs + 1, 800, "write to a fenced home");
      if (n > 2 && late.done) env.sb.fail("write to a fenced home completed ahead of the held write");
      expect_route_log(s, late.la, late.txn, from.agent, 1, "write to a fenced home");
      errs++;
      if (n > 2) env.die[h].port.release_hold(first);
      fence(s, src);
      wait_source(s, src, 3000, "write to a fenced home");
      expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS at the end");
      expect_reg(s, REG_ERROR_COUNT, 1, "ERROR_COUNT at the end");
    endtask

    // rows of the acceptance table and of the routing check that r5_5 leaves out
    task automatic ordered_accept();
      int s;
      int h;
      int errs;
      int id;
      acb_slot slot;
      acb_msg_t m;
      acb_msg_t r;
      acb_ord_write w;
      bit got;
      longint la;
      longint order_retries;
      longint entry_retries;
      s = 0;
      h = peer(s, 0);
      errs = 0;

      // ordered 1 on a request that is neither a write nor a FENCE
      la = ord_line(h, s, 5, 0);
      plain_ordered(s, 5, OP_RD_DEVICE, la, id);
      errs++;
      wait_route_errs(s, errs, 200, "RD_DEVICE with ordered 1");
      expect_route_log(s, la, id, source(s, 5).agent, 1, "RD_DEVICE with ordered 1");
      la = line(h, 41);
      plain_ordered(s, 5, OP_RD_SHARED, la, id);
      errs++;
      wait_route_errs(s, errs, 200, "RD_SHARED with ordered 1");
      expect_reg(s, REG_ERROR_COUNT, 2, "ERROR_COUNT after RD_SHARED with ordered 1");
      write(s, 5, ord_line(h, s, 5, 1));
      fence(s, 5);
      wait_source(s, 5, 3000, "source after requests that are not ordered writes");
      clear_errors(s);

      // distance 32 is answered at once, distance 31 is retried and granted in its turn
      write(s, 6, ord_line(h, s, 6, 0));
      wait_source(s, 6, 3000, "first write of the boundary source");
      far_request(s, 6, OP_WR_DEVICE, ord_line(h, s, 7, 2), 32, id);
      errs++;
      expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS after a write at distance 32");
      slot = new(OWNER_CD, 0);
      id = env.die[s].alloc_id(slot);
      m = ordered_msg(s, source(s, 6).agent, OP_FENCE, 0, id, 6, (env.sb.ord.next_stamp[env.sb.ord.key(s, 6)] + 31) %
                      ORD_STAMPS);
      env.die[s].send(CH_REQ, m);
      wait_answer(slot, 300, r, got);
      if (!got || r.opcode != OP_RETRY || !r.ordered || r.ord_src != m.ord_src || r.ord_seq != m.ord_seq ||
          r.agent != m.agent) begin
        env.sb.fail($sformatf("FENCE at distance 31 answered %s ordered %0d ord_src %0d ord_seq %0d, expected an order retry",
                              got ? r.opcode.name() : "nothing", r.ordered, r.ord_src, r.ord_seq));
      end
      for (int k = 0; k < 31; k++) begin
        if (k % 3 == 2) fence(s, 6);
        else write(s, 6, ord_line(h, s, 6, 1 + k % 15));
      end
      w = env.sb.ord.issue(s, 6, 1, s, 0, '0, '0, 0, 0);
      if (w.stamp % ORD_STAMPS != int'(m.ord_seq)) env.sb.fail("boundary FENCE out of step with the reference");
      for (int c = 0; c < 5000 && !source(s, 6).grant_early.exists(int'(m.ord_seq)); c++) env.wait_cycles(1);
      if (!source(s, 6).grant_early.exists(int'(m.ord_seq))) begin
        env.sb.fail("FENCE at distance 31 never granted");
      end else begin
        source(s, 6).grant_early.delete(int'(m.ord_seq));
        m.granted = 1;
        env.die[s].send(CH_REQ, m);
        wait_answer(slot, 1000, r, got);
        if (!got || r.opcode != OP_COMP) begin
          env.sb.fail($sformatf("granted FENCE answered %s", got ? r.opcode.name() : "nothing"));
        end else begin
          env.sb.ord.complete(w, r, env.die[s].port.cycle);
        end
      end
      env.die[s].free_id(id);
      wait_source(s, 6, 3000, "stamps below the boundary FENCE");
      expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS after an order retry");
      expect_reg(s, REG_ERROR_COUNT, 1, "ERROR_COUNT after an order retry");
      clear_errors(s);

      // a write to another home waits with an order retry for the first home's COMPs
      if (n > 2) begin
        acb_hold first;
        int other;
        other = peer(s, 1);
        first = hold_at_hn(h, ord_line(h, s, 7, 0));
        write(s, 7, ord_line(h, s, 7, 0));
        wait_held(first, 1000, "write to another home");
        order_retries = env.sb.ord.order_retries;
        entry_retries = env.sb.ord.entry_retries;
        write(s, 7, ord_line(other, s, 7, 1));
        env.wait_cycles(400);
        if (env.sb.ord.order_retries != order_retries + 1 || env.sb.ord.entry_retries != entry_retries) begin
          env.sb.fail($sformatf("write to another home got %0d order retries and %0d entry retries, expected 1 and 0",
                                env.sb.ord.order_retries - order_retries, env.sb.ord.entry_retries - entry_retries));
        end
        if (env.sb.ord.hn_queue[env.sb.ord.home_key(s, 7, other)].size() != 1) begin
          env.sb.fail("write to another home reached its HN while the first home's write was open");
        end
        env.die[h].port.release_hold(first);
        wait_source(s, 7, 3000, "write to another home");
        if (env.sb.ord.order_retries != order_retries + 1 || env.sb.ord.entry_retries != entry_retries) begin
          env.sb.fail("granted resend of the write to another home was retried again");
        end
        fence(s, 7);
        wait_source(s, 7, 3000, "FENCE after a write to another home");
        expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS after a write to another home");
      end

      // no requester entry: an entry retry, then the write completes on a credit grant
      entry_retry(s, h, errs);
      fenced_retry(s, h, errs);
    endtask

    // a request with ordered 1 that is not an ordered write, ended by the routing check
    task automatic plain_ordered(int s, int src, acb_opcode_e opcode, longint la, output int id);
      acb_slot slot;
      acb_msg_t m;
      acb_msg_t r;
      bit got;
      slot = new(OWNER_CD, la);
      id = env.die[s].alloc_id(slot);
      m = ordered_msg(s, source(s, src).agent, opcode, la, id, src, 0);
      env.die[s].send(CH_REQ, m);
      wait_answer(slot, 300, r, got);
      if (!got || r.opcode != OP_COMP || r.resp != RESP_ERR || r.agent != m.agent) begin
        env.sb.fail($sformatf("%s with ordered 1 answered %s %s agent %0d, expected COMP RESP_ERR", opcode.name(),
                              got ? r.opcode.name() : "nothing", r.resp.name(), r.agent));
      end else begin
        env.sb.error_resps++;
      end
      env.die[s].free_id(id);
    endtask

    task automatic entry_retry(int s, int h, int errs);
      acb_hold read_hold;
      longint read_line;
      longint la;
      longint order_retries;
      longint entry_retries;
      bit read_done;
      acb_ord_write w;
      set_quota(s, h, 'h204, 0, 1);
      read_line = ord_line(h, s, 3, 0);
      la = 0;
      for (int k = 0; k < 16 && la == 0; k++) begin
        longint candidate;
        candidate = ord_line(h, s, 4, k);
        if (slice_of(candidate[LINE_ADDR_W-1:0]) == slice_of(read_line[LINE_ADDR_W-1:0])) la = candidate;
      end
      read_hold = env.die[h].port.hold(CH_REQ, OP_RD_DEVICE, read_line, 0, 1);
      read_done = 0;
      fork
        begin
          op(s, OP_DEV_READ, read_line, 3);
          read_done = 1;
        end
      join_none
      wait_held(read_hold, 1000, "read that holds the slice's requester entry");
      order_retries = env.sb.ord.order_retries;
      entry_retries = env.sb.ord.entry_retries;
      write(s, 4, la);
      w = last_issued(s, 4);
      env.wait_cycles(400);
      if (env.sb.ord.entry_retries != entry_retries + 1 || env.sb.ord.order_retries != order_retries) begin
        env.sb.fail($sformatf("write without a requester entry got %0d entry retries and %0d order retries, expected 1 and 0",
                              env.sb.ord.entry_retries - entry_retries, env.sb.ord.order_retries - order_retries));
      end
      if (w.done) env.sb.fail("write without a requester entry completed while the entry was held");
      env.die[h].port.release_hold(read_hold);
      wait_source(s, 4, 3000, "write after an entry retry");
      if (env.sb.ord.entry_retries != entry_retries + 1 || env.sb.ord.order_retries != order_retries) begin
        env.sb.fail("granted resend of the write without a requester entry was retried again");
      end
      fence(s, 4);
      wait_source(s, 4, 3000, "FENCE after an entry retry");
      for (int c = 0; c < 3000 && !read_done; c++) env.wait_cycles(1);
      if (!read_done) env.sb.fail("read that held the requester entry never completed");
      expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS after an entry retry");
      expect_no_log(s, "entry retry");
    endtask

    // a write with an entry retry whose home is fenced before its credit grant
    task automatic fenced_retry(int s, int h, int errs);
      acb_hold read_hold;
      longint read_line;
      longint la;
      longint entry_retries;
      bit read_done;
      int p;
      read_line = ord_line(h, s, 3, 2);
      la = 0;
      for (int k = 8; k < 16 && la == 0; k++) begin
        longint candidate;
        candidate = ord_line(h, s, 4, k);
        if (slice_of(candidate[LINE_ADDR_W-1:0]) == slice_of(read_line[LINE_ADDR_W-1:0])) la = candidate;
      end
      read_hold = env.die[h].port.hold(CH_REQ, OP_RD_DEVICE, read_line, 0, 1);
      read_done = 0;
      fork
        begin
          op(s, OP_DEV_READ, read_line, 3);
          read_done = 1;
        end
      join_none
      wait_held(read_hold, 1000, "read ahead of a fenced home's retried write");
      entry_retries = env.sb.ord.entry_retries;
      write(s, 4, la);
      fence(s, 4);
      env.wait_cycles(300);
      if (env.sb.ord.entry_retries != entry_retries + 1) env.sb.fail("write behind the held read got no entry retry");

      // the read ends at the fence, and the granted resend of the write ends with an error
      env.sb.cut_pair(s, h);
      env.sb.ord.fence_home(s, h);
      env.apb_write(s, REG_FENCE, 1 << index_of(s, h));
      wait_source(s, 4, 3000, "retried write of a fenced home");
      for (int c = 0; c < 1000 && !read_done; c++) env.wait_cycles(1);
      if (!read_done) env.sb.fail("read of a fenced home never ended");
      env.die[h].port.release_hold(read_hold);

      // the resend holds a reservation, so it is accepted and fails as an unanswered entry, not by routing
      p = index_of(s, h);
      expect_reg(s, REG_ROUTE_ERRS, errs, "ROUTE_ERRS after the resend to a fenced home");
      expect_reg(s, REG_ERROR_INFO, 32'h8000_0000 | (p << 8) | ERROR_FENCE,
                 "ERROR_INFO after the resend to a fenced home");
      expect_reg(s, REG_ERROR_COUNT, 1, "ERROR_COUNT after the resend to a fenced home");
      expect_reg(s, REG_IRQ_STATUS, 32'h1 << (ERROR_FENCE - 1), "IRQ_STATUS after the resend to a fenced home");
    endtask

    localparam int ICB_DEPTH = 128;

    // wait until every retried request of the source has been resent
    task automatic wait_resent(int s, int src, int limit, string step);
      int quiet;
      quiet = 0;
      for (int c = 0; c < limit && quiet < 200; c++) begin
        env.wait_cycles(1);
        quiet = source(s, src).retried == 0 ? quiet + 1 : 0;
      end
      if (quiet < 200) env.sb.fail($sformatf("%s: source %0d still waits for a grant", step, src));
    endtask

    // held COMPs leave the commit buffer one per cycle
    bit comp_watch;
    int comp_most;

    task automatic count_comps(int s);
      comp_most = 0;
      while (comp_watch) begin
        int comps;
        @(posedge die_vif[s].clk);
        comps = 0;
        for (int l = 0; l < n - 1; l++) begin
          for (int k = 0; k < DIE_RSP_SLOTS; k++) begin
            acb_msg_t m;
            m = die_vif[s].rx_rsp_msg[l][k];
            if (die_vif[s].rx_rsp_valid[l][k] === 1'b1 && m.opcode == OP_COMP && m.ordered) comps++;
          end
        end
        if (comps > comp_most) comp_most = comps;
      end
    endtask

    // FENCEs behind held writes fill the shared pool of commit-buffer slots
    task automatic ordered_pool();
      int s;
      int h;
      int other;
      int floor;
      int shared;
      int used;
      acb_hold first[3];
      acb_ord_write bad;
      s = 0;
      h = peer(s, 0);
      other = peer(s, n - 2);
      floor = ICB_DEPTH / (2 * (n - 1));
      shared = ICB_DEPTH - (n - 1) * floor;
      for (int src = 0; src < 2; src++) begin
        first[src] = hold_at_hn(h, ord_line(h, s, src, 0));
        write(s, src, ord_line(h, s, src, 0));
        wait_held(first[src], 1000, "shared pool");
        for (int k = 0; k < ORD_WINDOW - 1; k++) begin
          fence(s, src);
          env.wait_cycles(2);
        end
        wait_resent(s, src, 3000, "FENCEs in the shared pool");
      end
      used = 2 * (ORD_WINDOW - 1);

      // one FENCE at a time up to the first that finds the pool empty
      first[2] = hold_at_hn(h, ord_line(h, s, 2, 0));
      write(s, 2, ord_line(h, s, 2, 0));
      wait_held(first[2], 1000, "shared pool");
      while (used < shared + 1 && source(s, 2).retried == 0) begin
        fence(s, 2);
        used++;
        env.wait_cycles(150);
      end
      if (used != shared + 1 || source(s, 2).retried != 1) begin
        env.sb.fail($sformatf("FENCE %0d of the shared pool got the first order retry, expected FENCE %0d", used,
                              shared + 1));
      end

      // with the pool empty a routing error and a FENCE wait, a write within its home's floor does not
      write(s, 3, ord_line(s, s, 3, 0));
      bad = last_issued(s, 3);
      fence(s, 5);
      write(s, 4, ord_line(other, s, 4, 0));
      wait_source(s, 4, 3000, "write within its home's floor while the shared pool is empty");
      if (source(s, 3).retried != 1 || bad.done) begin
        env.sb.fail("write with a routing error not retried while the shared pool is empty");
      end
      if (source(s, 5).retried != 1) env.sb.fail("FENCE not retried while the shared pool is empty");
      expect_reg(s, REG_ROUTE_ERRS, 0, "ROUTE_ERRS before the write with a routing error is accepted");

      comp_watch = 1;
      fork
        count_comps(s);
      join_none
      for (int src = 0; src < 3; src++) env.die[h].port.release_hold(first[src]);
      wait_sources(20000);
      comp_watch = 0;
      env.wait_cycles(2);
      $display("[test] shared pool of %0d slots full at FENCE %0d, at most %0d held COMPs per cycle", shared, used,
               comp_most);
      if (comp_most > 1) env.sb.fail($sformatf("%0d held COMPs returned in one cycle", comp_most));
      expect_reg(s, REG_ROUTE_ERRS, 1, "ROUTE_ERRS after the write with a routing error is accepted");
    endtask

    // the lines of one source at one home, 32 of them, so no write waits behind another of its line
    function longint cap_line(int home, int socket, int src, int index);
      return ord_line(home, index < 16 ? socket : socket ^ 2, src, index % 16);
    endfunction

    // Writes to one home fill its commit-buffer slots up to the cap. The COMP of each source's
    // first write is held at the HN, so the later writes complete at the home and keep only their
    // slots. The next write to that home and a FENCE then get order retries and no grant, and a
    // write to another home is accepted within that home's floor.
    task automatic ordered_slot_cap();
      int s;
      int h;
      int other;
      int floor;
      int cap;
      int filled;
      int fill_sources;
      int open;
      acb_hold first[$];
      acb_ord_write held[$];
      acb_ord_write last;
      acb_ord_write over;
      acb_ord_write pool_fence;
      acb_ord_write elsewhere;
      s = 0;
      h = peer(s, 0);
      other = peer(s, 1);
      floor = ICB_DEPTH / (2 * (n - 1));
      cap = ICB_DEPTH - (n - 2) * floor;

      // cap - 1 writes from sources 0 and up, each source's first COMP held
      filled = 0;
      fill_sources = 0;
      while (filled < cap - 1) begin
        int count;
        count = cap - 1 - filled < ORD_WINDOW ? cap - 1 - filled : ORD_WINDOW;
        first.push_back(env.die[h].port.hold(CH_RSP, OP_COMP, cap_line(h, s, fill_sources, 0)));
        for (int k = 0; k < count; k++) begin
          write(s, fill_sources, cap_line(h, s, fill_sources, k));
          held.push_back(last_issued(s, fill_sources));
        end
        filled += count;
        fill_sources++;
      end
      for (int c = 0; c < 20000; c++) begin
        open = 0;
        foreach (held[i]) if (!held[i].wr_go) open++;
        if (open == 0) break;
        env.wait_cycles(1);
      end
      if (open != 0) env.sb.fail($sformatf("%0d of %0d writes to home %0d never had their WR_GO", open, cap - 1, h));
      foreach (first[i]) if (!first[i].caught) env.sb.fail($sformatf("HN COMP of source %0d's first write never held", i));
      foreach (held[i]) begin
        if (held[i].done) env.sb.fail($sformatf("source %0d stamp %0d completed behind a held COMP", held[i].src,
                                                held[i].stamp));
      end

      // the last slot below the cap goes to a new source without an order retry
      first.push_back(env.die[h].port.hold(CH_RSP, OP_COMP, cap_line(h, s, fill_sources, 0)));
      write(s, fill_sources, cap_line(h, s, fill_sources, 0));
      last = last_issued(s, fill_sources);
      for (int c = 0; c < 2000 && !last.wr_go; c++) env.wait_cycles(1);
      if (!last.wr_go || source(s, fill_sources).order_retries != 0) begin
        env.sb.fail($sformatf("write %0d to home %0d: WR_GO %0d after %0d order retries, expected a WR_GO and none",
                              cap, h, last.wr_go, source(s, fill_sources).order_retries));
      end

      // at the cap: a write to the home and a FENCE wait, a write to another home does not
      write(s, fill_sources + 1, cap_line(h, s, fill_sources + 1, 0));
      over = last_issued(s, fill_sources + 1);
      fence(s, fill_sources + 2);
      pool_fence = last_issued(s, fill_sources + 2);
      write(s, fill_sources + 3, cap_line(other, s, fill_sources + 3, 0));
      elsewhere = last_issued(s, fill_sources + 3);
      wait_source(s, fill_sources + 3, 3000, "write to another home while one home is at its cap");
      if (source(s, fill_sources + 3).order_retries != 0) begin
        env.sb.fail($sformatf("write to home %0d got %0d order retries while home %0d was at its cap", other,
                              source(s, fill_sources + 3).order_retries, h));
      end
      env.wait_cycles(1000);
      if (source(s, fill_sources + 1).order_retries != 1 || over.accepted || over.done ||
          source(s, fill_sources + 1).grant_cycle.exists(0)) begin
        env.sb.fail($sformatf("write %0d to home %0d at its cap: %0d order retries, accepted %0d, done %0d, granted %0d, expected one order retry and no grant",
                              cap + 1, h, source(s, fill_sources + 1).order_retries, over.accepted, over.done,
                              source(s, fill_sources + 1).grant_cycle.exists(0)));
      end
      if (source(s, fill_sources + 2).order_retries != 1 || pool_fence.done ||
          source(s, fill_sources + 2).grant_cycle.exists(0)) begin
        env.sb.fail($sformatf("FENCE with home %0d at its cap: %0d order retries, done %0d, granted %0d, expected one order retry and no grant",
                              h, source(s, fill_sources + 2).order_retries, pool_fence.done,
                              source(s, fill_sources + 2).grant_cycle.exists(0)));
      end
      $display("[test] home %0d at its cap of %0d slots (floor %0d) from %0d sources", h, cap, floor, fill_sources + 1);

      // one slot frees, then all
      env.die[h].port.release_hold(first[fill_sources]);
      wait_source(s, fill_sources, 3000, "write below the cap after its COMP was released");
      for (int c = 0; c < 3000 && !over.done && !pool_fence.done; c++) env.wait_cycles(1);
      if (!over.done && !pool_fence.done) env.sb.fail("neither waiting request took the slot freed below the cap");
      for (int i = 0; i < fill_sources; i++) env.die[h].port.release_hold(first[i]);
      wait_sources(20000);
    endtask

    // The link toward the home is stalled while a source sends W1, W2 to the same home and a
    // FENCE. W1 is accepted but cannot enter the link, so W2 is held at most 16 cycles and then
    // gets an order retry, and neither W2 nor the FENCE is granted before W1's flit is
    // transferred. The reference model fails any answer that shows W2 accepted earlier.
    task automatic ordered_after_flit();
      int s;
      int h;
      int stall;
      acb_link_model link;
      acb_ord_write w[3];
      s = 0;
      stall = 600;
      for (int round = 0; round < 2 * (n - 1); round++) begin
        int src;
        h = peer(s, round % (n - 1));
        src = round;
        link = env.links[env.link_index(s, h)];
        link.stall_left = stall;
        write(s, src, ord_line(h, s, src, 0));
        w[0] = last_issued(s, src);
        if (round >= n - 1) env.wait_cycles(rand_range(1, 40));
        write(s, src, ord_line(h, s, src, 1 + round % 4));
        w[1] = last_issued(s, src);
        fence(s, src);
        w[2] = last_issued(s, src);
        env.wait_cycles(stall / 2);
        if (w[0].crossed || link.stall_left == 0) env.sb.fail($sformatf("round %0d: link %0d->%0d not stalled", round, s, h));
        if (source(s, src).order_retries != 2 || w[1].accepted || w[2].accepted) begin
          env.sb.fail($sformatf("round %0d: while W1 cannot enter the link, %0d order retries, W2 accepted %0d, FENCE accepted %0d, expected two order retries and neither accepted",
                                round, source(s, src).order_retries, w[1].accepted, w[2].accepted));
        end
        foreach (w[i]) begin
          if (source(s, src).grant_cycle.exists(w[i].stamp % ORD_STAMPS)) begin
            env.sb.fail($sformatf("round %0d: stamp %0d granted while W1 cannot enter the link", round, w[i].stamp));
          end
        end
        wait_source(s, src, 3000, $sformatf("round %0d after the stall", round));
      end
    endtask
