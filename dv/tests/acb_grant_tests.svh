    // the read named by an injected GRANT, as seen on the victim's die
    int named_txn = -1;
    int named_responses;
    int named_beats;
    bit named_ended;
    bit named_error;
    bit named_granted;
    acb_msg_t named_answer;
    longint named_end_cycle;
    bit named_watch_stop;

    task automatic named_read_watch(int s, longint la, int agent);
      forever begin
        @(posedge die_vif[s].clk);
        if (named_watch_stop) return;
        for (int l = 0; l < n - 1; l++) begin
          if (named_txn < 0 && die_vif[s].tx_valid[CH_REQ][l] === 1'b1) begin
            acb_msg_t m;
            m = die_vif[s].tx_msg[CH_REQ][l];
            if (longint'(m.addr) == la && int'(m.agent) == agent) named_txn = int'(m.txn);
          end
          if (named_txn < 0) continue;
          for (int slot = 0; slot < DIE_RSP_SLOTS; slot++) begin
            acb_msg_t r;
            if (die_vif[s].rx_rsp_valid[l][slot] !== 1'b1) continue;
            r = die_vif[s].rx_rsp_msg[l][slot];
            if (int'(r.txn) != named_txn || int'(r.agent) != agent) continue;
            named_responses++;
            if (r.opcode == OP_GRANT) named_granted = 1;
            if (r.opcode inside {OP_GRANT, OP_COMP} && !named_ended) begin
              named_ended = 1;
              named_answer = r;
              named_error = r.opcode == OP_COMP && r.resp == RESP_ERR;
              named_end_cycle = fence_now;
            end
          end
          if (die_vif[s].rx_dat_valid[l] === 1'b1) begin
            acb_beat_t b;
            b = die_vif[s].rx_dat_beat[l];
            if (int'(b.tag.txn) == named_txn && int'(b.tag.agent) == agent) named_beats++;
          end
        end
      end
    endtask

    task automatic irq_watch(int s, int limit, output bit seen);
      seen = 0;
      for (int c = 0; c < limit && !seen; c++) begin
        @(posedge die_vif[s].clk);
        seen = die_vif[s].irq === 1'b1;
      end
    endtask

    // A flit with a protocol error from the offender, at a victim that is otherwise quiet. The peer is
    // fenced, the flit counts once and is logged with code 2, and nothing else is fenced or logged.
    task automatic inject_bad_flit(int victim, int offender, acb_flit_t flit, int responses, int beats, string step,
                                   output longint fenced_by);
      acb_link_model back;
      longint injected_before;
      bit irq_seen;
      int p;
      p = index_of(victim, offender);
      back = env.links[env.link_index(offender, victim)];
      expect_fence(victim, 0, {step, ": before the flit"});
      expect_counter(victim, REG_ERROR_COUNT, 0, {step, ": ERROR_COUNT before the flit"});
      if (die_vif[victim].irq !== 1'b0) env.sb.fail($sformatf("%s: s%0d irq_o high before the flit", step, victim));

      env.sb.broken[offender] = 1;
      env.mark_held(offender, victim, 1);
      env.mark_held(victim, offender);
      env.sb.cut_pair(victim, offender);
      spend_injected(victim, offender, responses, beats);
      injected_before = back.injected;
      back.inject.push_back(flit);
      for (int c = 0; c < 2000 && back.injected == injected_before; c++) env.wait_cycles(1);
      if (back.injected == injected_before) $fatal(1, "%s: the flit never reached the victim's port", step);

      // The flit is checked in the cycle after it is at the port and the peer is fenced one cycle
      // later, so FENCE reads the new value from the third cycle.
      irq_watch(victim, 16, irq_seen);
      if (!irq_seen) env.sb.fail($sformatf("%s: s%0d irq_o not raised by the protocol error", step, victim));
      fenced_by = fence_now;
      expect_fence(victim, 1 << p, step);
      expect_log(victim, ERROR_PROTOCOL, p, step);
      expect_log_fields(victim, 0, 0, step);
      expect_counter(victim, REG_ERROR_COUNT, 1, {step, ": ERROR_COUNT after one bad flit"});
      expect_counter(victim, REG_FENCES + 4 * p, 1, {step, ": FENCES of the offender"});
      expect_counter(victim, REG_TIMEOUTS + 4 * p, 0, {step, ": TIMEOUTS of the offender"});
    endtask

    // traffic of the sockets other than the offender, and the registers after it
    task automatic others_run_on(int victim, int offender, string step);
      logic [31:0] data;
      int p;
      p = index_of(victim, offender);
      traffic_except(offender, cfg.ops_per_agent);
      env.drain();
      expect_fence(victim, 1 << p, {step, ": victim after the traffic of the others"});
      expect_log(victim, ERROR_PROTOCOL, p, {step, ": victim after the traffic of the others"});

      // Lines of the victim's home owned by the offender are poisoned once each, and each poisoning
      // is an error of code 7, so it counts in ERROR_COUNT behind the logged protocol error.
      env.apb_read(victim, REG_POISONED + 4 * p, data);
      $display("[test] lines poisoned for the offender: %0d", data);
      expect_counter(victim, REG_ERROR_COUNT, 1 + int'(data), {step, ": ERROR_COUNT after the traffic of the others"});
      for (int s = 0; s < n; s++) begin
        if (s == offender || s == victim) continue;
        expect_fence(s, 0, {step, ": other sockets after traffic"});
        expect_counter(s, REG_ERROR_COUNT, 0, {step, ": ERROR_COUNT of another socket"});
      end
    endtask

    task automatic warm_up();
      program_all_limits();
      env.random_lines(24);
      cfg.ops_per_agent = 20;
      env.traffic(cfg.ops_per_agent);
      env.drain();
      for (int s = 0; s < n; s++) clear_log(s);
    endtask

    // A home peer answers a waiting read with a GRANT message. The link carries a read's GRANT only
    // in the tag of beat 0, so either value of data_follows is a protocol error of the peer.
    task automatic grant_message();
      int data_follows;
      int victim;
      int offender;
      longint la;
      longint fenced_by;
      string step;
      acb_link_hold request_hold;
      acb_link_model back;
      acb_msg_t m;
      acb_flit_t flit;

      if (!$value$plusargs("DATA_FOLLOWS=%d", data_follows)) data_follows = 0;
      if (n < 3) $fatal(1, "grant_message needs a third socket");
      victim = 0;
      offender = n - 1;
      back = env.links[env.link_index(offender, victim)];
      step = $sformatf("GRANT message with data_follows %0d", data_follows);
      warm_up();

      // a read of the victim, kept on the link to its home
      la = line(offender, 100);
      fork
        named_read_watch(victim, la, 6);
      join_none
      open_entry(victim, offender, OP_LOAD, OP_RD_SHARED, la, request_hold);
      env.wait_cycles(20);
      if (named_txn < 0) env.sb.fail($sformatf("RD_SHARED of %h not seen on the victim's die", la));

      // the GRANT alone in a message flit
      m = new_msg(OP_GRANT, int'(request_hold.item.msg.txn), la, 6);
      m.state = ST_S;
      m.data_follows = data_follows[0];
      m.src_socket = SOCKET_W'(offender);
      m.dst_socket = SOCKET_W'(victim);
      m.rtxn = TXN_W'((int'(UNIT_HT) << (TXN_W - 2)) | 3);
      flit = '0;
      flit.hdr.kind = FLIT_MSG;
      flit.hdr.hdr_valid[0] = 1'b1;
      flit.hdr.hdr_msg[0] = m;
      inject_bad_flit(victim, offender, flit, 1, 0, step, fenced_by);

      // beats a peer would send after its GRANT, ignored once the link is fenced
      if (data_follows != 0) begin
        for (int k = 0; k < 2; k++) begin
          acb_beat_t b;
          b = new_beat(int'(m.txn), 6, k, line_beat(la, env.sb.latest_of(la), k), 0);
          flit = '0;
          flit.hdr.kind = FLIT_DATA;
          flit.hdr.tag = b.tag;
          flit.body = b.data;
          back.inject.push_back(flit);
        end
        spend_injected(victim, offender, 0, 2);
        for (int c = 0; c < 2000 && back.inject.size() != 0; c++) env.wait_cycles(1);
        env.wait_cycles(20);
        expect_counter(victim, REG_ERROR_COUNT, 1, "ERROR_COUNT after beats of the fenced peer");
      end

      // the read ends on die as one of a fenced home not yet answered
      for (int c = 0; c < 4000 && !named_ended; c += 16) env.wait_cycles(16);
      wait_ops(TICK * 8, "read named by the GRANT");
      if (!named_ended) begin
        env.sb.fail($sformatf("read of %h named by the GRANT never ended on die", la));
      end else begin
        if (named_granted) env.sb.fail($sformatf("read of %h got a GRANT on die", la));
        if (!named_error) env.sb.fail($sformatf("read of %h did not end with COMP RESP_ERR", la));
        $display("[test] read of %h ended on die %0d cycles after the fence was seen", la,
                 named_end_cycle - fenced_by);
      end
      env.links[env.link_index(victim, offender)].release_hold(request_hold);
      env.wait_cycles(200);
      named_watch_stop = 1;
      if (named_responses != 1) env.sb.fail($sformatf("read of %h got %0d responses on die", la, named_responses));
      if (named_beats != 0) env.sb.fail($sformatf("read of %h got %0d beats on die", la, named_beats));

      others_run_on(victim, offender, step);
    endtask

    // Unpacker checks that no other top-level test reaches: a beat for a requester snoop entry, a
    // data flit with a body slot valid, and a socket number at or above NUM_SOCKETS.
    task automatic bad_flit();
      string kind;
      int victim;
      int offender;
      int responses;
      int beats;
      longint fenced_by;
      acb_flit_t flit;
      acb_msg_t m;
      acb_beat_t b;

      if (!$value$plusargs("KIND=%s", kind)) kind = "rts_beat";
      if (n < 3) $fatal(1, "bad_flit needs a third socket");
      victim = 0;
      offender = n - 1;
      warm_up();

      flit = '0;
      responses = 0;
      beats = 0;
      case (kind)
        "rts_beat": begin
          b = new_beat((int'(UNIT_RTS) << (TXN_W - 2)) | 2, 6, 1, line_beat(line(offender, 101), 0, 1), 0);
          flit.hdr.kind = FLIT_DATA;
          flit.hdr.tag = b.tag;
          flit.body = b.data;
          beats = 1;
        end
        // beat 1 of a requester entry, with a COMP in body slot 0 where a data flit has its beat
        "body_valid": begin
          m = new_msg(OP_COMP, (int'(UNIT_RT) << (TXN_W - 2)) | 5, line(offender, 102), 6);
          m.src_socket = SOCKET_W'(offender);
          m.dst_socket = SOCKET_W'(victim);
          b = new_beat(int'(m.txn), 6, 1, line_beat(line(offender, 102), 0, 1), 0);
          flit.hdr.kind = FLIT_DATA;
          flit.hdr.tag = b.tag;
          flit.hdr.body_valid[0] = 1'b1;
          flit.body = b.data;
          beats = 1;
        end
        // the flit names the first socket past the system, which the 2-bit field can hold below four
        "socket_range": begin
          if (n > 3) $fatal(1, "socket_range needs fewer than four sockets");
          m = new_msg(OP_COMP, (int'(UNIT_RT) << (TXN_W - 2)) | 5, line(offender, 103), 6);
          m.src_socket = SOCKET_W'(n);
          m.dst_socket = SOCKET_W'(victim);
          flit.hdr.kind = FLIT_MSG;
          flit.hdr.hdr_valid[0] = 1'b1;
          flit.hdr.hdr_msg[0] = m;
          responses = 1;
        end
        default: $fatal(1, "unknown bad flit kind %s", kind);
      endcase
      inject_bad_flit(victim, offender, flit, responses, beats, kind, fenced_by);
      others_run_on(victim, offender, kind);
    endtask
