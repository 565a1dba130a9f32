module tb_cnt;
  import acb_pkg::*;

  // testbench integers are wider than the fields they carry
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned NUM_SOCKETS = 4;
  localparam int unsigned NP = NUM_SOCKETS - 1;
  localparam int unsigned SOURCES = 2;
  localparam int unsigned TICK = 1024;
  localparam int unsigned HN_PEER = 3;

  // limits of the step checks and the hold
  localparam int unsigned SNOOP_LIMIT = 3;
  localparam int unsigned HN_LIMIT = 10;
  localparam int unsigned HOME_LIMIT = 100;
  localparam int unsigned FIFO_WAIT = 2;
  localparam int unsigned ROUND_TRIP = 1;

  logic clk;
  // the testbench samples the reset on the clock, the unit uses it asynchronously
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                                                 start;
  logic        [          NP-1:0]                       link_up;
  logic        [          NP-1:0]                       proto_err;
  logic        [          NP-1:0]                       sw_fence;
  logic        [   TIMEOUT_W-1:0]                       limit_snoop;
  logic        [   TIMEOUT_W-1:0]                       limit_hn;
  logic        [   TIMEOUT_W-1:0]                       limit_home;
  logic        [WAIT_CLASSES-1:0]                       step;
  logic        [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0]     steps;
  logic        [     SOURCES-1:0]                       expire_valid;
  logic        [     SOURCES-1:0][          NP-1:0]     expire_peers;
  logic        [     SOURCES-1:0][ LINE_ADDR_W-1:0]     expire_addr;
  logic        [     SOURCES-1:0][       TXN_W-1:0]     expire_txn;
  logic        [     SOURCES-1:0]                       poison_valid;
  logic        [     SOURCES-1:0][      PEER_W-1:0]     poison_peer;
  logic        [     SOURCES-1:0][ LINE_ADDR_W-1:0]     poison_addr;
  logic        [          NP-1:0]                       fenced;
  logic        [          NP-1:0]                       hold;
  logic        [  NUM_SLICES-1:0][          NP-1:0]     slice_hold;
  logic                                                 timeout_log;
  logic        [      PEER_W-1:0]                       timeout_peer;
  logic        [ LINE_ADDR_W-1:0]                       timeout_addr;
  logic        [       TXN_W-1:0]                       timeout_txn;
  logic        [          NP-1:0]                       link_down_log;
  logic        [          NP-1:0]                       sw_fence_log;
  logic                                                 poison_log;
  logic        [      PEER_W-1:0]                       poison_log_peer;
  logic        [ LINE_ADDR_W-1:0]                       poison_log_addr;
  logic        [          NP-1:0]                       count_timeout;
  logic        [          NP-1:0]                       count_fence;
  logic        [          NP-1:0]                       count_poison;

  acb_cnt #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .SOURCES    (SOURCES)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .link_up_i      (link_up),
      .proto_err_i    (proto_err),
      .sw_fence_i     (sw_fence),
      .limit_snoop_i  (limit_snoop),
      .limit_hn_i     (limit_hn),
      .limit_home_i   (limit_home),
      .fifo_wait_i    (TIMEOUT_W'(FIFO_WAIT)),
      .round_trip_i   (TIMEOUT_W'(ROUND_TRIP)),
      .step_o         (step),
      .steps_o        (steps),
      .expire_valid_i (expire_valid),
      .expire_peers_i (expire_peers),
      .expire_addr_i  (expire_addr),
      .expire_txn_i   (expire_txn),
      .poison_valid_i (poison_valid),
      .poison_peer_i  (poison_peer),
      .poison_addr_i  (poison_addr),
      .fenced_o       (fenced),
      .hold_o         (hold),
      .slice_hold_o   (slice_hold),
      .timeout_log_o  (timeout_log),
      .timeout_peer_o (timeout_peer),
      .timeout_addr_o (timeout_addr),
      .timeout_txn_o  (timeout_txn),
      .link_down_log_o(link_down_log),
      .sw_fence_log_o (sw_fence_log),
      .poison_log_o   (poison_log),
      .poison_peer_o  (poison_log_peer),
      .poison_addr_o  (poison_log_addr),
      .count_timeout_o(count_timeout),
      .count_fence_o  (count_fence),
      .count_poison_o (count_poison)
  );

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle++;
  end

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // every slice sees the same hold
  always @(negedge clk) begin
    if (rst_n && (slice_hold != {NUM_SLICES{hold}})) begin
      fail($sformatf("slice copies of the hold %h differ from %h", slice_hold, hold));
    end
  end

  // event tallies, kept from the outputs
  int unsigned fence_count       [NP];
  int unsigned timeout_count     [NP];
  int unsigned poison_count      [NP];
  int unsigned link_down_logs    [NP];
  int unsigned sw_fence_logs     [NP];
  int unsigned timeout_logs;
  int unsigned poison_logs;
  int unsigned last_timeout_peer;
  longint      last_timeout_addr;
  int unsigned last_timeout_txn;
  int unsigned last_poison_peer;
  longint      last_poison_addr;
  int unsigned fence_seen_cycle  [NP];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NP; p++) begin
        fence_count[p] += count_fence[p];
        if (count_fence[p]) begin
          fence_seen_cycle[p] = cycle;
        end
        timeout_count[p] += count_timeout[p];
        poison_count[p] += count_poison[p];
        link_down_logs[p] += link_down_log[p];
        sw_fence_logs[p] += sw_fence_log[p];
      end
      if (timeout_log) begin
        timeout_logs++;
        last_timeout_peer = timeout_peer;
        last_timeout_addr = timeout_addr;
        last_timeout_txn  = timeout_txn;
      end
      if (poison_log) begin
        poison_logs++;
        last_poison_peer = poison_log_peer;
        last_poison_addr = poison_log_addr;
      end
    end
  end

  // the expected state of every peer, kept by the testbench
  bit expect_fenced[NP];

  task automatic step_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic check_fences(string when);
    for (int p = 0; p < NP; p++) begin
      if (fenced[p] !== expect_fenced[p]) begin
        fail($sformatf("%s: peer %0d fenced %b, expected %0b", when, p, fenced[p],
                       expect_fenced[p]));
      end
      if (fence_count[p] != int'(expect_fenced[p])) begin
        fail($sformatf("%s: peer %0d counted %0d fences, expected %0d", when, p, fence_count[p],
                       int'(expect_fenced[p])));
      end
    end
  endtask

  task automatic clear_inputs();
    proto_err    <= '0;
    sw_fence     <= '0;
    expire_valid <= '0;
    expire_peers <= '0;
    expire_addr  <= '0;
    expire_txn   <= '0;
    poison_valid <= '0;
    poison_peer  <= '0;
    poison_addr  <= '0;
  endtask

  // link-down fences only a link that has been up
  task automatic check_link_down();
    link_up <= 3'b110;
    step_cycles(20);
    check_fences("links up");
    link_up <= 3'b100;
    step_cycles(3);
    expect_fenced[1] = 1;
    check_fences("link 1 down");
    if (link_down_logs[1] != 1 || link_down_logs[0] != 0 || link_down_logs[2] != 0) begin
      fail($sformatf("link-down logs %0d %0d %0d, expected 0 1 0", link_down_logs[0],
                     link_down_logs[1], link_down_logs[2]));
    end
    link_up <= 3'b110;
    step_cycles(3);
    link_up <= 3'b100;
    step_cycles(3);
    if (link_down_logs[1] != 1) begin
      fail("a fenced link that goes down again is logged again");
    end
    check_fences("link 1 bounced");
  endtask

  // protocol errors fence without a log of their own, software fences log code 6
  task automatic check_other_causes();
    proto_err <= 3'b001;
    step_cycles(1);
    proto_err <= '0;
    step_cycles(3);
    expect_fenced[0] = 1;
    check_fences("protocol error on peer 0");
    if (link_down_logs[0] != 0 || sw_fence_logs[0] != 0) begin
      fail("a protocol-error fence was logged as link-down or software");
    end
    sw_fence <= 3'b011;
    step_cycles(1);
    sw_fence <= '0;
    step_cycles(3);
    check_fences("software fence of fenced peers");
    if (sw_fence_logs[0] != 0 || sw_fence_logs[1] != 0) begin
      fail("a software fence of a fenced peer was logged");
    end
  endtask

  // expired waits: one on a peer fences it, one on the HN only logs
  task automatic check_timeouts();
    int unsigned logs_before;
    logs_before = timeout_logs;
    expire_valid    <= 2'b10;
    expire_peers[1] <= '0;
    expire_addr[1]  <= LINE_ADDR_W'(40'h12_3456_789A);
    expire_txn[1]   <= TXN_W'(12'h2A5);
    step_cycles(1);
    clear_inputs();
    step_cycles(3);
    check_fences("HN timeout");
    if (timeout_logs != logs_before + 1 || last_timeout_peer != HN_PEER
        || last_timeout_addr != 40'h12_3456_789A || last_timeout_txn != 12'h2A5) begin
      fail($sformatf("HN timeout logged %0d times, peer %0d addr %h txn %h", timeout_logs -
                     logs_before, last_timeout_peer, last_timeout_addr, last_timeout_txn));
    end

    // peer 2 by both sources in one cycle and by software: one fence, one timeout
    expire_valid    <= 2'b11;
    expire_peers[0] <= 3'b100;
    expire_addr[0]  <= LINE_ADDR_W'(40'h00_0000_0040);
    expire_txn[0]   <= TXN_W'(12'h401);
    expire_peers[1] <= 3'b100;
    expire_addr[1]  <= LINE_ADDR_W'(40'h00_0000_0080);
    expire_txn[1]   <= TXN_W'(12'h802);
    sw_fence        <= 3'b100;
    step_cycles(1);
    clear_inputs();
    step_cycles(3);
    expect_fenced[2] = 1;
    check_fences("peer 2 timed out");
    if (timeout_count[2] != 1 || timeout_logs != logs_before + 2 || last_timeout_peer != 2
        || last_timeout_addr != 40'h40 || last_timeout_txn != 12'h401) begin
      fail($sformatf("peer 2 timeout: counted %0d, logged %0d, peer %0d addr %h txn %h",
                     timeout_count[2], timeout_logs - logs_before, last_timeout_peer,
                     last_timeout_addr, last_timeout_txn));
    end
    if (sw_fence_logs[2] != 0) begin
      fail("a software fence in the cycle of a timeout was logged");
    end

    // a later wait on a fenced peer is neither logged nor counted
    expire_valid    <= 2'b01;
    expire_peers[0] <= 3'b100;
    step_cycles(1);
    clear_inputs();
    step_cycles(3);
    if (timeout_count[2] != 1 || timeout_logs != logs_before + 2) begin
      fail("a timeout on a fenced peer was counted or logged");
    end

    // beside a wait on a fenced peer, an HN wait of the same cycle is still logged
    expire_valid    <= 2'b11;
    expire_peers[0] <= 3'b100;
    expire_addr[0]  <= LINE_ADDR_W'(40'h00_0000_00C0);
    expire_txn[0]   <= TXN_W'(12'h403);
    expire_peers[1] <= '0;
    expire_addr[1]  <= LINE_ADDR_W'(40'h00_0000_0100);
    expire_txn[1]   <= TXN_W'(12'h804);
    step_cycles(1);
    clear_inputs();
    step_cycles(3);
    if (timeout_count[2] != 1 || timeout_logs != logs_before + 3 || last_timeout_peer != HN_PEER
        || last_timeout_addr != 40'h100 || last_timeout_txn != 12'h804) begin
      fail($sformatf("HN timeout beside a fenced peer: counted %0d, logged %0d, peer %0d addr %h txn %h",
                     timeout_count[2], timeout_logs - logs_before, last_timeout_peer,
                     last_timeout_addr, last_timeout_txn));
    end
  endtask

  task automatic check_poison();
    poison_valid   <= 2'b11;
    poison_peer[0] <= PEER_W'(1);
    poison_addr[0] <= LINE_ADDR_W'(40'hAB_0000_0001);
    poison_peer[1] <= PEER_W'(2);
    poison_addr[1] <= LINE_ADDR_W'(40'hCD_0000_0002);
    step_cycles(1);
    clear_inputs();
    step_cycles(3);
    if (poison_count[1] != 1 || poison_count[2] != 1 || poison_count[0] != 0) begin
      fail($sformatf("poison counts %0d %0d %0d, expected 0 1 1", poison_count[0],
                     poison_count[1], poison_count[2]));
    end
    if (poison_logs != 1 || last_poison_peer != 1 || last_poison_addr != 40'hAB_0000_0001) begin
      fail($sformatf("poison logged %0d times, peer %0d addr %h", poison_logs, last_poison_peer,
                     last_poison_addr));
    end
  endtask

  // step boundaries: period E ticks, M steps per wait
  int unsigned step_seen [WAIT_CLASSES][$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < WAIT_CLASSES; c++) begin
        if (step[c]) begin
          step_seen[c].push_back(cycle);
        end
      end
    end
  end

  task automatic check_steps();
    int unsigned period [WAIT_CLASSES];
    int unsigned count  [WAIT_CLASSES];
    // S = 3 counts 3 steps of 1 tick, H = 10 counts 8 of 1, R = 100 counts 9 of 13
    period = '{1 * TICK, 1 * TICK, 13 * TICK};
    count  = '{3, 8, 9};
    for (int c = 0; c < WAIT_CLASSES; c++) begin
      if (steps[c] != WAIT_COUNT_W'(count[c])) begin
        fail($sformatf("class %0d counts %0d steps, expected %0d", c, steps[c], count[c]));
      end
      if (step_seen[c].size() < 3) begin
        fail($sformatf("class %0d saw %0d step boundaries", c, step_seen[c].size()));
      end else begin
        for (int i = 1; i < step_seen[c].size(); i++) begin
          if (step_seen[c][i] - step_seen[c][i-1] != period[c]) begin
            fail($sformatf("class %0d boundaries %0d cycles apart, expected %0d", c,
                           step_seen[c][i] - step_seen[c][i-1], period[c]));
          end
        end
      end
    end
  endtask

  // a limit written mid-step applies to the step in progress
  task automatic wait_home_step(output int unsigned at);
    int unsigned seen;
    seen = step_seen[WAIT_HOME].size();
    while (step_seen[WAIT_HOME].size() == seen) begin
      @(negedge clk);
    end
    at = step_seen[WAIT_HOME][seen];
  endtask

  task automatic check_limit_write();
    int unsigned start;
    int unsigned next;

    // R from 100 to 16 after 5 ticks of a 13-tick step ends it at the next tick
    wait_home_step(start);
    step_cycles(5 * TICK + 100);
    limit_home  <= TIMEOUT_W'(16);
    limit_snoop <= TIMEOUT_W'(20);
    step_cycles(2);
    if (steps[WAIT_SNOOP] != WAIT_COUNT_W'(8) || steps[WAIT_HOME] != WAIT_COUNT_W'(9)) begin
      fail($sformatf("after the write: %0d snoop steps, %0d home steps", steps[WAIT_SNOOP],
                     steps[WAIT_HOME]));
    end
    wait_home_step(next);
    if (next - start != 6 * TICK) begin
      fail($sformatf("shortened step lasted %0d cycles, expected %0d", next - start, 6 * TICK));
    end
    start = next;
    wait_home_step(next);
    if (next - start != 2 * TICK) begin
      fail($sformatf("step of R 16 lasted %0d cycles, expected %0d", next - start, 2 * TICK));
    end

    // R from 16 to 200 after 1 tick of a 2-tick step makes it 25 ticks long
    start = next;
    step_cycles(TICK + 100);
    limit_home <= TIMEOUT_W'(200);
    wait_home_step(next);
    if (next - start != 25 * TICK) begin
      fail($sformatf("lengthened step lasted %0d cycles, expected %0d", next - start, 25 * TICK));
    end
  endtask

  // hold of lines of a fenced peer: Q = R - (F + T + 4 * (S + 2 * H)) - 1 ticks
  task automatic check_hold(int peer);
    int unsigned q;
    int unsigned fence_cycle;
    int unsigned low_cycle;
    fence_cycle = fence_seen_cycle[peer];
    q = HOME_LIMIT - (FIFO_WAIT + ROUND_TRIP + 4 * (SNOOP_LIMIT + 2 * HN_LIMIT)) - 1;
    if (!hold[peer]) begin
      fail($sformatf("peer %0d not held after its fence", peer));
    end
    low_cycle = 0;
    while (hold[peer]) begin
      @(negedge clk);
      low_cycle = cycle;
    end
    if (low_cycle - fence_cycle > q * TICK + 2 || low_cycle - fence_cycle + TICK < q * TICK) begin
      fail($sformatf("peer %0d held %0d cycles, expected %0d ticks", peer, low_cycle - fence_cycle,
                     q));
    end
  endtask

  initial begin
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;
    start  = 1'b0;
    link_up = '0;
    limit_snoop = TIMEOUT_W'(SNOOP_LIMIT);
    limit_hn    = TIMEOUT_W'(HN_LIMIT);
    limit_home  = TIMEOUT_W'(HOME_LIMIT);
    for (int p = 0; p < NP; p++) begin
      expect_fenced[p] = 0;
      fence_count[p] = 0;
      timeout_count[p] = 0;
      poison_count[p] = 0;
      link_down_logs[p] = 0;
      sw_fence_logs[p] = 0;
    end
    timeout_logs = 0;
    poison_logs  = 0;
    clear_inputs();
    step_cycles(5);
    rst_n <= 1'b1;

    // nothing is fenced before the sweep ends
    link_up   <= 3'b011;
    proto_err <= 3'b001;
    step_cycles(2);
    link_up   <= 3'b000;
    proto_err <= '0;
    step_cycles(5);
    check_fences("before start");
    start <= 1'b1;
    step_cycles(5);
    check_fences("after start with links down");

    check_link_down();
    check_hold(1);
    check_other_causes();
    check_timeouts();
    check_poison();
    step_cycles(60 * TICK);
    check_steps();
    check_limit_write();

    if (errors == 0) begin
      $display("PASS cnt");
    end else begin
      $error("cnt: %0d errors", errors);
    end
    $finish;
  end

endmodule
