module tb_sf_bench
  import acb_pkg::*;
#(
    parameter int unsigned SF_ENTRIES = 1024,
    parameter int unsigned SF_WAYS = 4,
    parameter int unsigned RANDOM_OPS = 20000,
    parameter string NAME = "small"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned SETS = SF_ENTRIES / (SF_BANKS * SF_WAYS);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned BANKS = SF_BANKS_PER_SLICE;
  localparam int unsigned VB_DEPTH = SF_VB_DEPTH;
  localparam int unsigned VB_W = $clog2(VB_DEPTH);
  localparam int unsigned TAG_W = LINE_ADDR_W - 2 - SET_W;
  localparam int unsigned WATCHDOG = SETS + 1000;
  localparam int unsigned LATENCY = 3;
  localparam int unsigned HOT_SETS = 5;
  localparam int unsigned HOT_TAGS = SF_WAYS + 6;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  typedef struct packed {
    acb_sf_op_e         op;
    line_t              addr;
    acb_sf_rec_t        rec;
    logic [SF_ID_W-1:0] id;
    int unsigned        cycle;
  } expect_t;

  logic                       rst_n;
  logic                       sweep_done;
  logic                       req_valid;
  logic                       req_ready;
  acb_sf_op_e                 req_op;
  line_t                      req_addr;
  acb_sf_rec_t                req_rec;
  logic        [ SF_ID_W-1:0] req_id;
  logic                       rsp_valid;
  logic        [ SF_ID_W-1:0] rsp_id;
  logic                       rsp_hit;
  logic                       rsp_retry;
  acb_sf_rec_t                rsp_rec;
  logic                       evict_valid;
  line_t                      evict_addr;
  acb_sf_rec_t                evict_rec;
  logic        [    VB_W-1:0] evict_vb_index;
  logic        [VB_DEPTH-1:0] vb_busy;

  acb_sf #(
      .SF_ENTRIES(SF_ENTRIES),
      .SF_WAYS   (SF_WAYS)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .sweep_done_o    (sweep_done),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_op_i        (req_op),
      .req_addr_i      (req_addr),
      .req_rec_i       (req_rec),
      .req_id_i        (req_id),
      .rsp_valid_o     (rsp_valid),
      .rsp_id_o        (rsp_id),
      .rsp_hit_o       (rsp_hit),
      .rsp_retry_o     (rsp_retry),
      .rsp_rec_o       (rsp_rec),
      .evict_valid_o   (evict_valid),
      .evict_addr_o    (evict_addr),
      .evict_rec_o     (evict_rec),
      .evict_vb_index_o(evict_vb_index),
      .vb_busy_o       (vb_busy)
  );

  // model of every line with a record, where it is and how full each set is
  acb_sf_rec_t                model_rec     [line_t];
  int                         model_vb      [line_t];
  int unsigned                set_fill      [int unsigned];
  logic        [VB_DEPTH-1:0] vb_used;
  int unsigned                freeing       [line_t];
  expect_t                    expected      [     $];
  line_t                      hot_lines     [     $];

  int unsigned                cycle;
  int unsigned                last_progress;
  int unsigned                errors;
  logic        [ SF_ID_W-1:0] next_id;
  int unsigned                free_percent;
  line_t                      recent_line;
  logic                       recent_check;

  int unsigned                count_evict;
  int unsigned                count_retry;
  int unsigned                count_hit;
  int unsigned                count_stall;
  int unsigned                count_vb_free;

  assign errors_o = errors;

  task automatic fail(input string message);
    $error("%s cycle %0d: %s", NAME, cycle, message);
    errors++;
  endtask

  // helpers take whole lines and records and use parts of them
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned set_key(line_t addr);
    return 32'({addr[3+:SET_W], addr[2:1]});
  endfunction

  function automatic line_t make_line(int unsigned bank, int unsigned set, logic [TAG_W-1:0] tag);
    line_t addr;
    addr = {tag[TAG_W-1:1], SET_W'(set), 2'(bank), tag[0]};
    return addr;
  endfunction

  function automatic logic [TAG_W-1:0] random_tag();
    return TAG_W'({$urandom(), $urandom()});
  endfunction

  function automatic acb_sf_rec_t random_rec();
    acb_sf_rec_t rec;
    rec.present      = 3'($urandom_range(7, 0));
    rec.owner_valid  = 1'($urandom_range(1, 0));
    rec.owner        = 2'($urandom_range(2, 0));
    rec.bridge_state = acb_state_e'($urandom_range(4, 0));
    return rec;
  endfunction

  function automatic logic rec_empty(acb_sf_rec_t rec);
    return rec.present == '0 && rec.bridge_state == ST_I;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic int unsigned vb_count();
    return $countones(vb_used);
  endfunction

  function automatic void model_remove(line_t addr);
    if (model_vb[addr] >= 0) begin
      vb_used[model_vb[addr]] = 1'b0;
    end else begin
      set_fill[set_key(addr)]--;
    end
    model_rec.delete(addr);
    model_vb.delete(addr);
  endfunction

  // response check, in request order
  task automatic check_response();
    expect_t     item;
    acb_sf_rec_t empty;
    line_t       victim;
    int unsigned key;

    empty = '0;
    if (vb_busy !== vb_used) begin
      fail($sformatf("vb_busy %b, model %b", vb_busy, vb_used));
    end
    if (evict_valid !== 1'b0 && rsp_valid !== 1'b1) begin
      fail("eviction without a response");
    end
    if (rsp_valid !== 1'b1) begin
      return;
    end
    last_progress = cycle;
    if (expected.size() == 0) begin
      fail("response with nothing outstanding");
      return;
    end
    item = expected.pop_front();
    key  = set_key(item.addr);
    if (!set_fill.exists(key)) begin
      set_fill[key] = 0;
    end
    if (rsp_id !== item.id) begin
      fail($sformatf("response id %0d, expected %0d", rsp_id, item.id));
    end
    if (cycle != item.cycle + LATENCY) begin
      fail($sformatf("response after %0d cycles", cycle - item.cycle));
    end
    if (item.op != SF_OP_ALLOC && (rsp_retry !== 1'b0 || evict_valid !== 1'b0)) begin
      fail($sformatf("%s %h: retry or eviction", item.op.name(), item.addr));
    end

    case (item.op)
      SF_OP_LOOKUP: begin
        if (model_rec.exists(item.addr)) begin
          count_hit++;
          if (rsp_hit !== 1'b1 || rsp_rec !== model_rec[item.addr]) begin
            fail($sformatf(
                 "lookup %h: hit %b rec %h, expected rec %h",
                 item.addr,
                 rsp_hit,
                 rsp_rec,
                 model_rec[item.addr]
                 ));
          end
        end else if (rsp_hit !== 1'b0) begin
          fail($sformatf("lookup %h: hit on a line without a record", item.addr));
        end
      end

      SF_OP_ALLOC: begin
        if (model_rec.exists(item.addr)) begin
          count_hit++;
          if (rsp_hit !== 1'b1 || rsp_retry !== 1'b0 || evict_valid !== 1'b0 ||
              rsp_rec !== model_rec[item.addr]) begin
            fail($sformatf(
                 "alloc %h: hit %b retry %b evict %b rec %h, expected hit rec %h",
                 item.addr,
                 rsp_hit,
                 rsp_retry,
                 evict_valid,
                 rsp_rec,
                 model_rec[item.addr]
                 ));
          end
        end else if (set_fill[key] < SF_WAYS) begin
          if (rsp_hit !== 1'b0 || rsp_retry !== 1'b0 || evict_valid !== 1'b0 || rsp_rec !== empty) begin
            fail($sformatf(
                 "alloc %h into a set with a free way: hit %b retry %b evict %b rec %h",
                 item.addr,
                 rsp_hit,
                 rsp_retry,
                 evict_valid,
                 rsp_rec
                 ));
          end
          model_rec[item.addr] = empty;
          model_vb[item.addr]  = -1;
          set_fill[key]++;
        end else if (vb_count() == VB_DEPTH) begin
          count_retry++;
          if (rsp_retry !== 1'b1 || rsp_hit !== 1'b0 || evict_valid !== 1'b0) begin
            fail($sformatf(
                 "alloc %h with the victim buffer full: hit %b retry %b evict %b",
                 item.addr,
                 rsp_hit,
                 rsp_retry,
                 evict_valid
                 ));
          end
        end else begin
          count_evict++;
          victim = evict_addr;
          if (rsp_hit !== 1'b0 || rsp_retry !== 1'b0 || evict_valid !== 1'b1 || rsp_rec !== empty) begin
            fail($sformatf(
                 "alloc %h into a full set: hit %b retry %b evict %b rec %h",
                 item.addr,
                 rsp_hit,
                 rsp_retry,
                 evict_valid,
                 rsp_rec
                 ));
          end else if (!model_rec.exists(victim) || model_vb[victim] >= 0) begin
            fail($sformatf("alloc %h evicted %h, which has no record in a way", item.addr, victim));
          end else if (set_key(victim) != key) begin
            fail($sformatf("alloc %h evicted %h from another set", item.addr, victim));
          end else if (evict_rec !== model_rec[victim]) begin
            fail($sformatf(
                 "eviction of %h carries %h, expected %h", victim, evict_rec, model_rec[victim]));
          end else if (recent_check && victim == recent_line) begin
            fail($sformatf("alloc %h evicted %h, the line used last", item.addr, victim));
          end else if (vb_used[evict_vb_index]) begin
            fail($sformatf("eviction of %h into busy entry %0d", victim, evict_vb_index));
          end else begin
            model_vb[victim] = int'(evict_vb_index);
            vb_used[evict_vb_index] = 1'b1;
            model_rec[item.addr] = empty;
            model_vb[item.addr] = -1;
          end
        end
      end

      SF_OP_UPDATE: begin
        if (!model_rec.exists(item.addr)) begin
          fail($sformatf("update %h issued for a line without a record", item.addr));
        end else begin
          if (rsp_hit !== 1'b1 || rsp_rec !== model_rec[item.addr]) begin
            fail($sformatf(
                 "update %h: hit %b rec %h, expected rec %h",
                 item.addr,
                 rsp_hit,
                 rsp_rec,
                 model_rec[item.addr]
                 ));
          end
          if (rec_empty(item.rec)) begin
            if (model_vb[item.addr] >= 0) begin
              count_vb_free++;
            end
            model_remove(item.addr);
            freeing[item.addr]--;
            if (freeing[item.addr] == 0) begin
              freeing.delete(item.addr);
            end
          end else begin
            model_rec[item.addr] = item.rec;
          end
        end
      end

      default: fail("unknown operation in the expected queue");
    endcase
  endtask

  // every call moves to the next falling edge, checks what the unit shows and clears the request
  task automatic step();
    @(negedge clk_i);
    cycle++;
    req_valid = 1'b0;
    if (rst_n) begin
      check_response();
    end
    if (cycle - last_progress > WATCHDOG) begin
      $fatal(1, "%s: watchdog, no progress for %0d cycles", NAME, WATCHDOG);
    end
  endtask

  task automatic wait_ready();
    step();
    while (!req_ready) begin
      count_stall++;
      step();
    end
  endtask

  task automatic drive(input acb_sf_op_e op, input line_t addr, input acb_sf_rec_t rec);
    expect_t item;
    req_valid = 1'b1;
    req_op    = op;
    req_addr  = addr;
    req_rec   = rec;
    req_id    = next_id;
    item      = '{op: op, addr: addr, rec: rec, id: next_id, cycle: cycle};
    expected.push_back(item);
    next_id++;
    last_progress = cycle;
    if (op == SF_OP_UPDATE && rec_empty(rec)) begin
      if (freeing.exists(addr)) begin
        freeing[addr]++;
      end else begin
        freeing[addr] = 1;
      end
    end
  endtask

  task automatic issue(input acb_sf_op_e op, input line_t addr, input acb_sf_rec_t rec = '0);
    wait_ready();
    drive(op, addr, rec);
  endtask

  task automatic drain();
    while (expected.size() != 0) begin
      step();
    end
    step();
  endtask

  task automatic reset_and_sweep();
    int unsigned waited;
    @(negedge clk_i);
    rst_n = 1'b0;
    req_valid = 1'b0;
    repeat (3) @(negedge clk_i);
    if (sweep_done !== 1'b0 || req_ready !== 1'b0 || vb_busy !== '0 || rsp_valid !== 1'b0) begin
      fail("outputs not idle in reset");
    end
    rst_n = 1'b1;
    model_rec.delete();
    model_vb.delete();
    set_fill.delete();
    freeing.delete();
    expected.delete();
    vb_used = '0;
    waited = 0;
    last_progress = cycle;
    while (sweep_done !== 1'b1) begin
      if (req_ready !== 1'b0) begin
        fail("ready during the sweep");
      end
      step();
      waited++;
    end
    if (waited < SETS || waited > SETS + 4) begin
      fail($sformatf("sweep took %0d cycles for %0d sets", waited, SETS));
    end
  endtask

  // lines with a record that no queued update empties
  task automatic pick_present(output line_t addr, output logic found, input logic in_vb);
    line_t candidates[$];
    foreach (model_rec[line]) begin
      if (!freeing.exists(line) && ((model_vb[line] >= 0) == in_vb)) begin
        candidates.push_back(line);
      end
    end
    found = candidates.size() != 0;
    if (found) begin
      addr = candidates[$urandom_range(candidates.size()-1, 0)];
    end
  endtask

  function automatic line_t pick_line();
    if ($urandom_range(99, 0) < 8) begin
      return make_line($urandom_range(BANKS - 1, 0), $urandom_range(SETS - 1, 0), random_tag());
    end
    return hot_lines[$urandom_range(hot_lines.size()-1, 0)];
  endfunction

  task automatic random_op();
    line_t       addr;
    logic        found;
    int unsigned choice;
    acb_sf_rec_t rec;

    wait_ready();
    choice = $urandom_range(99, 0);
    if (choice < 25) begin
      drive(SF_OP_LOOKUP, pick_line(), random_rec());
    end else if (choice < 60) begin
      drive(SF_OP_ALLOC, pick_line(), random_rec());
    end else begin
      found = 1'b0;
      if ($urandom_range(99, 0) < free_percent) begin
        pick_present(addr, found, 1'b1);
        rec = '0;
      end
      if (!found) begin
        pick_present(addr, found, 1'b0);
        rec = ($urandom_range(99, 0) < 20) ? acb_sf_rec_t'('0) : random_rec();
      end
      if (found) begin
        drive(SF_OP_UPDATE, addr, rec);
      end else begin
        drive(SF_OP_LOOKUP, pick_line(), random_rec());
      end
    end
    if ($urandom_range(99, 0) < 15) begin
      repeat ($urandom_range(3, 1)) step();
    end
  endtask

  // same line, with a chosen gap between operations
  task automatic serial_line(input line_t addr, input int unsigned gap);
    acb_sf_rec_t rec;
    rec = random_rec();
    rec.present = 3'b101;
    issue(SF_OP_ALLOC, addr);
    repeat (gap) step();
    issue(SF_OP_LOOKUP, addr);
    repeat (gap) step();
    issue(SF_OP_UPDATE, addr, rec);
    repeat (gap) step();
    issue(SF_OP_LOOKUP, addr);
    repeat (gap) step();
    issue(SF_OP_ALLOC, addr);
    repeat (gap) step();
    issue(SF_OP_UPDATE, addr, '0);
    repeat (gap) step();
    issue(SF_OP_LOOKUP, addr);
    repeat (gap) step();
    issue(SF_OP_ALLOC, addr);
    repeat (gap) step();
    issue(SF_OP_UPDATE, addr, random_rec());
  endtask

  // fill a set, then allocate one more and look at every line of the set at once
  task automatic evict_set(input int unsigned bank, input int unsigned set, input int unsigned gap);
    line_t       lines [$];
    line_t       addr;
    logic        found;
    acb_sf_rec_t rec;

    for (int unsigned way = 0; way < SF_WAYS + 1; way++) begin
      lines.push_back(make_line(bank, set, random_tag()));
    end
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      issue(SF_OP_ALLOC, lines[way]);
      rec = random_rec();
      rec.present[0] = 1'b1;
      issue(SF_OP_UPDATE, lines[way], rec);
    end
    recent_line  = lines[$urandom_range(SF_WAYS-1, 0)];
    recent_check = 1'b1;
    issue(SF_OP_LOOKUP, recent_line);
    repeat (gap) step();
    issue(SF_OP_ALLOC, lines[SF_WAYS]);
    repeat (gap) step();
    foreach (lines[index]) begin
      issue(SF_OP_LOOKUP, lines[index]);
    end
    drain();
    recent_check = 1'b0;
    pick_present(addr, found, 1'b1);
    if (!found) begin
      fail("no line in the victim buffer after an eviction");
      return;
    end
    rec = random_rec();
    rec.present[1] = 1'b1;
    issue(SF_OP_UPDATE, addr, rec);
    repeat (gap) step();
    issue(SF_OP_LOOKUP, addr);
    issue(SF_OP_ALLOC, addr);
    issue(SF_OP_UPDATE, addr, '0);
    repeat (gap) step();
    issue(SF_OP_LOOKUP, addr);
    drain();
  endtask

  task automatic free_victim_buffer();
    line_t addr;
    logic  found;
    drain();
    found = 1'b1;
    while (found) begin
      pick_present(addr, found, 1'b1);
      if (found) begin
        issue(SF_OP_UPDATE, addr, '0);
      end
    end
    drain();
    if (vb_busy !== '0) begin
      fail("victim buffer not empty after freeing every entry");
    end
  endtask

  // fill the victim buffer from one set, see the retry change nothing, free one entry, retry
  task automatic retry_full();
    int unsigned bank;
    int unsigned set;
    line_t       lines [$];
    line_t       extra;
    line_t       addr;
    logic        found;

    free_victim_buffer();
    bank = 2;
    set  = SETS / 2;
    for (int unsigned index = 0; index < SF_WAYS + VB_DEPTH; index++) begin
      lines.push_back(make_line(bank, set, random_tag()));
      issue(SF_OP_ALLOC, lines[index]);
    end
    drain();
    if (vb_busy !== '1) begin
      fail($sformatf("victim buffer %b not full", vb_busy));
    end
    extra = make_line(bank, set, random_tag());
    issue(SF_OP_ALLOC, extra);
    issue(SF_OP_LOOKUP, extra);
    foreach (lines[index]) begin
      issue(SF_OP_LOOKUP, lines[index]);
    end
    issue(SF_OP_ALLOC, extra);
    drain();
    if (model_rec.exists(extra)) begin
      fail("allocation with a full victim buffer took a way");
    end
    pick_present(addr, found, 1'b1);
    if (!found) begin
      fail("full victim buffer without a line in the model");
      return;
    end
    issue(SF_OP_UPDATE, addr, '0);
    issue(SF_OP_ALLOC, extra);
    issue(SF_OP_LOOKUP, extra);
    drain();
    if (!model_rec.exists(extra)) begin
      fail("allocation after freeing an entry did not take a way");
    end
    free_victim_buffer();
  endtask

  // every set of every bank misses after the sweep
  task automatic sweep_check();
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        issue(SF_OP_LOOKUP, make_line(bank, set, random_tag()));
      end
    end
    drain();
  endtask

  // back-to-back work in one bank, so writes wait behind reads
  task automatic bank_conflicts();
    line_t       lines[$];
    acb_sf_rec_t rec;
    for (int unsigned index = 0; index < 4; index++) begin
      lines.push_back(make_line(1, index % 2, random_tag()));
    end
    repeat (50) begin
      for (int unsigned index = 0; index < lines.size(); index++) begin
        case ($urandom_range(
            2, 0
        ))
          0: issue(SF_OP_ALLOC, lines[index]);
          1: issue(SF_OP_LOOKUP, lines[index]);
          default: begin
            if (model_rec.exists(lines[index]) && !freeing.exists(lines[index])) begin
              rec = ($urandom_range(3, 0) == 0) ? acb_sf_rec_t'('0) : random_rec();
              issue(SF_OP_UPDATE, lines[index], rec);
            end else begin
              issue(SF_OP_ALLOC, lines[index]);
            end
          end
        endcase
      end
    end
    drain();
  endtask

  initial begin
    int unsigned hot_bank [HOT_SETS];
    int unsigned hot_set  [HOT_SETS];
    line_t       old_lines[       $];

    done_o = 1'b0;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    next_id = '0;
    free_percent = 50;
    recent_line = '0;
    recent_check = 1'b0;
    vb_used = '0;
    req_valid = 1'b0;
    req_op = SF_OP_LOOKUP;
    req_addr = '0;
    req_rec = '0;
    req_id = '0;
    count_evict = 0;
    count_retry = 0;
    count_hit = 0;
    count_stall = 0;
    count_vb_free = 0;
    rst_n = 1'b0;

    // two hot sets share a bank and two share a set index
    hot_bank = '{0, 0, 1, 3, 2};
    hot_set = '{0, 1, 0, SETS - 1, SETS / 3};
    for (int unsigned index = 0; index < HOT_SETS; index++) begin
      for (int unsigned tag = 0; tag < HOT_TAGS; tag++) begin
        hot_lines.push_back(make_line(hot_bank[index], hot_set[index], random_tag()));
      end
    end

    reset_and_sweep();
    sweep_check();

    for (int unsigned gap = 0; gap < 5; gap++) begin
      serial_line(make_line(gap % BANKS, 3 % SETS, random_tag()), gap);
      drain();
    end
    for (int unsigned gap = 0; gap < 5; gap++) begin
      evict_set(gap % BANKS, (gap + 5) % SETS, gap);
    end
    retry_full();
    bank_conflicts();

    for (int unsigned count = 0; count < RANDOM_OPS; count++) begin
      free_percent = ((count / 1500) % 2 == 0) ? 60 : 3;
      random_op();
    end
    drain();

    // a second reset forgets every record
    foreach (model_rec[line]) begin
      old_lines.push_back(line);
    end
    reset_and_sweep();
    foreach (old_lines[index]) begin
      issue(SF_OP_LOOKUP, old_lines[index]);
    end
    drain();

    $display("%s: %0d hits, %0d evictions, %0d retries, %0d buffer frees, %0d stalls", NAME,
             count_hit, count_evict, count_retry, count_vb_free, count_stall);
    if (count_evict == 0 || count_retry == 0 || count_vb_free == 0 || count_stall == 0) begin
      fail("stream did not reach evictions, retries, buffer frees and stalls");
    end
    done_o = 1'b1;
  end

endmodule
