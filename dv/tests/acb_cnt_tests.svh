    // sockets 0 and 1 fence each other by software while socket 2 goes on with both
    task automatic fence_sw();
      logic [31:0] data;
      int p01;
      int p10;
      int quiet;
      p01 = peer_index(0, 1);
      p10 = peer_index(1, 0);
      op(0, OP_LOAD, line(1, 40));
      op(1, OP_LOAD, line(0, 41));
      settle();

      env.apb_write(0, 'h038, 32'(1) << p01);
      env.apb_write(1, 'h038, 32'(1) << p10);
      settle();

      for (int s = 0; s < 2; s++) begin
        int p;
        p = (s == 0) ? p01 : p10;
        env.apb_read(s, 'h038, data);
        if (data != (32'(1) << p)) env.sb.fail($sformatf("s%0d: FENCE %h, expected bit %0d", s, data, p));
        env.apb_read(s, 'h460 + 4 * p, data);
        if (data != 1) env.sb.fail($sformatf("s%0d: FENCES_%0d %0d, expected 1", s, p, data));
        env.apb_read(s, 'h040, data);
        if (data[31] != 1'b1 || data[3:0] != 4'd6 || data[9:8] != 2'(p)) begin
          env.sb.fail($sformatf("s%0d: ERROR_INFO %h, expected a software fence of peer %0d", s, data, p));
        end
        if (die_vif[s].irq !== 1'b1) env.sb.fail($sformatf("s%0d: irq low after a fence", s));
      end
      env.apb_read(2, 'h038, data);
      if (data != 0) env.sb.fail($sformatf("s2: FENCE %h, expected none", data));

      // no flit between the fenced pair, error completions for requests homed across it
      quiet = 1;
      fork
        begin
          for (int c = 0; c < 400; c++) begin
            @(posedge die_vif[0].clk);
            if (link_vif[0 * (n - 1) + p01].tx_valid === 1'b1) quiet = 0;
            if (link_vif[1 * (n - 1) + p10].tx_valid === 1'b1) quiet = 0;
          end
        end
        begin
          env.die[0].cd.error_request(3, OP_RD_SHARED, line(1, 42));
          env.die[1].cd.error_request(3, OP_RD_UNIQUE, line(0, 43));
          env.die[0].cd.error_request(4, OP_RD_UNIQUE, line(1, 44));
        end
      join
      if (!quiet) env.sb.fail("a flit was sent between fenced sockets");

      // the third socket is served by both
      op(2, OP_LOAD, line(0, 45));
      op(2, OP_STORE, line(1, 46));
      op(2, OP_LOAD, line(1, 47));
      op(0, OP_LOAD, line(2, 48));
      op(1, OP_STORE, line(2, 49));
      settle();
    endtask

    // short limits in every socket: S 2, H 3, R 33 ticks, F and T 0
    // a limit of one tick may expire at the next tick, within one ACK round trip, so S is 2
    task automatic short_limits();
      for (int s = 0; s < n; s++) begin
        env.apb_write(s, 'h02C, 32'h0);
        env.apb_write(s, 'h020, 32'd2);
        env.apb_write(s, 'h024, 32'd3);
        env.apb_write(s, 'h028, 32'd33);
      end
    endtask

    // socket 1 falls silent with its links up: its peers time it out and fence it
    task automatic fence_silent();
      logic [31:0] data;
      longint start;
      longint took;
      int p01;
      int p21;
      p01 = peer_index(0, 1);
      p21 = peer_index(2, 1);
      short_limits();
      op(0, OP_LOAD, line(1, 50));
      op(2, OP_LOAD, line(0, 51));
      settle();

      for (int p = 0; p < n - 1; p++) env.links[1 * (n - 1) + p].silent = 1;
      start = $time;
      fork
        env.die[0].cd.error_request(3, OP_RD_SHARED, line(1, 52));
        env.die[2].cd.error_request(3, OP_RD_UNIQUE, line(1, 53));
      join
      took = ($time - start) / 2;
      $display("[test] error responses from the silent home after %0d cycles", took);
      // the requests the silent socket took are never answered on the link
      settle();
      env.sb.reset_links();
      // a remote-home wait of R = 33 ticks expires after 40 to 45 ticks, steps of 5
      if (took > 45 * 1024 + 500 || took <= 40 * 1024) begin
        env.sb.fail($sformatf("silent home ended with an error after %0d cycles", took));
      end

      for (int s = 0; s < n; s += 2) begin
        int p;
        p = (s == 0) ? p01 : p21;
        env.apb_read(s, 'h038, data);
        if (data != (32'(1) << p)) env.sb.fail($sformatf("s%0d: FENCE %h, expected bit %0d", s, data, p));
        env.apb_read(s, 'h450 + 4 * p, data);
        if (data != 1) env.sb.fail($sformatf("s%0d: TIMEOUTS_%0d %0d, expected 1", s, p, data));
        env.apb_read(s, 'h460 + 4 * p, data);
        if (data != 1) env.sb.fail($sformatf("s%0d: FENCES_%0d %0d, expected 1", s, p, data));
        env.apb_read(s, 'h040, data);
        if (data[31] != 1'b1 || data[3:0] != 4'd4 || data[9:8] != 2'(p)) begin
          env.sb.fail($sformatf("s%0d: ERROR_INFO %h, expected a timeout on peer %0d", s, data, p));
        end
      end

      // sockets 0 and 2 go on with each other
      op(0, OP_LOAD, line(2, 54));
      op(2, OP_STORE, line(0, 55));
      op(2, OP_LOAD, line(0, 51));
      settle();
    endtask

    // two routing errors one cycle apart, where the log keeps the first one's address and transaction,
    // and two in the same cycle, where it keeps the one on the lower lane
    task automatic r3_8();
      int s;
      int gap;
      int reversed;
      int rounds;
      int logged;
      longint lines[2];
      longint cycle;
      longint sent_at[2];
      longint done_at[2];
      int txn[2];
      int lane[2];
      int lanes;
      int fillers;
      logic [31:0] data;
      logic [31:0] addr_lo;
      logic [31:0] addr_hi;
      logic [31:0] txn_field;
      rounds = 16;
      reversed = 0;
      lanes = n - 1;
      fillers = cfg.die_credits * lanes;
      for (int round = 0; round < rounds; round++) begin
        s = round % n;
        gap = (round / n) % 2 == 0 ? 1 : 0;
        lines[0] = line(s, 200 + 2 * round);
        lines[1] = line(s, 201 + 2 * round);
        while (env.die[s].cd.active_ops != 0) env.wait_cycles(1);

        // the die takes no more responses, so both error COMPs wait in the bridge
        env.die[s].port.hold_rx[CH_RSP] = 1;
        for (int k = 0; k < fillers; k++) begin
          fork
            automatic int index = k;
            env.die[s].cd.error_request(10 + index % 8, OP_RD_SHARED, line(s, 400 + index));
          join_none
        end
        #1;
        for (int c = 0; c < 300 && env.die[s].cd.active_ops != 0; c++) env.wait_cycles(1);
        env.apb_write(s, 'h040, 32'h8000_0000);

        // both requests are queued at a rising edge, so each leaves in the cycle it is queued
        sent_at = '{0, 0};
        done_at = '{0, 0};
        env.wait_cycles(1);
        fork
          env.die[s].cd.error_request(3, OP_RD_SHARED, lines[0]);
          begin
            env.wait_cycles(gap);
            env.die[s].cd.error_request(4, OP_RD_SHARED, lines[1]);
          end
          begin
            cycle = 0;
            while (done_at[0] == 0 || done_at[1] == 0) begin
              @(posedge die_vif[s].clk);
              cycle++;
              for (int l = 0; l < lanes; l++) begin
                if (die_vif[s].tx_valid[CH_REQ][l] === 1'b1) begin
                  for (int k = 0; k < 2; k++) begin
                    if (die_vif[s].tx_msg[CH_REQ][l].addr == lines[k]) begin
                      sent_at[k] = cycle;
                      txn[k] = int'(die_vif[s].tx_msg[CH_REQ][l].txn);
                      lane[k] = l;
                    end
                  end
                end
                for (int slot = 0; slot < DIE_RSP_SLOTS; slot++) begin
                  acb_msg_t m;
                  m = die_vif[s].rx_rsp_msg[l][slot];
                  if (die_vif[s].rx_rsp_valid[l][slot] !== 1'b1 || m.opcode != OP_COMP) continue;
                  for (int k = 0; k < 2; k++) begin
                    if (sent_at[k] != 0 && m.txn == txn[k]) done_at[k] = cycle;
                  end
                end
              end
              if (cycle == 200) env.die[s].port.hold_rx[CH_RSP] = 0;
            end
          end
        join
        if (sent_at[1] != sent_at[0] + gap) begin
          env.sb.fail($sformatf("s%0d round %0d: routing errors sent in cycles %0d and %0d, %0d apart intended", s,
                                round, sent_at[0], sent_at[1], gap));
        end
        if (gap == 1 && done_at[1] <= done_at[0]) reversed++;

        env.apb_read(s, 'h040, data);
        if (data != 32'h8000_0001) begin
          env.sb.fail($sformatf("s%0d round %0d: ERROR_INFO %h after two routing errors", s, round, data));
        end
        env.apb_read(s, 'h044, addr_lo);
        env.apb_read(s, 'h048, addr_hi);
        env.apb_read(s, 'h04C, txn_field);
        logged = -1;
        for (int k = 0; k < 2; k++) begin
          if (addr_lo == lines[k][31:0] && addr_hi == 32'(lines[k][39:32]) && txn_field == ((32'(3 + k) << 16) | 32'(txn[k]))) begin
            logged = k;
          end
        end
        if (logged < 0 || (gap == 1 && logged != 0) || (gap == 0 && lane[logged] > lane[1 - logged])) begin
          env.sb.fail($sformatf("s%0d round %0d, %0d cycles apart: log address %h_%h txn %h, first error %h txn %h lane %0d, second %h txn %h lane %0d",
                                s, round, gap, addr_hi, addr_lo, txn_field, lines[0], (32'd3 << 16) | 32'(txn[0]),
                                lane[0], lines[1], (32'd4 << 16) | 32'(txn[1]), lane[1]));
        end
        env.apb_read(s, 'h050, data);
        if (data != 2) env.sb.fail($sformatf("s%0d round %0d: ERROR_COUNT %0d after two routing errors", s, round, data));
        env.apb_write(s, 'h030, 32'h1);
        settle();
      end
      $display("[test] second error COMP left first or with the first in %0d of %0d rounds one cycle apart", reversed,
               rounds / 2);
    endtask

    // bursts of routing errors on every lane at once while the die holds its response credits, until
    // each lane holds one error at its check, then an ERROR_INFO clear and one more burst behind them
    task automatic r5_4();
      int s;
      int lanes;
      int fillers;
      int next;
      int rounds;
      bit backed_up;
      bit monitor_on;
      longint cycle;
      longint first_burst[$];
      longint after_clear[$];
      int sent_lane[longint];
      longint sent_cycle[longint];
      int sent_txn[longint];
      int agent_of[longint];
      logic [31:0] data;
      logic [31:0] route_before;
      logic [31:0] route_last;
      s = 0;
      lanes = n - 1;
      fillers = cfg.die_credits * lanes;

      monitor_on = 1;
      cycle = 0;
      fork
        while (monitor_on) begin
          @(posedge die_vif[s].clk);
          cycle++;
          for (int l = 0; l < lanes; l++) begin
            if (die_vif[s].tx_valid[CH_REQ][l] === 1'b1) begin
              longint la;
              la = longint'(die_vif[s].tx_msg[CH_REQ][l].addr);
              sent_lane[la] = l;
              sent_cycle[la] = cycle;
              sent_txn[la] = int'(die_vif[s].tx_msg[CH_REQ][l].txn);
            end
          end
        end
        begin
          // the die takes no more responses, so every later error COMP stays in the bridge
          env.die[s].port.hold_rx[CH_RSP] = 1;
          for (int k = 0; k < fillers; k++) begin
            fork
              automatic int index = k;
              env.die[s].cd.error_request(10 + index % 8, OP_RD_SHARED, line(s, 400 + index));
            join_none
          end
          #1;
          for (int c = 0; c < 300 && env.die[s].cd.active_ops != 0; c++) env.wait_cycles(1);
          if (env.die[s].cd.active_ops != 0) env.sb.fail("error COMPs of the fillers did not arrive");
          env.apb_write(s, 'h040, 32'h8000_0000);
          env.apb_read(s, 'h050, data);
          if (data != 0) env.sb.fail($sformatf("ERROR_COUNT %0d after the clear", data));
          env.apb_read(s, 'h330, route_before);
          route_last = route_before;

          // one request per lane and burst, each burst counted in full
          next = 0;
          backed_up = 0;
          for (rounds = 1; rounds <= 16 && !backed_up; rounds++) begin
            longint burst[$];
            env.wait_cycles(1);
            for (int l = 0; l < lanes; l++) begin
              burst.push_back(line(s, 500 + next));
              agent_of[burst[l]] = 20 + next % 16;
              fork
                automatic longint la = burst[l];
                automatic int agent = 20 + next % 16;
                env.die[s].cd.error_request(agent, OP_RD_SHARED, la);
              join_none
              next++;
            end
            #1;
            env.wait_cycles(40);
            foreach (burst[i]) begin
              if (!sent_cycle.exists(burst[i]) || sent_cycle[burst[i]] != sent_cycle[burst[0]]) begin
                env.sb.fail($sformatf("burst %0d did not leave the die in one cycle", rounds));
              end
            end
            if (rounds == 1) first_burst = burst;

            env.apb_read(s, 'h050, data);
            if (data != 32'(lanes * rounds)) begin
              env.sb.fail($sformatf("burst %0d: ERROR_COUNT %0d, expected %0d", rounds, data, lanes * rounds));
            end
            env.apb_read(s, 'h330, data);
            if (data == route_last) backed_up = 1;
            route_last = data;
          end
          if (!backed_up) env.sb.fail("routing-error COMPs did not back up at the checks");

          // the log keeps the first burst's error on the lowest lane
          check_route_log(s, "before the clear", first_burst, sent_lane, sent_txn, agent_of, 1);

          // cleared while every lane holds an error, which is not counted or logged again
          env.apb_write(s, 'h040, 32'h8000_0000);
          env.apb_read(s, 'h040, data);
          if (data != 0) env.sb.fail($sformatf("ERROR_INFO %h after a clear during the backlog", data));
          env.apb_read(s, 'h050, data);
          if (data != 0) env.sb.fail($sformatf("ERROR_COUNT %0d after a clear during the backlog", data));

          // a burst after the clear waits behind the backlog, then counts alone
          env.wait_cycles(1);
          for (int l = 0; l < lanes; l++) begin
            after_clear.push_back(line(s, 500 + next));
            agent_of[after_clear[l]] = 20 + next % 16;
            fork
              automatic longint la = after_clear[l];
              automatic int agent = 20 + next % 16;
              env.die[s].cd.error_request(agent, OP_RD_SHARED, la);
            join_none
            next++;
          end
          #1;
          env.wait_cycles(40);
          env.apb_read(s, 'h050, data);
          if (data != 0) env.sb.fail($sformatf("ERROR_COUNT %0d with the burst behind the backlog", data));

          env.die[s].port.hold_rx[CH_RSP] = 0;
          for (int c = 0; c < 2000 && env.die[s].cd.active_ops != 0; c++) env.wait_cycles(1);
          if (env.die[s].cd.active_ops != 0) env.sb.fail("routing errors still open after the credits returned");
          env.apb_read(s, 'h050, data);
          if (data != 32'(lanes)) env.sb.fail($sformatf("ERROR_COUNT %0d after the backlog, expected %0d", data, lanes));
          check_route_log(s, "after the clear", after_clear, sent_lane, sent_txn, agent_of, 0);
          env.apb_read(s, 'h330, data);
          if (data != route_before + 32'(next)) begin
            env.sb.fail($sformatf("ROUTE_ERRS %0d, expected %0d", data, route_before + 32'(next)));
          end
          monitor_on = 0;
          env.apb_write(s, 'h030, 32'h1);
          settle();
        end
      join
    endtask

    // the log holds a routing error of one of the lines, the one on the lowest lane if asked
    task automatic check_route_log(int s, string when, longint lines[$], int sent_lane[longint], int sent_txn[longint],
                                   int agent_of[longint], bit lowest_lane);
      logic [31:0] info;
      logic [31:0] addr_lo;
      logic [31:0] addr_hi;
      logic [31:0] txn_field;
      int logged;
      env.apb_read(s, 'h040, info);
      env.apb_read(s, 'h044, addr_lo);
      env.apb_read(s, 'h048, addr_hi);
      env.apb_read(s, 'h04C, txn_field);
      logged = -1;
      foreach (lines[i]) begin
        if (addr_lo == lines[i][31:0] && addr_hi == 32'(lines[i][39:32])
            && txn_field == ((32'(agent_of[lines[i]]) << 16) | 32'(sent_txn[lines[i]]))) begin
          logged = i;
        end
      end
      if (info != 32'h8000_0001 || logged < 0) begin
        env.sb.fail($sformatf("%s: ERROR_INFO %h address %h_%h txn %h, none of the expected errors", when, info,
                              addr_hi, addr_lo, txn_field));
      end else if (lowest_lane) begin
        foreach (lines[i]) begin
          if (sent_lane[lines[i]] < sent_lane[lines[logged]]) begin
            env.sb.fail($sformatf("%s: log holds lane %0d, lane %0d had an error in the same cycle", when,
                                  sent_lane[lines[logged]], sent_lane[lines[i]]));
          end
        end
      end
    endtask

    // A class member, because Verilator gives a process forked with join_none its own copy of a
    // local variable that the process only reads.
    bit first_answers_on;

    // Requests for one home and slice are retried while the die holds its response credits, until
    // each lane's queue holds four RETRYs and one more request waits at the lane's admission check.
    // The home is then fenced, and each waiting request becomes a routing error at once.
    task automatic r7_9();
      int s;
      int h;
      int p;
      int lanes;
      int fillers;
      int per_lane;
      int open;
      longint held_line;
      longint burst[$];
      longint behind[$];
      longint cycle;
      int agent_of[longint];
      acb_request_log requests = new();
      acb_link_hold request_hold;
      logic [31:0] data;
      logic [31:0] route_before;
      s = 0;
      h = 1;
      p = peer_index(s, h);
      lanes = n - 1;
      fillers = cfg.die_credits * lanes;
      per_lane = 8;
      open = 0;

      // first answer of every request, RETRY or COMP
      first_answers_on = 1;
      cycle = 0;
      fork
        while (first_answers_on) begin
          @(posedge die_vif[s].clk);
          cycle++;
          for (int l = 0; l < lanes; l++) begin
            if (die_vif[s].tx_valid[CH_REQ][l] === 1'b1 && !die_vif[s].tx_msg[CH_REQ][l].granted) begin
              longint la;
              la = longint'(die_vif[s].tx_msg[CH_REQ][l].addr);
              requests.sent_lane[la] = l;
              requests.sent_cycle[la] = cycle;
              requests.sent_txn[la] = int'(die_vif[s].tx_msg[CH_REQ][l].txn);
              requests.line_of_txn[requests.sent_txn[la]] = la;
            end
            for (int slot = 0; slot < DIE_RSP_SLOTS; slot++) begin
              acb_msg_t m;
              m = die_vif[s].rx_rsp_msg[l][slot];
              if (die_vif[s].rx_rsp_valid[l][slot] !== 1'b1 || !(m.opcode inside {OP_RETRY, OP_COMP})) continue;
              if (requests.line_of_txn.exists(int'(m.txn)) && !requests.first_answer.exists(requests.line_of_txn[int'(m.txn)])) begin
                requests.first_answer[requests.line_of_txn[int'(m.txn)]] = int'(m.opcode);
              end
            end
          end
        end
      join_none

      // one entry of home h per slice, taken in slice 0 by a read kept on the link
      env.apb_write(s, REG_RT_QUOTA + 8 * p, 32'h0001_0000);
      env.sb.cut_pair(s, h);
      held_line = env.line_at(h, 0, 300);
      request_hold = env.links[env.link_index(s, h)].hold(OP_RD_SHARED, held_line);
      fork
        begin
          open++;
          env.die[s].cd.error_request(2, OP_RD_SHARED, held_line);
          open--;
        end
      join_none
      for (int c = 0; c < 2000 && request_hold.item == null; c++) env.wait_cycles(1);
      if (request_hold.item == null) $fatal(1, "read of %h never reached the link", held_line);

      // the die takes no more responses, so every later answer stays in the bridge
      env.die[s].port.hold_rx[CH_RSP] = 1;
      for (int k = 0; k < fillers; k++) begin
        fork
          automatic int index = k;
          env.die[s].cd.error_request(10 + index % 8, OP_RD_SHARED, line(s, 400 + index));
        join_none
      end
      #1;
      for (int c = 0; c < 300 && env.die[s].cd.active_ops != open; c++) env.wait_cycles(1);
      if (env.die[s].cd.active_ops != open) env.sb.fail("error COMPs of the fillers did not arrive");
      env.apb_write(s, REG_ERROR_INFO, 32'h8000_0000);
      env.apb_read(s, REG_ROUTE_ERRS, route_before);

      // all requests are queued at once, so each lane carries one of them per cycle
      env.wait_cycles(1);
      for (int k = 0; k < per_lane * lanes; k++) begin
        burst.push_back(env.line_at(h, 0, 310 + k));
        agent_of[burst[k]] = 20 + k;
        fork
          automatic longint la = burst[k];
          automatic int agent = 20 + k;
          begin
            open++;
            env.die[s].cd.error_request(agent, OP_RD_SHARED, la);
            open--;
          end
        join_none
      end
      #1;
      env.wait_cycles(200);
      for (int l = 0; l < lanes; l++) begin
        int carried;
        carried = 0;
        foreach (burst[i]) carried += requests.sent_lane.exists(burst[i]) && requests.sent_lane[burst[i]] == l;
        if (carried != per_lane) env.sb.fail($sformatf("lane %0d carried %0d of the requests, %0d intended", l, carried,
                                                        per_lane));
      end
      env.apb_read(s, REG_ERROR_COUNT, data);
      if (data != 0) env.sb.fail($sformatf("ERROR_COUNT %0d with retried requests only", data));

      // the home fences this socket first, so nothing it sends is answered
      env.apb_write(h, 'h038, 32'(1) << peer_index(h, s));
      env.apb_write(s, 'h038, 32'(1) << p);
      env.apb_read(s, REG_ERROR_COUNT, data);
      if (data != 32'(1 + lanes)) begin
        env.sb.fail($sformatf("ERROR_COUNT %0d after the fence, expected the fence and %0d routing errors", data, lanes));
      end
      env.apb_read(s, REG_ERROR_INFO, data);
      if (data != (32'h8000_0000 | (32'(p) << 8) | 32'd6)) env.sb.fail($sformatf("ERROR_INFO %h after the fence", data));
      env.apb_read(s, REG_IRQ_STATUS, data);
      if (data != 32'h21) env.sb.fail($sformatf("IRQ_STATUS %h after the fence, expected codes 1 and 6", data));
      env.apb_read(s, REG_ROUTE_ERRS, data);
      if (data != route_before) env.sb.fail($sformatf("ROUTE_ERRS %0d before any COMP could enter, expected %0d", data,
                                                      route_before));
      env.apb_read(s, REG_FENCES + 4 * p, data);
      if (data != 1) env.sb.fail($sformatf("FENCES %0d of the fenced home", data));

      // the routing errors of the waiting requests are not counted or logged again
      env.apb_write(s, REG_ERROR_INFO, 32'h8000_0000);
      env.wait_cycles(300);
      env.apb_read(s, REG_ERROR_INFO, data);
      if (data != 0) env.sb.fail($sformatf("ERROR_INFO %h after a clear while the COMPs wait", data));
      env.apb_read(s, REG_ERROR_COUNT, data);
      if (data != 0) env.sb.fail($sformatf("ERROR_COUNT %0d after a clear while the COMPs wait", data));
      env.apb_read(s, REG_ROUTE_ERRS, data);
      if (data != route_before) env.sb.fail($sformatf("ROUTE_ERRS %0d while the COMPs wait, expected %0d", data,
                                                      route_before));

      // the requests behind the waiting ones reach their checks once the die takes responses again
      env.die[s].port.hold_rx[CH_RSP] = 0;
      env.links[env.link_index(s, h)].release_hold(request_hold);
      for (int c = 0; c < 20000 && open != 0; c += 16) env.wait_cycles(16);
      if (open != 0) env.sb.fail($sformatf("%0d requests still open after the fence", open));
      first_answers_on = 0;

      // per lane, four RETRYs, then the request at the check and those behind it end with COMP
      for (int l = 0; l < lanes; l++) begin
        longint lane_lines[$];
        foreach (burst[i]) if (requests.sent_lane.exists(burst[i]) && requests.sent_lane[burst[i]] == l) lane_lines.push_back(burst[i]);
        lane_lines.sort() with (requests.sent_cycle[item]);
        foreach (lane_lines[i]) begin
          int want;
          acb_opcode_e seen_op;
          acb_opcode_e want_op;
          want = i < 4 ? int'(OP_RETRY) : int'(OP_COMP);
          if (!requests.first_answer.exists(lane_lines[i]) || requests.first_answer[lane_lines[i]] != want) begin
            want_op = acb_opcode_e'(want);
            seen_op = acb_opcode_e'(requests.first_answer.exists(lane_lines[i]) ? requests.first_answer[lane_lines[i]] : 0);
            env.sb.fail($sformatf("lane %0d request %0d (%h): first answer %s, expected %s", l, i, lane_lines[i],
                                  requests.first_answer.exists(lane_lines[i]) ? seen_op.name() : "none", want_op.name()));
          end
          if (i > 4) behind.push_back(lane_lines[i]);
        end
      end
      env.apb_read(s, REG_ROUTE_ERRS, data);
      if (data != route_before + 32'((per_lane - 4) * lanes)) begin
        env.sb.fail($sformatf("ROUTE_ERRS %0d, expected %0d", data, route_before + 32'((per_lane - 4) * lanes)));
      end
      env.apb_read(s, REG_ERROR_COUNT, data);
      if (data != 32'((per_lane - 5) * lanes)) begin
        env.sb.fail($sformatf("ERROR_COUNT %0d after the backlog, expected %0d", data, (per_lane - 5) * lanes));
      end
      check_route_log(s, "after the backlog", behind, requests.sent_lane, requests.sent_txn, agent_of, 0);
      env.apb_write(s, REG_IRQ_STATUS, 32'hFF);
      settle();
    endtask
