module tb_seq;
  import acb_pkg::*;

  // testbench integers are wider than the fields they carry
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned ENTRIES = 24;
  localparam int unsigned ID_W = $clog2(ENTRIES);
  localparam int unsigned LOOKUPS = 2;
  localparam int unsigned LINES = 4;
  localparam int unsigned HOT_END = 8000;
  localparam int unsigned MIXED_END = 14000;
  localparam int unsigned DRAIN_LIMIT = 2000;
  localparam int unsigned HOT_RUN_MIN = 16 * ENTRIES;

  logic clk;
  // the testbench samples the reset on the clock, the sequencer uses it asynchronously
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic [LOOKUPS-1:0]                  lookup_valid;
  logic [LOOKUPS-1:0][       ID_W-1:0] lookup_id;
  logic [LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_addr;
  logic [LOOKUPS-1:0]                  result_valid;
  logic [LOOKUPS-1:0][       ID_W-1:0] result_id;
  logic [LOOKUPS-1:0]                  result_owner;
  logic                                release_valid;
  logic [   ID_W-1:0]                  release_id;
  logic                                wake_valid;
  logic [   ID_W-1:0]                  wake_id;

  acb_seq #(
      .ENTRIES(ENTRIES),
      .LOOKUPS(LOOKUPS)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lookup_valid_i (lookup_valid),
      .lookup_id_i    (lookup_id),
      .lookup_addr_i  (lookup_addr),
      .result_valid_o (result_valid),
      .result_id_o    (result_id),
      .result_owner_o (result_owner),
      .release_valid_i(release_valid),
      .release_id_i   (release_id),
      .round_started_i('0),
      .wake_valid_o   (wake_valid),
      .wake_id_o      (wake_id)
  );

  // Directed cases run on small sequencers with the round bound on, one at two sockets and one
  // at four. Port 0 takes peer requests and port 1 evictions, as in a slice.
  tb_seq_bound #(.LIMIT(2)) two (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_seq_bound #(.LIMIT(4)) four (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // model: the transactions of each line with their arrival numbers
  typedef enum int unsigned {
    IDLE,
    PENDING,
    PARKED,
    OWNER
  } entry_state_e;

  typedef struct {
    logic                        valid;
    logic [LOOKUPS-1:0][ID_W-1:0] id;
    logic [LOOKUPS-1:0]          owner;
    logic [LOOKUPS-1:0]          used;
  } result_t;

  entry_state_e                state        [ENTRIES];
  int unsigned                 line_of      [ENTRIES];
  int unsigned                 arrival_of   [ENTRIES];
  int unsigned                 queue        [  LINES] [$];
  logic        [LOOKUPS-1:0]   joining_valid;
  logic        [LOOKUPS-1:0][ID_W-1:0] joining_id;
  result_t                     expect_result;
  logic                        expect_wake;
  int unsigned                 expect_wake_id;
  int unsigned                 cycle;
  int unsigned                 arrivals;
  int unsigned                 grants;
  int unsigned                 wakes;
  int unsigned                 evictions;
  int unsigned                 most_parked;
  int unsigned                 hot_run;
  int unsigned                 hot_run_best;
  int unsigned                 errors;
  logic                        traffic_on;
  logic                        hot_phase;

  task automatic fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  function automatic logic [LINE_ADDR_W-1:0] line_addr(input int unsigned line);
    return LINE_ADDR_W'(40'h12_3456_0000 + line * 40'h40);
  endfunction

  // the earliest arrival still waiting on a line
  function automatic int unsigned oldest_in(input int unsigned line);
    int unsigned best = ENTRIES;
    for (int position = 0; position < queue[line].size(); position++) begin
      automatic int unsigned id = queue[line][position];
      if (best == ENTRIES || arrival_of[id] < arrival_of[best]) best = id;
    end
    return best;
  endfunction

  // The model is updated with blocking assignments on the same edge as the checks.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid  <= '0;
      release_valid <= 1'b0;
    end else begin
      automatic int unsigned idle_ids[$];
      automatic int unsigned owners[$];
      cycle++;

      // results of the lookups that joined on the previous edge
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        automatic logic expected = expect_result.valid && expect_result.used[port];
        if (result_valid[port] != expected) begin
          fail($sformatf("port %0d: result valid %b, expected %b", port, result_valid[port], expected));
        end else if (expected) begin
          if (result_id[port] != expect_result.id[port]
              || result_owner[port] != expect_result.owner[port]) begin
            fail($sformatf("port %0d: id %0d owner %b, expected id %0d owner %b", port,
                           result_id[port], result_owner[port], expect_result.id[port],
                           expect_result.owner[port]));
          end
        end
      end
      expect_result = '{valid: 1'b0, id: '0, owner: '0, used: '0};

      // wake of a release one cycle back
      if (wake_valid != expect_wake || (expect_wake && int'(wake_id) != expect_wake_id)) begin
        fail($sformatf("wake %b id %0d, expected %b id %0d", wake_valid, wake_id, expect_wake,
                       expect_wake_id));
      end
      expect_wake = 1'b0;

      // release of this cycle, before the joins whose reduction is in this cycle
      if (release_valid) begin
        automatic int unsigned id = release_id;
        automatic int unsigned line = line_of[id];
        if (state[id] != OWNER) begin
          fail($sformatf("model released %0d, which is not the owner", id));
        end
        for (int position = 0; position < queue[line].size(); position++) begin
          if (queue[line][position] == id) begin
            queue[line].delete(position);
            break;
          end
        end
        state[id] = IDLE;
        if (queue[line].size() != 0) begin
          automatic int unsigned next = oldest_in(line);
          expect_wake    = 1'b1;
          expect_wake_id = next;
          state[next]    = OWNER;
          wakes++;
          grants++;
        end
        if (line == 0) begin
          if (queue[line].size() == 0) hot_run = 0;
        end
      end

      // lookups of the previous cycle join their lines, lower port first
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        if (joining_valid[port]) begin
          automatic int unsigned id = joining_id[port];
          automatic int unsigned line = line_of[id];
          automatic logic owner = (queue[line].size() == 0);
          queue[line].push_back(id);
          state[id]                    = owner ? OWNER : PARKED;
          arrival_of[id]               = arrivals++;
          expect_result.valid       = 1'b1;
          expect_result.used[port]  = 1'b1;
          expect_result.id[port]    = ID_W'(id);
          expect_result.owner[port] = owner;
          if (owner) grants++;
          if (line == 0) begin
            if (!owner) hot_run++;
            if (hot_run > hot_run_best) hot_run_best = hot_run;
          end
          if (queue[line].size() - 1 > most_parked) most_parked = queue[line].size() - 1;
        end
      end

      // lookups of this cycle join on the next edge
      joining_valid = lookup_valid;
      joining_id    = lookup_id;

      // next cycle: a release of a random owner, and new transactions on idle entries
      for (int unsigned id = 0; id < ENTRIES; id++) begin
        if (state[id] == IDLE) idle_ids.push_back(id);
        if (state[id] == OWNER) owners.push_back(id);
      end
      idle_ids.shuffle();
      owners.shuffle();

      release_valid <= 1'b0;
      if (owners.size() != 0 && ($urandom % 100) < (traffic_on ? 35 : 80)) begin
        release_valid <= 1'b1;
        release_id    <= ID_W'(owners[0]);
      end

      lookup_valid <= '0;
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        automatic int unsigned rate = (port == 0) ? 60 : 20;
        if (traffic_on && idle_ids.size() != 0 && ($urandom % 100) < rate) begin
          automatic int unsigned id = idle_ids.pop_front();
          automatic int unsigned line;
          if (hot_phase) line = (($urandom % 100) < 90) ? 0 : 1 + $urandom % (LINES - 1);
          else line = $urandom % LINES;
          state[id]           = PENDING;
          line_of[id]         = line;
          lookup_valid[port] <= 1'b1;
          lookup_id[port]    <= ID_W'(id);
          lookup_addr[port]  <= line_addr(line);
          if (port == 1) evictions++;
        end
      end
    end
  end
  // verilator lint_on BLKSEQ

  task automatic bound_cases();
    // A read owns line 0 and is in its round. An eviction of the line parks behind it, and the
    // same peer's next request arrives before the home has its ACK. The request is granted in
    // its second round, after the eviction's.
    two.arrive(0, 0, 0);
    two.start_round(0);
    two.arrive(1, 4, 0);
    two.arrive(0, 1, 0);
    two.release_line(0);
    two.start_round(4);
    two.release_line(4);
    two.start_round(1);
    two.release_line(1);

    // an eviction in its round owns line 1 when a request arrives
    two.arrive(1, 5, 1);
    two.start_round(5);
    two.arrive(0, 2, 1);
    two.release_line(5);
    two.start_round(2);
    two.release_line(2);

    // a round that starts in the cycle of a lookup counts for the newcomer
    two.arrive(0, 3, 3);
    two.arrive(1, 6, 3, 3);
    two.release_line(3);
    two.start_round(6);
    two.release_line(6);

    // Four sockets: a read owns line 0 and is in its round, and the reads of two other peers
    // and an eviction park behind it. The owner's peer takes its GRANT, and its next request
    // looks up before the home has the ACK. That request is granted in its fourth round.
    four.arrive(0, 0, 0);
    four.start_round(0);
    four.arrive(0, 1, 0);
    four.arrive(1, 4, 0);
    four.arrive(0, 2, 0);
    four.arrive(0, 3, 0);
    four.release_line(0);
    four.start_round(1);
    four.release_line(1);
    four.start_round(4);
    four.release_line(4);
    four.start_round(2);
    four.release_line(2);
    four.start_round(3);
    four.release_line(3);

    // A third transaction waits behind a line whose owner has not begun its round, which two
    // sockets never allow. It is granted in its third round, and both the bound's assertion
    // and this testbench report it.
    if ($test$plusargs("overrun")) begin
      two.arrive(0, 0, 2);
      two.arrive(1, 4, 2);
      two.arrive(0, 1, 2);
      two.start_round(0);
      two.release_line(0);
      two.start_round(4);
      two.release_line(4);
      two.start_round(1);
      two.release_line(1);
    end
    repeat (4) @(negedge clk);
  endtask

  initial begin
    automatic int unsigned drain_cycles = 0;
    rst_n         = 1'b0;
    cycle         = 0;
    arrivals      = 0;
    grants        = 0;
    wakes         = 0;
    evictions     = 0;
    most_parked   = 0;
    hot_run       = 0;
    hot_run_best  = 0;
    errors        = 0;
    traffic_on    = 1'b0;
    hot_phase     = 1'b1;
    joining_valid = '0;
    expect_wake   = 1'b0;
    expect_result = '{valid: 1'b0, id: '0, owner: '0, used: '0};
    for (int unsigned id = 0; id < ENTRIES; id++) state[id] = IDLE;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // one hot line, then four lines alike, then drain
    @(negedge clk);
    traffic_on = 1'b1;
    while (cycle < HOT_END) @(posedge clk);
    @(negedge clk);
    hot_phase = 1'b0;
    while (cycle < MIXED_END) @(posedge clk);
    @(negedge clk);
    traffic_on = 1'b0;
    while (arrivals != grants && drain_cycles < DRAIN_LIMIT) begin
      @(posedge clk);
      drain_cycles++;
    end
    repeat (4) @(posedge clk);

    @(negedge clk);
    bound_cases();

    $display("%0d arrivals, %0d from the eviction port, %0d granted, %0d by wake", arrivals,
             evictions, grants, wakes);
    $display("at most %0d parked on one line, %0d parked in a row on the hot line", most_parked,
             hot_run_best);
    if (arrivals != grants) fail($sformatf("%0d transactions never granted", arrivals - grants));
    if (most_parked < ENTRIES - 4) fail("the hot line never held most entries");
    if (hot_run_best < HOT_RUN_MIN) fail("the hot line never stayed busy long enough for stamps to wrap");
    if (evictions < 500) fail("too few lookups on the eviction port");
    if (two.starts + four.starts < 12) begin
      fail($sformatf("only %0d rounds started in the directed cases", two.starts + four.starts));
    end
    $display("%0d rounds started in the directed cases", two.starts + four.starts);
    errors += two.errors + four.errors;
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS seq");
    $finish;
  end

endmodule

// A sequencer with the round bound on, driven by directed steps. The model keeps each line's
// transactions in arrival order and counts, for every transaction, the rounds of its line that
// start from its lookup on, its own included.
module tb_seq_bound #(
    parameter int unsigned LIMIT = 2
) (
    input logic clk,
    input logic rst_n
);
  import acb_pkg::*;

  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ID_W = $clog2(ENTRIES);
  localparam int unsigned LOOKUPS = 2;
  localparam int unsigned LINES = 4;

  logic [LOOKUPS-1:0]                  lookup_valid = '0;
  logic [LOOKUPS-1:0][       ID_W-1:0] lookup_id = '0;
  logic [LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_addr = '0;
  logic [LOOKUPS-1:0]                  result_valid;
  logic [LOOKUPS-1:0][       ID_W-1:0] result_id;
  logic [LOOKUPS-1:0]                  result_owner;
  logic                                release_valid = 1'b0;
  logic [   ID_W-1:0]                  release_id = '0;
  logic [ENTRIES-1:0]                  round_started = '0;
  logic                                wake_valid;
  logic [   ID_W-1:0]                  wake_id;

  acb_seq #(
      .ENTRIES    (ENTRIES),
      .LOOKUPS    (LOOKUPS),
      .ROUND_LIMIT(LIMIT),
      .ROUND_PORTS(2'b01)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lookup_valid_i (lookup_valid),
      .lookup_id_i    (lookup_id),
      .lookup_addr_i  (lookup_addr),
      .result_valid_o (result_valid),
      .result_id_o    (result_id),
      .result_owner_o (result_owner),
      .release_valid_i(release_valid),
      .release_id_i   (release_id),
      .round_started_i(round_started),
      .wake_valid_o   (wake_valid),
      .wake_id_o      (wake_id)
  );

  int unsigned                 line_of      [ENTRIES];
  int unsigned                 queue        [LINES] [$];
  int unsigned                 rounds       [ENTRIES];
  logic                        request      [ENTRIES];
  logic                        joined       [ENTRIES];
  logic        [LOOKUPS-1:0]   joining_valid = '0;
  logic        [LOOKUPS-1:0][ID_W-1:0] joining_id;
  logic        [LOOKUPS-1:0]   expect_valid = '0;
  logic        [LOOKUPS-1:0][ID_W-1:0] expect_id;
  logic        [LOOKUPS-1:0]   expect_owner;
  logic                        expect_wake = 1'b0;
  int unsigned                 expect_wake_id;
  int unsigned                 starts = 0;
  int unsigned                 errors = 0;

  function automatic logic [LINE_ADDR_W-1:0] line_addr(input int unsigned line);
    return LINE_ADDR_W'(40'h12_3456_0000 + line * 40'h40);
  endfunction

  function automatic void fail(input string message);
    $error("%m: %s", message);
    errors++;
  endfunction

  // results and wakes against the arrival order
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        if (result_valid[port] != expect_valid[port]) begin
          fail($sformatf("port %0d result valid %b, expected %b", port, result_valid[port],
                         expect_valid[port]));
        end else if (expect_valid[port]) begin
          if (result_id[port] != expect_id[port] || result_owner[port] != expect_owner[port]) begin
            fail($sformatf("port %0d id %0d owner %b, expected id %0d owner %b", port,
                           result_id[port], result_owner[port], expect_id[port],
                           expect_owner[port]));
          end
        end
      end
      expect_valid = '0;

      if (wake_valid != expect_wake || (expect_wake && int'(wake_id) != expect_wake_id)) begin
        fail($sformatf("wake %b id %0d, expected %b id %0d", wake_valid, wake_id, expect_wake,
                       expect_wake_id));
      end
      expect_wake = 1'b0;

      // release of this cycle, then the joins whose reduction is in this cycle
      if (release_valid) begin
        automatic int unsigned line = line_of[release_id];
        if (queue[line].size() == 0 || queue[line][0] != release_id) begin
          fail($sformatf("release of %0d, which is not the owner", release_id));
        end else begin
          void'(queue[line].pop_front());
          if (queue[line].size() != 0) begin
            expect_wake    = 1'b1;
            expect_wake_id = queue[line][0];
          end
        end
      end

      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        if (joining_valid[port]) begin
          automatic int unsigned id = joining_id[port];
          automatic int unsigned line = line_of[id];
          expect_valid[port] = 1'b1;
          expect_id[port]    = ID_W'(id);
          expect_owner[port] = (queue[line].size() == 0);
          queue[line].push_back(id);
        end
      end

      joining_valid = lookup_valid;
      joining_id    = lookup_id;
    end
  end
  // verilator lint_on BLKSEQ

  // the model's counts of every transaction on the line, against the sequencer's
  task automatic check_line(input int unsigned line);
    for (int unsigned id = 0; id < ENTRIES; id++) begin
      if (joined[id] && line_of[id] == line && dut.rounds_q[id] != rounds[id]) begin
        fail($sformatf("entry %0d counts %0d rounds, expected %0d", id, dut.rounds_q[id],
                       rounds[id]));
      end
    end
  endtask

  function automatic void count_start(input int unsigned owner);
    if (queue[line_of[owner]].size() == 0 || queue[line_of[owner]][0] != owner) begin
      fail($sformatf("model started a round for %0d, which is not the owner", owner));
    end
    for (int unsigned id = 0; id < ENTRIES; id++) begin
      if (joined[id] && line_of[id] == line_of[owner]) rounds[id]++;
    end
    starts++;
  endfunction

  // Directed steps, each followed by a few idle cycles. An arrival can be given an owner whose
  // round begins in its lookup cycle.
  task automatic arrive(input int unsigned port, input int unsigned id, input int unsigned line,
                        input int owner = -1);
    line_of[id]        = line;
    rounds[id]         = 0;
    request[id]        = (port == 0);
    joined[id]         = 1'b1;
    if (owner >= 0) begin
      round_started[owner] = 1'b1;
      count_start(owner);
    end
    lookup_valid[port] = 1'b1;
    lookup_id[port]    = ID_W'(id);
    lookup_addr[port]  = line_addr(line);
    @(negedge clk);
    lookup_valid = '0;
    repeat (3) @(negedge clk);
    check_line(line);
  endtask

  task automatic start_round(input int unsigned id);
    round_started[id] = 1'b1;
    count_start(id);
    repeat (2) @(negedge clk);
    check_line(line_of[id]);
    if (request[id] && rounds[id] > LIMIT) begin
      fail($sformatf("request %0d is granted in round %0d, past the limit of %0d", id,
                     rounds[id], LIMIT));
    end
  endtask

  task automatic release_line(input int unsigned id);
    release_valid = 1'b1;
    release_id    = ID_W'(id);
    @(negedge clk);
    release_valid     = 1'b0;
    round_started[id] = 1'b0;
    joined[id]        = 1'b0;
    repeat (3) @(negedge clk);
    check_line(line_of[id]);
  endtask

endmodule
