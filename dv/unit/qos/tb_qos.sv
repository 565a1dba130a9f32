module tb_qos;
  import acb_pkg::*;

  // testbench integers are wider than the fields they carry
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned CLASSES = 3;
  localparam int unsigned ENTRIES = 48;
  localparam int unsigned FLOOR = 4;
  localparam int unsigned CAP = 40;
  localparam int unsigned CAPPED = 7;
  localparam int unsigned LIFE_MIN = 60;
  localparam int unsigned LIFE_SPREAD = 80;
  localparam int unsigned WARMUP = 1000;
  localparam int unsigned WINDOW = 20000;
  localparam int unsigned TOLERANCE_PER_MILLE = 10;
  localparam int unsigned CLASS_W = $clog2(CLASSES);

  logic clk;
  // the testbench samples the reset on the clock, the unit uses it asynchronously
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  acb_quota_t [CLASSES-1:0]                   quota;
  logic       [CLASSES-1:0][QOS_WEIGHT_W-1:0] weight;
  logic       [CLASSES-1:0]                   request;
  logic                                       alloc_valid;
  logic       [CLASS_W-1:0]                   alloc_class;
  logic       [CLASSES-1:0][             1:0] free_count;
  logic       [CLASSES-1:0]                   can_alloc;
  logic       [CLASSES-1:0][   QOS_CNT_W-1:0] used;

  acb_qos #(
      .CLASSES(CLASSES),
      .ENTRIES(ENTRIES),
      .FREE_W (2)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .quota_i      (quota),
      .weight_i     (weight),
      .request_i    (request),
      .alloc_valid_i(alloc_valid),
      .alloc_class_i(alloc_class),
      .free_count_i (free_count),
      .can_alloc_o  (can_alloc),
      .used_o       (used)
  );

  // entries held per class, each with the cycle it frees
  int unsigned expiry     [CLASSES] [$];
  int unsigned held       [CLASSES];
  int unsigned pool_taken [CLASSES];
  int unsigned cycle;
  int unsigned errors;
  int unsigned pointer;
  logic        measuring;

  task automatic fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  function automatic int unsigned effective(input int unsigned value);
    return (value == 0) ? 1 : value;
  endfunction

  // Frees and the allocation of a cycle are decided at the negative edge and take effect on
  // the next rising edge, as in the trackers.
  always @(negedge clk) begin
    if (rst_n) begin
      automatic int unsigned total = 0;
      automatic logic        picked = 1'b0;

      for (int unsigned c = 0; c < CLASSES; c++) begin
        if (int'(used[c]) != held[c]) begin
          fail($sformatf("class %0d: unit counts %0d held, model %0d", c, used[c], held[c]));
        end
      end

      for (int unsigned c = 0; c < CLASSES; c++) begin
        automatic int unsigned freed = 0;
        while (freed < 3 && expiry[c].size() != 0 && expiry[c][0] <= cycle) begin
          void'(expiry[c].pop_front());
          freed++;
        end
        free_count[c] = 2'(freed);
        held[c] -= freed;
        total += held[c];
      end

      // the permission was registered on the state before these frees, so none exists yet in
      // the first cycle after reset
      for (int unsigned c = 0; c < CLASSES; c++) begin
        if (cycle > 0 && held[c] + int'(free_count[c]) < int'(quota[c].floor) && !can_alloc[c]) begin
          fail($sformatf("class %0d below its floor without permission", c));
        end
      end

      alloc_valid = 1'b0;
      alloc_class = '0;
      if (total < ENTRIES) begin
        for (int unsigned step = 0; step < CLASSES && !picked; step++) begin
          automatic int unsigned c = (pointer + step) % CLASSES;
          if (request[c] && can_alloc[c]) begin
            picked      = 1'b1;
            alloc_valid = 1'b1;
            alloc_class = CLASS_W'(c);
            pointer     = c + 1;
            if (held[c] >= int'(quota[c].cap)) fail($sformatf("class %0d allocated at its cap", c));
            if (measuring && held[c] >= int'(quota[c].floor)) pool_taken[c]++;
            held[c]++;
            expiry[c].push_back(cycle + LIFE_MIN + $urandom % LIFE_SPREAD);
            expiry[c].sort();
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) cycle++;
  end

  // over a window with every asking class keeping the pool busy, class c gets w_c / sum(w)
  task automatic measure(input string name);
    automatic int unsigned weight_sum = 0;
    automatic int unsigned taken_sum = 0;
    for (int unsigned c = 0; c < CLASSES; c++) pool_taken[c] = 0;
    repeat (WARMUP) @(posedge clk);
    measuring = 1'b1;
    repeat (WINDOW) @(posedge clk);
    measuring = 1'b0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      if (request[c]) weight_sum += effective(weight[c]);
      taken_sum += pool_taken[c];
    end
    for (int unsigned c = 0; c < CLASSES; c++) begin
      automatic int unsigned expected = request[c] ? 1000 * effective(weight[c]) / weight_sum : 0;
      automatic int unsigned measured = (taken_sum == 0) ? 0 : 1000 * pool_taken[c] / taken_sum;
      $display("%s: class %0d weight %0d took %0d of %0d pool entries, %0d per mille, expected %0d",
               name, c, weight[c], pool_taken[c], taken_sum, measured, expected);
      if (measured > expected + TOLERANCE_PER_MILLE || measured + TOLERANCE_PER_MILLE < expected)
        fail($sformatf("%s: class %0d share off", name, c));
    end
    if (taken_sum < WINDOW / 4) fail($sformatf("%s: too few pool allocations", name));
  endtask

  initial begin
    rst_n       = 1'b0;
    cycle       = 0;
    errors      = 0;
    pointer     = 0;
    measuring   = 1'b0;
    alloc_valid = 1'b0;
    alloc_class = '0;
    free_count  = '0;
    request     = '1;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      held[c]        = 0;
      quota[c].floor = QOS_CNT_W'(FLOOR);
      quota[c].cap   = QOS_CNT_W'(CAP);
      weight[c]      = QOS_WEIGHT_W'($urandom % 16);
    end
    weight[1] = QOS_WEIGHT_W'(1 + $urandom % 3);
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // every class asking, random weights with 0 counting as 1
    measure("all asking");

    // one class stops asking and its share goes to the others
    @(negedge clk);
    request[2] = 1'b0;
    measure("class 2 idle");

    // a class at its cap leaves the pool to the others
    @(negedge clk);
    request[2]     = 1'b1;
    weight[0]      = QOS_WEIGHT_W'(15);
    quota[0].cap   = QOS_CNT_W'(CAPPED);
    repeat (WARMUP) @(posedge clk);
    for (int unsigned c = 0; c < CLASSES; c++) pool_taken[c] = 0;
    measuring = 1'b1;
    repeat (WINDOW) @(posedge clk);
    measuring = 1'b0;
    $display("class 0 capped at %0d: %0d, %0d and %0d pool entries", CAPPED, pool_taken[0],
             pool_taken[1], pool_taken[2]);
    if (pool_taken[1] + pool_taken[2] < WINDOW / 4) fail("capped class held the pool back");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS qos");
    $finish;
  end

endmodule
