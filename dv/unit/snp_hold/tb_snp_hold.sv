module tb_snp_hold;
  import acb_pkg::*;

  // testbench integers are wider than the fields they carry
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned NUM_SOCKETS = 4;
  localparam int unsigned NP = NUM_SOCKETS - 1;
  localparam int unsigned HT_ENTRIES = 8;
  localparam int unsigned VB_DEPTH = 8;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned HT_INDEX_W = $clog2(HT_ENTRIES);
  localparam int unsigned VB_W = $clog2(VB_DEPTH);
  // cycles a released snoop may take to reach the output, and cycles a held one is watched
  localparam int unsigned RELEASE_LIMIT = 6;
  localparam int unsigned HELD_WATCH = 40;
  localparam int unsigned WATCHDOG = 5000;

  logic clk;
  // the testbench samples the reset on the clock, the store uses it asynchronously
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic        [          NP-1:0] fence_hold;
  logic                           push_valid;
  logic                           room;
  acb_opcode_e                    push_opcode;
  logic        [       TXN_W-1:0] push_txn;
  logic        [     AGENT_W-1:0] push_agent;
  logic        [ LINE_ADDR_W-1:0] push_addr;
  logic        [          NP-1:0] push_hold_set;
  logic        [          NP-1:0] push_wait_peers;
  logic        [  HT_ENTRIES-1:0] push_ht_match;
  logic        [    VB_DEPTH-1:0] push_evict_match;
  logic                           pop_valid;
  logic                           pop_ready;
  acb_opcode_e                    pop_opcode;
  logic        [       TXN_W-1:0] pop_txn;
  logic        [     AGENT_W-1:0] pop_agent;
  logic        [ LINE_ADDR_W-1:0] pop_addr;
  logic        [          NP-1:0] pop_hold_set;
  logic                           ht_alloc_valid;
  logic        [  HT_INDEX_W-1:0] ht_alloc_index;
  logic        [ LINE_ADDR_W-1:0] ht_alloc_addr;
  logic        [          NP-1:0] ht_alloc_set;
  logic                           ht_free_valid;
  logic        [  HT_INDEX_W-1:0] ht_free_index;
  logic        [  HT_ENTRIES-1:0] ht_held;
  logic                           evict_created;
  logic        [        VB_W-1:0] evict_index;
  logic        [ LINE_ADDR_W-1:0] evict_addr;
  logic        [          NP-1:0] evict_set;
  logic        [    VB_DEPTH-1:0] evict_held;
  logic                           new_alloc_valid;
  logic        [ LINE_ADDR_W-1:0] new_alloc_addr;
  logic        [          NP-1:0] new_alloc_set;
  logic                           new_evict_valid;
  logic        [ LINE_ADDR_W-1:0] new_evict_addr;
  logic        [          NP-1:0] new_evict_set;
  logic        [  HT_ENTRIES-1:0] ht_line_held;
  logic        [    VB_DEPTH-1:0] evict_line_held;

  acb_snp_hold #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_ENTRIES (HT_ENTRIES),
      .VB_DEPTH   (VB_DEPTH),
      .DEPTH      (DEPTH)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .fence_hold_i      (fence_hold),
      .push_valid_i      (push_valid),
      .room_o            (room),
      .push_opcode_i     (push_opcode),
      .push_txn_i        (push_txn),
      .push_agent_i      (push_agent),
      .push_addr_i       (push_addr),
      .push_hold_set_i   (push_hold_set),
      .push_wait_peers_i (push_wait_peers),
      .push_ht_match_i   (push_ht_match),
      .push_evict_match_i(push_evict_match),
      .pop_valid_o       (pop_valid),
      .pop_ready_i       (pop_ready),
      .pop_opcode_o      (pop_opcode),
      .pop_txn_o         (pop_txn),
      .pop_agent_o       (pop_agent),
      .pop_addr_o        (pop_addr),
      .pop_hold_set_o    (pop_hold_set),
      .ht_alloc_valid_i  (ht_alloc_valid),
      .ht_alloc_index_i  (ht_alloc_index),
      .ht_alloc_addr_i   (ht_alloc_addr),
      .ht_free_valid_i   (ht_free_valid),
      .ht_free_index_i   (ht_free_index),
      .ht_held_i         (ht_held),
      .evict_created_i   (evict_created),
      .evict_index_i     (evict_index),
      .evict_addr_i      (evict_addr),
      .evict_held_i      (evict_held),
      .new_alloc_valid_i (new_alloc_valid),
      .new_alloc_addr_i  (new_alloc_addr),
      .new_alloc_set_i   (new_alloc_set),
      .new_evict_valid_i (new_evict_valid),
      .new_evict_addr_i  (new_evict_addr),
      .new_evict_set_i   (new_evict_set),
      .ht_line_held_o    (ht_line_held),
      .evict_line_held_o (evict_line_held)
  );

  // The narrowing events reach the store a cycle after the allocation or creation, as they do
  // from the snoop engine, so the bench drives only the allocation and the creation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_alloc_valid <= 1'b0;
      new_evict_valid <= 1'b0;
    end else begin
      new_alloc_valid <= ht_alloc_valid;
      new_evict_valid <= evict_created;
    end
  end

  always_ff @(posedge clk) begin
    new_alloc_addr <= ht_alloc_addr;
    new_alloc_set  <= ht_alloc_set;
    new_evict_addr <= evict_addr;
    new_evict_set  <= evict_set;
  end

  int unsigned cycle;
  int unsigned errors;

  task automatic fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // model of the stored snoops
  typedef struct {
    acb_opcode_e                  opcode;
    logic [AGENT_W-1:0]           agent;
    logic [LINE_ADDR_W-1:0]       line;
    logic [NP-1:0]                hold_set;
    logic [NP-1:0]                hold_set_before;
    logic [NP-1:0]                wait_peers;
    logic [HT_ENTRIES-1:0]        ht_match;
    logic [VB_DEPTH-1:0]          evict_match;
    logic                         free;
  } stored_t;

  stored_t     stored[logic [TXN_W-1:0]];
  int unsigned released;
  logic        out_full;
  logic [TXN_W-1:0] last_released;

  function automatic logic [NP-1:0] narrowed(input logic [NP-1:0] set,
                                              input logic [LINE_ADDR_W-1:0] line);
    logic [NP-1:0] result;
    result = set;
    if (new_alloc_valid && new_alloc_addr == line) result &= new_alloc_set;
    if (new_evict_valid && new_evict_addr == line) result &= new_evict_set;
    return result;
  endfunction

  function automatic logic waits(input stored_t snoop);
    return ((snoop.wait_peers & fence_hold) != '0) || ((snoop.ht_match & ht_held) != '0)
           || ((snoop.evict_match & evict_held) != '0);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) $fatal(1, "tb_snp_hold: watchdog at cycle %0d", cycle);

      // a snoop that reaches the output, checked against the model
      if (pop_valid && (!out_full || last_released != pop_txn)) begin
        if (!stored.exists(pop_txn)) begin
          fail($sformatf("snoop %h released but never set aside", pop_txn));
        end else begin
          stored_t snoop;
          snoop = stored[pop_txn];
          if (!snoop.free) fail($sformatf("snoop %h released while it waits", pop_txn));
          if (pop_opcode != snoop.opcode || pop_agent != snoop.agent || pop_addr != snoop.line) begin
            fail($sformatf("snoop %h released with other fields", pop_txn));
          end
          if (pop_hold_set != snoop.hold_set && pop_hold_set != snoop.hold_set_before) begin
            fail($sformatf("snoop %h released with hold set %b, expected %b", pop_txn,
                           pop_hold_set, snoop.hold_set));
          end
          stored.delete(pop_txn);
          released++;
        end
        last_released = pop_txn;
      end
      out_full = pop_valid && !pop_ready;

      // events of this cycle on every stored snoop, and on one set aside now
      foreach (stored[txn]) begin
        stored[txn].hold_set_before = stored[txn].hold_set;
      end
      if (push_valid) begin
        stored_t snoop;
        if (!room) fail("snoop set aside without room");
        if (stored.exists(push_txn)) fail($sformatf("snoop %h set aside twice", push_txn));
        snoop.opcode          = push_opcode;
        snoop.agent           = push_agent;
        snoop.line            = push_addr;
        snoop.hold_set        = push_hold_set;
        snoop.hold_set_before = push_hold_set;
        snoop.wait_peers      = push_wait_peers;
        snoop.ht_match        = push_ht_match;
        snoop.evict_match     = push_evict_match;
        snoop.free            = 1'b0;
        stored[push_txn]      = snoop;
      end
      foreach (stored[txn]) begin
        stored[txn].hold_set   = narrowed(stored[txn].hold_set, stored[txn].line);
        stored[txn].wait_peers = narrowed(stored[txn].wait_peers, stored[txn].line);
        if (ht_free_valid) stored[txn].ht_match[ht_free_index] = 1'b0;
        if (ht_alloc_valid) stored[txn].ht_match[ht_alloc_index] = (ht_alloc_addr == stored[txn].line);
        if (evict_created) stored[txn].evict_match[evict_index] = (evict_addr == stored[txn].line);
      end
    end
  end

  // eligibility is taken after the cycle's events, as the store sees them
  always @(negedge clk) begin
    if (rst_n) begin
      foreach (stored[txn]) begin
        stored[txn].free = !waits(stored[txn]);
      end
    end
  end

  // one-cycle stimulus, applied away from the clock edge
  task automatic set_aside(input logic [TXN_W-1:0] txn, input logic [LINE_ADDR_W-1:0] line,
                           input logic [NP-1:0] hold_set, input logic [NP-1:0] wait_peers,
                           input logic [HT_ENTRIES-1:0] ht_match = '0,
                           input logic [VB_DEPTH-1:0] evict_match = '0);
    push_valid       = 1'b1;
    push_opcode      = OP_SNP_SHARED;
    push_txn         = txn;
    push_agent       = AGENT_W'(txn);
    push_addr        = line;
    push_hold_set    = hold_set;
    push_wait_peers  = wait_peers;
    push_ht_match    = ht_match;
    push_evict_match = evict_match;
  endtask

  task automatic allocate(input int unsigned index, input logic [LINE_ADDR_W-1:0] line,
                          input logic [NP-1:0] hold_set);
    ht_alloc_valid = 1'b1;
    ht_alloc_index = HT_INDEX_W'(index);
    ht_alloc_addr  = line;
    ht_alloc_set   = hold_set;
  endtask

  task automatic create_eviction(input int unsigned index, input logic [LINE_ADDR_W-1:0] line,
                                 input logic [NP-1:0] hold_set);
    evict_created = 1'b1;
    evict_index   = VB_W'(index);
    evict_addr    = line;
    evict_set     = hold_set;
  endtask

  task automatic quiet();
    push_valid     = 1'b0;
    ht_alloc_valid = 1'b0;
    ht_free_valid  = 1'b0;
    evict_created  = 1'b0;
  endtask

  task automatic step();
    @(negedge clk);
    quiet();
  endtask

  task automatic expect_held(input logic [TXN_W-1:0] txn, input string what);
    repeat (HELD_WATCH) begin
      @(negedge clk);
      if (!stored.exists(txn)) begin
        fail($sformatf("%s: snoop %h released during its hold", what, txn));
        return;
      end
    end
  endtask

  task automatic expect_released(input logic [TXN_W-1:0] txn, input string what);
    repeat (RELEASE_LIMIT + 2) begin
      @(negedge clk);
      if (!stored.exists(txn)) return;
    end
    fail($sformatf("%s: snoop %h not released", what, txn));
  endtask

  localparam logic [LINE_ADDR_W-1:0] LINE_A = 40'h00_0000_1040;
  localparam logic [LINE_ADDR_W-1:0] LINE_B = 40'h00_0000_2080;
  localparam logic [LINE_ADDR_W-1:0] LINE_C = 40'h00_0000_30c0;
  localparam logic [LINE_ADDR_W-1:0] LINE_D = 40'h00_0000_4100;

  initial begin
    rst_n      = 1'b0;
    cycle      = 0;
    errors     = 0;
    released   = 0;
    out_full   = 1'b0;
    fence_hold = '0;
    ht_held    = '0;
    evict_held = '0;
    pop_ready  = 1'b1;
    quiet();
    set_aside('0, '0, '0, '0);
    push_valid = 1'b0;
    allocate(0, '0, '0);
    ht_alloc_valid = 1'b0;
    create_eviction(0, '0, '0);
    evict_created = 1'b0;
    ht_free_index = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // a snoop waits for the peers it was held for, and leaves when their hold ends
    fence_hold = 3'b011;
    set_aside(12'h101, LINE_A, 3'b011, 3'b001);
    step();
    expect_held(12'h101, "own peer held");
    fence_hold = 3'b010;
    expect_released(12'h101, "own peer hold ended");
    $display("tb_snp_hold: released when the peers it waits for are no longer held");

    // a snoop waits for a held tracker entry of its line, which a free ends
    ht_held = 8'b0000_0100;
    set_aside(12'h102, LINE_B, 3'b010, 3'b000, 8'b0000_0100);
    step();
    expect_held(12'h102, "tracker entry held");
    ht_held = '0;
    expect_released(12'h102, "tracker entry hold ended");
    ht_held = 8'b0001_0000;
    set_aside(12'h103, LINE_B, 3'b010, 3'b000, 8'b0001_0000);
    step();
    expect_held(12'h103, "second tracker entry held");
    ht_free_valid = 1'b1;
    ht_free_index = 3'd4;
    step();
    expect_released(12'h103, "held tracker entry freed");
    ht_held = '0;
    $display("tb_snp_hold: held tracker entries of the line kept the snoop until they were free");

    // an eviction of the line created in the cycle the snoop is set aside is matched and waited for
    evict_held = 8'b0000_1000;
    set_aside(12'h104, LINE_C, 3'b010, 3'b000);
    create_eviction(3, LINE_C, 3'b010);
    step();
    expect_held(12'h104, "eviction created at the push");
    evict_held = '0;
    expect_released(12'h104, "eviction hold ended");

    // an eviction of another line leaves a stored set alone, one of the line narrows it
    fence_hold = 3'b110;
    set_aside(12'h105, LINE_A, 3'b110, 3'b100);
    step();
    create_eviction(2, LINE_D, 3'b000);
    step();
    expect_held(12'h105, "eviction of another line");
    create_eviction(5, LINE_A, 3'b000);
    step();
    expect_released(12'h105, "eviction of the line with an empty set");
    $display("tb_snp_hold: evictions narrowed only the snoops of their line");

    // a tracker entry of the line allocated later narrows the set, and the peer it keeps still holds
    set_aside(12'h106, LINE_B, 3'b110, 3'b110);
    step();
    allocate(6, LINE_B, 3'b010);
    step();
    step();
    fence_hold = 3'b010;
    expect_held(12'h106, "narrowed to a peer still held");
    fence_hold = 3'b000;
    expect_released(12'h106, "narrowed peer's hold ended");
    ht_free_valid = 1'b1;
    ht_free_index = 3'd6;
    step();

    // A snoop set aside in the cycle in which an eviction of its line reaches the store is narrowed
    // on its way in. The eviction has an empty set, so the snoop no longer waits.
    fence_hold = 3'b100;
    create_eviction(1, LINE_C, 3'b000);
    step();
    set_aside(12'h107, LINE_C, 3'b100, 3'b100, '0, 8'b0000_0010);
    step();
    expect_released(12'h107, "empty-set eviction in the push cycle");

    // the same with a new tracker entry and an eviction of the line, which keep only peer 1 between them
    fence_hold = 3'b111;
    allocate(2, LINE_D, 3'b011);
    create_eviction(4, LINE_D, 3'b110);
    step();
    set_aside(12'h108, LINE_D, 3'b111, 3'b111, 8'b0000_0100, 8'b0001_0000);
    step();
    fence_hold = 3'b010;
    expect_held(12'h108, "narrowed at the push to a peer still held");
    fence_hold = 3'b101;
    expect_released(12'h108, "peer kept at the push no longer held");
    ht_free_valid = 1'b1;
    ht_free_index = 3'd2;
    step();
    $display("tb_snp_hold: snoops set aside beside a new transaction of their line were narrowed on their way in");

    // the store fills, and the output holds a snoop until the intake takes it
    fence_hold = 3'b001;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (!room) fail("no room in a store that is not full");
      set_aside(12'h110 + TXN_W'(slot), LINE_A + LINE_ADDR_W'(slot << 4), 3'b001, 3'b001);
      step();
    end
    #1;
    if (room) fail("room shown with every place taken");
    pop_ready  = 1'b0;
    fence_hold = 3'b000;
    repeat (RELEASE_LIMIT) @(negedge clk);
    if (!pop_valid) fail("no snoop at the output after the hold ended");
    if (released != 9) fail("a snoop left the output without being taken");
    #1;
    if (!room) fail("no room once a snoop moved to the output");
    pop_ready = 1'b1;
    repeat (RELEASE_LIMIT + DEPTH) @(negedge clk);
    if (stored.size() != 0) fail($sformatf("%0d snoops never released", stored.size()));
    $display("tb_snp_hold: the store filled and drained through a stalled output");

    if (released != 8 + DEPTH) fail($sformatf("%0d snoops released, expected %0d", released, 8 + DEPTH));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS snp_hold");
    $finish;
  end

endmodule
