module tb_sf_bench
  import acb_pkg::*;
#(
    parameter int unsigned SF_ENTRIES = 1024,
    parameter int unsigned SF_WAYS = 4,
    parameter int unsigned RANDOM_OPS = 20000,
    parameter int unsigned PORTS = 2,
    parameter string NAME = "small"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned TRACKER = 0;
  localparam int unsigned ENGINE = 1;
  localparam int unsigned SETS = SF_ENTRIES / (SF_BANKS * SF_WAYS);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned BANKS = SF_BANKS_PER_SLICE;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SET_LSB = SLICE_W + BANK_W;
  localparam int unsigned VB_DEPTH = SF_VB_DEPTH;
  localparam int unsigned VB_W = $clog2(VB_DEPTH);
  localparam int unsigned TAG_W = LINE_ADDR_W - BANK_W - SET_W;
  localparam int unsigned WATCHDOG = SETS + 1000;
  localparam int unsigned LATENCY = 3;
  // a bank is busy for at most three cycles in a row and then free for three, and a request waits
  // for at most one older request of every other port
  localparam int unsigned WAIT_LIMIT = 2 + PORTS + 3 * ((PORTS - 1) / 3);
  localparam int unsigned HOT_SETS = 5;

`ifdef ACB_COVERAGE
  // allocation outcomes as the model sees them
  covergroup alloc_cg with function sample(int outcome);
    cp_outcome: coverpoint outcome {
      bins free_way = {0};
      bins eviction = {1};
      bins victim_buffer_full = {2};
    }
  endgroup

  alloc_cg alloc_cov = new();
`endif
  localparam int unsigned HOT_TAGS = SF_WAYS + 6;
  localparam int unsigned RATE_OPS = 4000;
  localparam int unsigned EVICT_SETS = (SETS < 16) ? SETS - 1 : 16;
  // tracker ids below PIN_IDS are reads that may pin a way, the others never pin
  localparam int unsigned PIN_IDS = 32;
  // reads in flight in the rate run, each in a set of its own
  localparam int unsigned RATE_READS = 8;
  // engine ids from here on are evictions, one per buffer entry, and the others stay below
  localparam int unsigned EVICT_ID_BASE = 512;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  typedef struct packed {
    acb_sf_op_e         op;
    line_t              addr;
    acb_sf_rec_t        rec;
    logic [SF_ID_W-1:0] id;
    int unsigned        cycle;
  } expect_t;

  typedef struct packed {
    acb_sf_op_e op;
    line_t      addr;
    logic       present;
    logic       buffered;
    logic       retry;
    logic       evicted;
    line_t      victim;
  } plru_event_t;

  // a node holds the child it points to, which keeps the model free of bit polarity
  typedef struct {
    int unsigned first_way[SF_WAYS];
    logic        leaf_valid[SF_WAYS];
    line_t       leaf_line[SF_WAYS];
    int          toward[SF_WAYS];
  } plru_tree_t;

  logic                                    rst_n;
  logic                                    sweep_done;
  logic        [   PORTS-1:0]              req_valid;
  logic        [   PORTS-1:0]              req_ready;
  acb_sf_op_e  [   PORTS-1:0]              req_op;
  line_t       [   PORTS-1:0]              req_addr;
  acb_sf_rec_t [   PORTS-1:0]              req_rec;
  logic        [   PORTS-1:0][SF_ID_W-1:0] req_id;
  logic        [   PORTS-1:0]              rsp_valid;
  logic        [   PORTS-1:0][SF_ID_W-1:0] rsp_id;
  logic        [   PORTS-1:0]              rsp_hit;
  logic        [   PORTS-1:0]              rsp_retry;
  acb_sf_rec_t [   PORTS-1:0]              rsp_rec;
  logic                                    evict_valid;
  line_t                                   evict_addr;
  acb_sf_rec_t                             evict_rec;
  logic        [    VB_W-1:0]              evict_vb_index;
  logic        [VB_DEPTH-1:0]              vb_busy;
  logic                                    evict_held;
  logic        [PEERS_MAX-1:0]             hold;

  acb_sf #(
      .SF_ENTRIES(SF_ENTRIES),
      .SF_WAYS   (SF_WAYS),
      .PORTS        (PORTS),
      .PIN_IDS      (PIN_IDS),
      .EVICT_ID_BASE(EVICT_ID_BASE)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .sweep_done_o    (sweep_done),
      .hold_i          (hold),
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
      .vb_busy_o       (vb_busy),
      .evict_held_o    (evict_held)
  );

  // model of every line with a record, where it is and how full each set is
  acb_sf_rec_t                model_rec       [line_t];
  int                         model_vb        [line_t];
  int unsigned                set_fill        [int unsigned];
  logic        [VB_DEPTH-1:0] vb_used;
  logic        [VB_DEPTH-1:0] vb_held;
  int unsigned                freeing         [line_t];
  int unsigned                updating        [line_t];
  expect_t                    expected        [ PORTS]       [$];
  line_t                      hot_lines       [     $];

  int unsigned                cycle;
  int unsigned                last_progress;
  int unsigned                errors;
  logic        [ SF_ID_W-1:0] next_id         [ PORTS];
  int unsigned                free_percent;
  line_t                      recent_line;
  logic                       recent_check;

  // arbitration as the ports see it
  int unsigned                since           [ PORTS];
  logic        [   PORTS-1:0] waiting;
  int unsigned                accept_cycle    [ PORTS];
  int unsigned                max_wait;
  line_t                      last_line       [ PORTS];

  int unsigned                count_evict;
  int unsigned                count_retry;
  int unsigned                count_hit;
  int unsigned                count_stall;
  int unsigned                count_vb_free;
  int unsigned                count_vb_kept;
  int unsigned                count_held_evict;
  int unsigned                count_share_full;
  int unsigned                count_parallel;
  int unsigned                count_collision;
  int unsigned                count_cross_set;
  int unsigned                count_accept;
  int unsigned                count_port      [ PORTS];

  // pins of the reads, by line and by id, and the reads that are open
  int unsigned                pin_id_of       [line_t];
  line_t                      pin_line        [int unsigned];
  int unsigned                set_pins        [int unsigned];
  int unsigned                free_reads      [     $];
  int unsigned                open_reads      [     $];
  line_t                      read_line       [int unsigned];
  int unsigned                read_answered   [int unsigned];
  int unsigned                count_pin;
  int unsigned                count_blind;
  logic                       open_line       [line_t];
  int unsigned                count_last_unpinned;
  int unsigned                count_held_no_pin;
  int unsigned                count_read_done;

  // RAM cycles of the banks, from the enables the banks drive
  logic        [   BANKS-1:0] bank_ram_busy;
  logic                       bank_counting;
  int unsigned                bank_cycles;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_probe
    assign bank_ram_busy[bank] = (u_dut.gen_bank[bank].u_bank.way_en != '0)
                                 || u_dut.gen_bank[bank].u_bank.plru_en;
  end

  always @(posedge clk_i) begin
    if (bank_counting) begin
      bank_cycles += $countones(bank_ram_busy);
    end
  end

  // victim order of one watched set
  logic                       plru_watch;
  int unsigned                plru_key;
  plru_event_t                plru_events     [     $];

  assign errors_o = errors;

  task automatic fail(input string message);
    $error("%s cycle %0d: %s", NAME, cycle, message);
    errors++;
  endtask

  // helpers take whole lines and records and use parts of them
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned set_key(line_t addr);
    return 32'({addr[SET_LSB+:SET_W], addr[SLICE_W+:BANK_W]});
  endfunction

  function automatic int unsigned bank_of(line_t addr);
    return 32'(addr[SLICE_W+:BANK_W]);
  endfunction

  function automatic line_t make_line(int unsigned bank, int unsigned set, logic [TAG_W-1:0] tag);
    line_t addr;
    addr = {tag[TAG_W-1:SLICE_W], SET_W'(set), BANK_W'(bank), tag[SLICE_W-1:0]};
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

  function automatic acb_sf_rec_t held_rec();
    acb_sf_rec_t rec;
    rec = random_rec();
    rec.present[0] = 1'b1;
    return rec;
  endfunction

  function automatic logic rec_empty(acb_sf_rec_t rec);
    return rec.present == '0 && rec.bridge_state == ST_I;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic int unsigned vb_count();
    return $countones(vb_used);
  endfunction

  function automatic void count_down(ref int unsigned counts[line_t], input line_t addr);
    if (counts.exists(addr)) begin
      counts[addr]--;
      if (counts[addr] == 0) begin
        counts.delete(addr);
      end
    end
  endfunction

  function automatic void count_up(ref int unsigned counts[line_t], input line_t addr);
    if (counts.exists(addr)) begin
      counts[addr]++;
    end else begin
      counts[addr] = 1;
    end
  endfunction

  function automatic logic lists_held(acb_sf_rec_t rec);
    return (rec.present & hold) != '0;
  endfunction

  function automatic int unsigned pins_of(int unsigned key);
    return set_pins.exists(key) ? set_pins[key] : 0;
  endfunction

  function automatic void pin(line_t addr, int unsigned id);
    pin_id_of[addr] = id;
    pin_line[id] = addr;
    set_pins[set_key(addr)] = pins_of(set_key(addr)) + 1;
    count_pin++;
  endfunction

  function automatic void unpin(int unsigned id);
    line_t addr;
    addr = pin_line[id];
    pin_id_of.delete(addr);
    pin_line.delete(id);
    set_pins[set_key(addr)]--;
  endfunction

  // a line of the set, in an unpinned way, whose record lists no held peer
  function automatic logic unheld_way(int unsigned key, output line_t found);
    foreach (model_rec[line]) begin
      if (set_key(line) == key && model_vb[line] < 0 && !lists_held(model_rec[line])
          && !pin_id_of.exists(line)) begin
        found = line;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_remove(line_t addr);
    if (pin_id_of.exists(addr)) begin
      $error("%s: model removes pinned line %h", NAME, addr);
      errors++;
    end
    if (model_vb[addr] >= 0) begin
      vb_used[model_vb[addr]] = 1'b0;
      vb_held[model_vb[addr]] = 1'b0;
    end else begin
      set_fill[set_key(addr)]--;
    end
    model_rec.delete(addr);
    model_vb.delete(addr);
  endfunction

  // one response of one port, applied in acceptance order
  task automatic check_response(input int unsigned port);
    expect_t     item;
    acb_sf_rec_t empty;
    line_t       victim;
    line_t       spared;
    logic        held;
    int unsigned key;
    plru_event_t event_seen;
    logic        reading;
    logic        pin_expected;

    empty = '0;
    if (rsp_valid[port] !== 1'b1) begin
      return;
    end
    last_progress = cycle;
    if (expected[port].size() == 0) begin
      fail($sformatf("port %0d: response with nothing outstanding", port));
      return;
    end
    item = expected[port].pop_front();
    key  = set_key(item.addr);
    reading = (port == TRACKER) && (32'(item.id) < PIN_IDS);
    pin_expected = 1'b0;
    if (!set_fill.exists(key)) begin
      set_fill[key] = 0;
    end
    event_seen = '{
        op: item.op,
        addr: item.addr,
        present: model_rec.exists(item.addr),
        buffered: model_vb.exists(item.addr) && model_vb[item.addr] >= 0,
        retry: rsp_retry[port] === 1'b1,
        evicted: port == TRACKER && evict_valid === 1'b1,
        victim: evict_addr
    };
    if (plru_watch && key == plru_key) begin
      plru_events.push_back(event_seen);
    end
    if (rsp_id[port] !== item.id) begin
      fail($sformatf("port %0d: response id %0d, expected %0d", port, rsp_id[port], item.id));
    end
    if (cycle != item.cycle + LATENCY) begin
      fail($sformatf("port %0d: response after %0d cycles", port, cycle - item.cycle));
    end
    if (item.op != SF_OP_ALLOC &&
        (rsp_retry[port] !== 1'b0 || (port == TRACKER && evict_valid !== 1'b0))) begin
      fail($sformatf("%s %h: retry or eviction", item.op.name(), item.addr));
    end

    case (item.op)
      SF_OP_LOOKUP: begin
        if (model_rec.exists(item.addr)) begin
          count_hit++;
          if (rsp_hit[port] !== 1'b1 || rsp_rec[port] !== model_rec[item.addr]) begin
            fail($sformatf(
                 "lookup %h: hit %b rec %h, expected rec %h",
                 item.addr,
                 rsp_hit[port],
                 rsp_rec[port],
                 model_rec[item.addr]
                 ));
          end
        end else if (rsp_hit[port] !== 1'b0) begin
          fail($sformatf("lookup %h: hit on a line without a record", item.addr));
        end
      end

      // A read pins its way unless the line is buffered or pinned, its record lists a held peer,
      // or the way would be the last unpinned one of the set.
      SF_OP_ALLOC: begin
        if (model_rec.exists(item.addr)) begin
          count_hit++;
          pin_expected = reading && model_vb[item.addr] < 0 && !pin_id_of.exists(item.addr)
                         && !lists_held(model_rec[item.addr]) && pins_of(key) + 1 < SF_WAYS;
          if (reading && model_vb[item.addr] < 0 && lists_held(model_rec[item.addr])) begin
            count_held_no_pin++;
          end
          if (rsp_hit[port] !== 1'b1 || rsp_retry[port] !== 1'b0 || evict_valid !== 1'b0 ||
              rsp_rec[port] !== model_rec[item.addr]) begin
            fail($sformatf(
                 "alloc %h: hit %b retry %b evict %b rec %h, expected hit rec %h",
                 item.addr,
                 rsp_hit[port],
                 rsp_retry[port],
                 evict_valid,
                 rsp_rec[port],
                 model_rec[item.addr]
                 ));
          end
        end else if (set_fill[key] < SF_WAYS) begin
          if (rsp_hit[port] !== 1'b0 || rsp_retry[port] !== 1'b0 || evict_valid !== 1'b0 ||
              rsp_rec[port] !== empty) begin
            fail($sformatf(
                 "alloc %h into a set with a free way: hit %b retry %b evict %b rec %h",
                 item.addr,
                 rsp_hit[port],
                 rsp_retry[port],
                 evict_valid,
                 rsp_rec[port]
                 ));
          end
          model_rec[item.addr] = empty;
          model_vb[item.addr]  = -1;
          set_fill[key]++;
          pin_expected = reading && pins_of(key) + 1 < SF_WAYS;
`ifdef ACB_COVERAGE
          alloc_cov.sample(0);
`endif
        end else if (vb_count() == VB_DEPTH) begin
          count_retry++;
`ifdef ACB_COVERAGE
          alloc_cov.sample(2);
`endif
          if (rsp_retry[port] !== 1'b1 || rsp_hit[port] !== 1'b0 || evict_valid !== 1'b0) begin
            fail($sformatf(
                 "alloc %h with the victim buffer full: hit %b retry %b evict %b",
                 item.addr,
                 rsp_hit[port],
                 rsp_retry[port],
                 evict_valid
                 ));
          end
        end else begin
          count_evict++;
`ifdef ACB_COVERAGE
          alloc_cov.sample(1);
`endif
          victim = evict_addr;
          if (rsp_hit[port] !== 1'b0 || rsp_retry[port] !== 1'b0 || evict_valid !== 1'b1 ||
              rsp_rec[port] !== empty) begin
            fail($sformatf(
                 "alloc %h into a full set: hit %b retry %b evict %b rec %h",
                 item.addr,
                 rsp_hit[port],
                 rsp_retry[port],
                 evict_valid,
                 rsp_rec[port]
                 ));
          end else if (!model_rec.exists(victim) || model_vb[victim] >= 0) begin
            fail($sformatf("alloc %h evicted %h, which has no record in a way", item.addr, victim));
          end else if (set_key(victim) != key) begin
            fail($sformatf("alloc %h evicted %h from another set", item.addr, victim));
          end else if (pin_id_of.exists(victim)) begin
            fail($sformatf("alloc %h evicted %h, pinned by read %0d", item.addr, victim,
                           pin_id_of[victim]));
          end else if (evict_rec !== model_rec[victim]) begin
            fail($sformatf(
                 "eviction of %h carries %h, expected %h", victim, evict_rec, model_rec[victim]));
          end else if (recent_check && victim == recent_line) begin
            fail($sformatf("alloc %h evicted %h, the line used last", item.addr, victim));
          end else if (vb_used[evict_vb_index]) begin
            fail($sformatf("eviction of %h into busy entry %0d", victim, evict_vb_index));
          end else if (lists_held(model_rec[victim]) && unheld_way(key, spared)) begin
            fail($sformatf("alloc %h evicted %h, which lists a held peer, while %h lists none",
                           item.addr, victim, spared));
          end else begin
            held = lists_held(model_rec[victim]) && $countones(vb_held) < SF_VB_HELD;
            if (evict_held !== held) begin
              fail($sformatf("eviction of %h: held %b, expected %b with %0d held records buffered",
                             victim, evict_held, held, $countones(vb_held)));
            end
            if (held) begin
              count_held_evict++;
            end else if (lists_held(model_rec[victim])) begin
              count_share_full++;
            end
            model_vb[victim] = int'(evict_vb_index);
            vb_used[evict_vb_index] = 1'b1;
            vb_held[evict_vb_index] = held;
            model_rec[item.addr] = empty;
            model_vb[item.addr] = -1;
            pin_expected = reading && pins_of(key) + 1 < SF_WAYS;
          end
        end
        if (reading && model_rec.exists(item.addr) && model_vb[item.addr] < 0 && !pin_expected
            && pins_of(key) + 1 == SF_WAYS) begin
          count_last_unpinned++;
        end
        if (pin_expected) begin
          pin(item.addr, item.id);
        end
        if (reading && rsp_retry[port] === 1'b1) begin
          free_reads.push_back(item.id);
        end else if (reading) begin
          open_reads.push_back(item.id);
          read_line[item.id] = item.addr;
          read_answered[item.id] = cycle;
        end
      end

      // a read's update of its pinned way is written without a read and answers its own record
      SF_OP_UPDATE: begin
        if (reading && pin_line.exists(item.id)) begin
          count_blind++;
          if (pin_line[item.id] != item.addr) begin
            fail($sformatf("read %0d updates %h but pinned %h", item.id, item.addr,
                           pin_line[item.id]));
          end
          if (rsp_hit[port] !== 1'b1 || rsp_rec[port] !== item.rec) begin
            fail($sformatf("pinned update %h: hit %b rec %h, expected its own rec %h", item.addr,
                           rsp_hit[port], rsp_rec[port], item.rec));
          end
          unpin(item.id);
          if (rec_empty(item.rec) && model_vb[item.addr] < 0) begin
            model_remove(item.addr);
          end else begin
            model_rec[item.addr] = item.rec;
          end
        end else if (!model_rec.exists(item.addr)) begin
          fail($sformatf("update %h issued for a line without a record", item.addr));
        end else begin
          if (rsp_hit[port] !== 1'b1 || rsp_rec[port] !== model_rec[item.addr]) begin
            fail($sformatf(
                 "update %h: hit %b rec %h, expected rec %h",
                 item.addr,
                 rsp_hit[port],
                 rsp_rec[port],
                 model_rec[item.addr]
                 ));
          end
          if (rec_empty(item.rec) && model_vb[item.addr] < 0 && !pin_id_of.exists(item.addr)) begin
            model_remove(item.addr);
          end else begin
            if (rec_empty(item.rec) && model_vb[item.addr] >= 0) begin
              count_vb_kept++;
            end
            model_rec[item.addr] = item.rec;
          end
        end
        if (reading) begin
          count_read_done++;
          free_reads.push_back(item.id);
        end
        if (rec_empty(item.rec)) begin
          count_down(freeing, item.addr);
        end else begin
          count_down(updating, item.addr);
        end
      end

      SF_OP_VB_FREE: begin
        if (!model_rec.exists(item.addr) || model_vb[item.addr] < 0) begin
          fail($sformatf("buffer free %h issued for a line outside the buffer", item.addr));
        end else begin
          count_vb_free++;
          if (rsp_hit[port] !== 1'b1 || rsp_rec[port] !== model_rec[item.addr]) begin
            fail($sformatf(
                 "buffer free %h: hit %b rec %h, expected rec %h",
                 item.addr,
                 rsp_hit[port],
                 rsp_rec[port],
                 model_rec[item.addr]
                 ));
          end
          model_remove(item.addr);
        end
        count_down(freeing, item.addr);
      end

      default: fail("unknown operation in the expected queue");
    endcase
  endtask

  // responses at every falling edge, the tracker port first since only it inserts victims
  always @(negedge clk_i) begin
    cycle++;
    if (rst_n === 1'b1) begin
      if (vb_busy !== vb_used) begin
        fail($sformatf("vb_busy %b, model %b", vb_busy, vb_used));
      end
      if (evict_valid === 1'b1 && rsp_valid[TRACKER] !== 1'b1) begin
        fail("eviction without a response");
      end
      if (evict_held === 1'b1 && evict_valid !== 1'b1) begin
        fail("held eviction without an eviction");
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        check_response(port);
      end
    end
    if (!done_o && cycle - last_progress > WATCHDOG) begin
      $fatal(1, "%s: watchdog, no progress for %0d cycles", NAME, WATCHDOG);
    end
  end

  // Requests change one time unit after the falling edge and are sampled one unit later. Of the
  // requests to one bank the oldest goes first, and of those that arrived together the one on the
  // highest port, which is the engine's in the slice.
  always @(negedge clk_i) begin
    int unsigned oldest;
    logic        found;
    #2;
    if (rst_n === 1'b1 && sweep_done === 1'b1) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (req_valid[port] && !waiting[port]) begin
          since[port] = cycle;
        end
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        found  = 1'b0;
        oldest = 0;
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (req_valid[port] && bank_of(req_addr[port]) == bank) begin
            if (found && (req_ready[port] || req_ready[oldest])) begin
              count_collision++;
            end
            if (!found || since[port] <= since[oldest]) begin
              oldest = port;
            end
            found = 1'b1;
          end
        end
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (found && port != oldest && req_valid[port] && req_ready[port] && bank_of(
                  req_addr[port]
              ) == bank) begin
            fail($sformatf("port %0d went ahead of port %0d in bank %0d", port, oldest, bank));
          end
        end
      end
      if ($countones(req_valid & req_ready) > 1) begin
        count_parallel++;
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        waiting[port] = req_valid[port] && !req_ready[port];
        if (waiting[port]) begin
          count_stall++;
          if (cycle - since[port] + 1 > max_wait) begin
            max_wait = cycle - since[port] + 1;
          end
          if (cycle - since[port] + 1 > WAIT_LIMIT) begin
            fail($sformatf("port %0d waited %0d cycles", port, cycle - since[port] + 1));
          end
        end
      end
    end else begin
      waiting = '0;
      if (req_ready !== '0 && rst_n === 1'b1) begin
        fail("ready during the sweep");
      end
    end
  end

  // every driver step ends one time unit after a falling edge
  task automatic next_cycle();
    @(negedge clk_i);
    #1;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) next_cycle();
  endtask

  // present one request and hold it until it is taken
  task automatic issue(input int unsigned port, input acb_sf_op_e op, input line_t addr,
                       input acb_sf_rec_t rec = '0, input int read_id = -1);
    expect_t            item;
    logic [SF_ID_W-1:0] id;
    id = (read_id >= 0) ? SF_ID_W'(read_id) : next_id[port];
    if (op == SF_OP_VB_FREE || (op == SF_OP_UPDATE && rec_empty(rec))) begin
      count_up(freeing, addr);
    end else if (op == SF_OP_UPDATE) begin
      count_up(updating, addr);
    end
    req_valid[port] = 1'b1;
    req_op[port]    = op;
    req_addr[port]  = addr;
    req_rec[port]   = rec;
    req_id[port]    = id;
    #1;
    while (req_ready[port] !== 1'b1) begin
      next_cycle();
      #1;
    end
    item = '{op: op, addr: addr, rec: rec, id: id, cycle: cycle};
    expected[port].push_back(item);
    if (read_id < 0) begin
      next_id[port]++;
      if (port == TRACKER && next_id[port] == '0) begin
        next_id[port] = SF_ID_W'(PIN_IDS);
      end
      if (port != TRACKER && next_id[port] == SF_ID_W'(EVICT_ID_BASE)) begin
        next_id[port] = '0;
      end
    end
    last_progress = cycle;
    accept_cycle[port] = cycle;
    count_accept++;
    count_port[port]++;
    for (int unsigned other = 0; other < PORTS; other++) begin
      if (other != port && accept_cycle[other] + LATENCY > cycle && set_key(
              last_line[other]
          ) == set_key(
              addr
          )) begin
        count_cross_set++;
      end
    end
    last_line[port] = addr;
    next_cycle();
    req_valid[port] = 1'b0;
  endtask

  function automatic int unsigned outstanding();
    int unsigned total;
    total = 0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      total += expected[port].size();
    end
    return total;
  endfunction

  task automatic drain();
    while (outstanding() != 0) begin
      next_cycle();
    end
    next_cycle();
  endtask

  // A read allocates under a free read id, and ends with its update once the allocation is
  // answered. As in the slice, a line has one read at a time, and no other update reaches it.
  task automatic open_read(input line_t addr, output int unsigned id);
    if (open_line.exists(addr)) begin
      fail($sformatf("second read of %h", addr));
    end
    open_line[addr] = 1'b1;
    id = free_reads.pop_front();
    issue(TRACKER, SF_OP_ALLOC, addr, '0, int'(id));
  endtask

  // an eviction's lookup and free carry the id of its buffer entry, and no other port frees it
  task automatic evict_line(input int unsigned port, input line_t addr, input logic look);
    int id;
    id = int'(EVICT_ID_BASE) + model_vb[addr];
    count_up(freeing, addr);
    if (look) begin
      issue(port, SF_OP_LOOKUP, addr, '0, id);
    end
    count_down(freeing, addr);
    issue(port, SF_OP_VB_FREE, addr, '0, id);
  endtask

  // A read without a pin may find its line gone, and then sends nothing. Its record is emptied
  // only when no other update of the line is queued. As in the home tracker, the update comes in
  // a cycle after the answer to the allocation.
  task automatic close_read(input int unsigned index, input acb_sf_rec_t rec);
    int unsigned id;
    line_t       addr;
    id = open_reads[index];
    if (read_answered[id] == cycle) begin
      next_cycle();
    end
    open_reads.delete(index);
    addr = read_line[id];
    if (!pin_line.exists(id) && (!model_rec.exists(addr) || freeing.exists(addr))) begin
      free_reads.push_back(id);
      open_line.delete(addr);
      return;
    end
    if (rec_empty(rec) && (updating.exists(addr) || freeing.exists(addr))) begin
      rec = held_rec();
    end
    issue(TRACKER, SF_OP_UPDATE, addr, rec, int'(id));
    open_line.delete(addr);
  endtask

  task automatic close_reads();
    drain();
    while (open_reads.size() != 0) begin
      close_read(0, held_rec());
    end
    drain();
  endtask

  task automatic reset_and_sweep();
    int unsigned waited;
    next_cycle();
    rst_n = 1'b0;
    req_valid = '0;
    idle(3);
    if (sweep_done !== 1'b0 || req_ready !== '0 || vb_busy !== '0 || rsp_valid !== '0) begin
      fail("outputs not idle in reset");
    end
    rst_n = 1'b1;
    model_rec.delete();
    model_vb.delete();
    set_fill.delete();
    freeing.delete();
    updating.delete();
    for (int unsigned port = 0; port < PORTS; port++) begin
      expected[port].delete();
    end
    vb_used = '0;
    vb_held = '0;
    pin_id_of.delete();
    pin_line.delete();
    set_pins.delete();
    open_reads.delete();
    read_line.delete();
    open_line.delete();
    free_reads.delete();
    for (int unsigned id = 0; id < PIN_IDS; id++) begin
      free_reads.push_back(id);
    end
    waited = 0;
    last_progress = cycle;
    while (sweep_done !== 1'b1) begin
      next_cycle();
      waited++;
    end
    if (waited < SETS || waited > SETS + 4) begin
      fail($sformatf("sweep took %0d cycles for %0d sets", waited, SETS));
    end
  endtask

  // lines with a record that no queued operation removes, in a way or in the buffer, and in a way
  // only when no read is open on it
  task automatic pick_present(output line_t addr, output logic found, input logic in_vb,
                              input logic to_remove = 1'b0);
    line_t candidates[$];
    foreach (model_rec[line]) begin
      if (!freeing.exists(line) && (!to_remove || !updating.exists(line))
          && ((model_vb[line] >= 0) == in_vb) && (in_vb || !open_line.exists(line))) begin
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

  // same line, with a chosen gap between operations, the two ports taking turns
  task automatic serial_line(input line_t addr, input int unsigned gap);
    acb_sf_rec_t rec;
    rec = random_rec();
    rec.present = 3'b101;
    issue(TRACKER, SF_OP_ALLOC, addr);
    idle(gap);
    issue(ENGINE, SF_OP_LOOKUP, addr);
    idle(gap);
    issue(TRACKER, SF_OP_UPDATE, addr, rec);
    idle(gap);
    issue(ENGINE, SF_OP_LOOKUP, addr);
    idle(gap);
    issue(TRACKER, SF_OP_ALLOC, addr);
    idle(gap);
    issue(ENGINE, SF_OP_UPDATE, addr, '0);
    idle(gap);
    issue(TRACKER, SF_OP_LOOKUP, addr);
    idle(gap);
    issue(TRACKER, SF_OP_ALLOC, addr);
    idle(gap);
    issue(ENGINE, SF_OP_UPDATE, addr, random_rec());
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
      issue(TRACKER, SF_OP_ALLOC, lines[way]);
      rec = random_rec();
      rec.present[0] = 1'b1;
      issue(TRACKER, SF_OP_UPDATE, lines[way], rec);
    end
    recent_line  = lines[$urandom_range(SF_WAYS-1, 0)];
    recent_check = 1'b1;
    issue(ENGINE, SF_OP_LOOKUP, recent_line);
    idle(gap);
    issue(TRACKER, SF_OP_ALLOC, lines[SF_WAYS]);
    idle(gap);
    foreach (lines[index]) begin
      issue(index % PORTS, SF_OP_LOOKUP, lines[index]);
    end
    drain();
    recent_check = 1'b0;
    pick_present(addr, found, 1'b1, 1'b1);
    if (!found) begin
      fail("no line in the victim buffer after an eviction");
      return;
    end

    // an emptied buffered record stays until its free
    rec = random_rec();
    rec.present[1] = 1'b1;
    issue(TRACKER, SF_OP_UPDATE, addr, rec);
    idle(gap);
    issue(ENGINE, SF_OP_LOOKUP, addr);
    issue(TRACKER, SF_OP_ALLOC, addr);
    issue(TRACKER, SF_OP_UPDATE, addr, '0);
    idle(gap);
    issue(ENGINE, SF_OP_LOOKUP, addr);
    drain();
    if (!model_rec.exists(addr) || vb_used[model_vb[addr]] !== 1'b1) begin
      fail($sformatf("empty update of %h freed its buffer entry", addr));
    end
    issue(ENGINE, SF_OP_VB_FREE, addr);
    idle(gap);
    issue(TRACKER, SF_OP_LOOKUP, addr);
    issue(ENGINE, SF_OP_LOOKUP, addr);
    drain();
  endtask

  // fill a set with records of which only those at the unheld positions list no held peer
  task automatic fill_held_set(input int unsigned round, input int unsigned unheld,
                               output line_t lines[$]);
    acb_sf_rec_t rec;
    lines.delete();
    for (int unsigned way = 0; way < SF_WAYS + 1; way++) begin
      lines.push_back(make_line(round % BANKS, (round / BANKS + 1) % SETS, random_tag()));
    end
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      issue(TRACKER, SF_OP_ALLOC, lines[way]);
      rec = random_rec();
      rec.present[0] = 1'b1;
      rec.present[1] = (way != unheld);
      issue(TRACKER, SF_OP_UPDATE, lines[way], rec);
    end
    issue(ENGINE, SF_OP_LOOKUP, lines[$urandom_range(SF_WAYS-1, 0)]);
  endtask

  // With peer 1 held, a full set gives up its one record without peer 1 wherever it sits. Sets
  // where every record lists peer 1 then fill the held share of the buffer and go past it, and a
  // freed share is taken again.
  task automatic held_victims();
    line_t lines[$];
    int unsigned round;

    drain();
    hold = PEERS_MAX'(2);
    round = 0;
    for (int unsigned pass = 0; pass < 2 * SF_WAYS; pass++) begin
      fill_held_set(round, pass % SF_WAYS, lines);
      issue(TRACKER, SF_OP_ALLOC, lines[SF_WAYS]);
      drain();
      if (!model_vb.exists(lines[pass % SF_WAYS]) || model_vb[lines[pass % SF_WAYS]] < 0) begin
        fail($sformatf("held peer: the only record without it (way %0d) stayed", pass % SF_WAYS));
      end else begin
        issue(ENGINE, SF_OP_VB_FREE, lines[pass % SF_WAYS]);
      end
      round++;
    end

    for (int unsigned pass = 0; pass < SF_VB_HELD + 2; pass++) begin
      fill_held_set(round, SF_WAYS, lines);
      issue(TRACKER, SF_OP_ALLOC, lines[SF_WAYS]);
      round++;
    end
    drain();
    if ($countones(vb_held) != SF_VB_HELD || count_share_full != 2) begin
      fail($sformatf("held share: %0d held records buffered, %0d held victims past the share",
                     $countones(vb_held), count_share_full));
    end
    free_victim_buffer();
    fill_held_set(round, SF_WAYS, lines);
    issue(TRACKER, SF_OP_ALLOC, lines[SF_WAYS]);
    drain();
    if ($countones(vb_held) != 1) begin
      fail("held share not taken again after the buffer was freed");
    end
    free_victim_buffer();
    hold = '0;
  endtask

  task automatic free_victim_buffer();
    line_t addr;
    logic  found;
    drain();
    found = 1'b1;
    while (found) begin
      pick_present(addr, found, 1'b1, 1'b1);
      if (found) begin
        issue(ENGINE, SF_OP_VB_FREE, addr);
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
    bank = BANKS - 1;
    set  = SETS / 2;
    for (int unsigned index = 0; index < SF_WAYS + VB_DEPTH; index++) begin
      lines.push_back(make_line(bank, set, random_tag()));
      issue(TRACKER, SF_OP_ALLOC, lines[index]);
    end
    drain();
    if (vb_busy !== '1) begin
      fail($sformatf("victim buffer %b not full", vb_busy));
    end
    extra = make_line(bank, set, random_tag());
    issue(TRACKER, SF_OP_ALLOC, extra);
    issue(ENGINE, SF_OP_LOOKUP, extra);
    foreach (lines[index]) begin
      issue(index % PORTS, SF_OP_LOOKUP, lines[index]);
    end
    issue(TRACKER, SF_OP_ALLOC, extra);
    drain();
    if (model_rec.exists(extra)) begin
      fail("allocation with a full victim buffer took a way");
    end
    pick_present(addr, found, 1'b1, 1'b1);
    if (!found) begin
      fail("full victim buffer without a line in the model");
      return;
    end

    // a free and an allocation of the same bank presented together, then the allocation again
    fork
      issue(ENGINE, SF_OP_VB_FREE, addr);
      issue(TRACKER, SF_OP_ALLOC, extra);
    join
    issue(TRACKER, SF_OP_ALLOC, extra);
    issue(ENGINE, SF_OP_LOOKUP, extra);
    drain();
    if (!model_rec.exists(extra)) begin
      fail("allocation after freeing an entry did not take a way");
    end
    free_victim_buffer();
  endtask

  // every set of every bank misses after the sweep, two banks at a time
  task automatic sweep_check();
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned bank = 0; bank < BANKS; bank += PORTS) begin
        fork
          issue(TRACKER, SF_OP_LOOKUP, make_line(bank, set, random_tag()));
          issue(ENGINE, SF_OP_LOOKUP, make_line(bank + 1, set, random_tag()));
        join
      end
    end
    drain();
  endtask

  // different banks are taken in the same cycle on an idle unit
  task automatic parallel_banks();
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      drain();
      fork
        issue(TRACKER, SF_OP_LOOKUP, make_line(bank, 7 % SETS, random_tag()));
        issue(ENGINE, SF_OP_LOOKUP, make_line((bank + 1) % BANKS, 7 % SETS, random_tag()));
      join
      if (accept_cycle[TRACKER] != accept_cycle[ENGINE]) begin
        fail($sformatf(
             "banks %0d and %0d taken %0d cycles apart",
             bank,
             (bank + 1) % BANKS,
             accept_cycle[ENGINE] - accept_cycle[TRACKER]
             ));
      end
    end
    drain();
  endtask

  // both ports on one bank, where the engine goes first on a tie and the waiting tracker request
  // then goes ahead of the engine's next one
  task automatic collisions();
    line_t       lines       [4];
    int unsigned first_cycle;
    for (int unsigned index = 0; index < 4; index++) begin
      lines[index] = make_line(BANKS - 1, 11 % SETS, random_tag());
    end
    drain();
    fork
      begin
        issue(TRACKER, SF_OP_LOOKUP, lines[0]);
      end
      begin
        issue(ENGINE, SF_OP_LOOKUP, lines[1]);
        first_cycle = accept_cycle[ENGINE];
        issue(ENGINE, SF_OP_LOOKUP, lines[2]);
      end
    join
    if (accept_cycle[TRACKER] != first_cycle + 1 || accept_cycle[ENGINE] != first_cycle + 2) begin
      fail($sformatf(
           "collision order: engine at %0d, tracker at %0d, engine again at %0d",
           first_cycle,
           accept_cycle[TRACKER],
           accept_cycle[ENGINE]
           ));
    end

    // a long run of writes to one bank from both ports
    repeat (40) begin
      fork
        issue(TRACKER, SF_OP_ALLOC, lines[$urandom_range(3, 0)]);
        begin
          line_t addr;
          logic  found;
          pick_present(addr, found, 1'b0);
          if (found && bank_of(addr) == BANKS - 1) begin
            issue(ENGINE, SF_OP_UPDATE, addr, held_rec());
          end else begin
            issue(ENGINE, SF_OP_LOOKUP, lines[$urandom_range(3, 0)]);
          end
        end
      join
    end
    drain();
  endtask

  // two ports on one set within the pipeline depth, so each forwards the other's result
  task automatic cross_forwarding(input int unsigned gap);
    line_t       lines[3];
    acb_sf_rec_t rec;
    for (int unsigned index = 0; index < 3; index++) begin
      lines[index] = make_line(1, 9 % SETS, random_tag());
    end
    rec = random_rec();
    rec.present[2] = 1'b1;
    issue(TRACKER, SF_OP_ALLOC, lines[0]);
    idle(gap);
    issue(ENGINE, SF_OP_UPDATE, lines[0], rec);
    idle(gap);
    issue(TRACKER, SF_OP_ALLOC, lines[1]);
    idle(gap);
    issue(ENGINE, SF_OP_LOOKUP, lines[0]);
    idle(gap);
    issue(TRACKER, SF_OP_LOOKUP, lines[1]);
    fork
      issue(TRACKER, SF_OP_ALLOC, lines[2]);
      issue(ENGINE, SF_OP_UPDATE, lines[1], held_rec());
    join
    fork
      issue(TRACKER, SF_OP_UPDATE, lines[2], rec);
      issue(ENGINE, SF_OP_UPDATE, lines[0], '0);
    join
    issue(ENGINE, SF_OP_LOOKUP, lines[2]);
    issue(TRACKER, SF_OP_LOOKUP, lines[0]);
    drain();
    fork
      issue(TRACKER, SF_OP_UPDATE, lines[1], '0);
      issue(ENGINE, SF_OP_UPDATE, lines[2], '0);
    join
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
          0: issue(TRACKER, SF_OP_ALLOC, lines[index]);
          1: issue(index % PORTS, SF_OP_LOOKUP, lines[index]);
          default: begin
            if (model_rec.exists(
                    lines[index]
                ) && !freeing.exists(
                    lines[index]
                ) && !updating.exists(
                    lines[index]
                ) && model_vb[lines[index]] < 0) begin
              rec = ($urandom_range(3, 0) == 0) ? acb_sf_rec_t'('0) : random_rec();
              issue(index % PORTS, SF_OP_UPDATE, lines[index], rec);
            end else begin
              issue(TRACKER, SF_OP_ALLOC, lines[index]);
            end
          end
        endcase
      end
    end
    drain();
  endtask

  // textbook tree pseudo-LRU, nodes in heap order from 1 and the ways as leaves in index order
  function automatic plru_tree_t tree_touch(plru_tree_t tree, int unsigned way);
    int unsigned node;
    node = SF_WAYS + way;
    while (node > 1) begin
      tree.toward[node/2] = (node % 2 == 0) ? 1 : 0;
      node = node / 2;
    end
    return tree;
  endfunction

  function automatic int tree_victim(plru_tree_t tree);
    int unsigned node;
    node = 1;
    while (node < SF_WAYS) begin
      if (tree.toward[node] < 0) begin
        return -1;
      end
      node = 2 * node + int'(tree.toward[node]);
    end
    return int'(node - SF_WAYS);
  endfunction

  function automatic int tree_find(plru_tree_t tree, line_t addr);
    for (int way = 0; way < int'(SF_WAYS); way++) begin
      if (tree.leaf_valid[way] && tree.leaf_line[way] == addr) begin
        return way;
      end
    end
    return -1;
  endfunction

  // every order in which the first lines may take the invalid ways
  task automatic tree_candidates(output plru_tree_t trees[$]);
    plru_tree_t                tree;
    int unsigned               code;
    logic        [SF_WAYS-1:0] used;
    logic                      distinct;
    trees.delete();
    for (int unsigned index = 0; index < SF_WAYS ** SF_WAYS; index++) begin
      code     = index;
      used     = '0;
      distinct = 1'b1;
      for (int unsigned slot = 0; slot < SF_WAYS; slot++) begin
        tree.first_way[slot]  = code % SF_WAYS;
        distinct              = distinct && !used[code%SF_WAYS];
        used[code%SF_WAYS]    = 1'b1;
        code                  = code / SF_WAYS;
        tree.leaf_valid[slot] = 1'b0;
        tree.leaf_line[slot]  = '0;
        tree.toward[slot]     = -1;
      end
      if (distinct) begin
        trees.push_back(tree);
      end
    end
  endtask

  function automatic line_t pick_of(line_t lines[$], logic in_vb);
    line_t candidates[$];
    foreach (lines[index]) begin
      if (model_rec.exists(lines[index]) && ((model_vb[lines[index]] >= 0) == in_vb)) begin
        candidates.push_back(lines[index]);
      end
    end
    if (candidates.size() == 0) begin
      return lines[$urandom_range(lines.size()-1, 0)];
    end
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  // The fills of an empty set may take the invalid ways in any order, so the replay starts with
  // every order and drops those that expected another victim. A failure needs every order wrong.
  // With full_buffer set, the victim buffer is filled from another set first and is freed one
  // record at a time before some new lines, so most new lines of the set are retried.
  task automatic plru_order(input int unsigned bank, input int unsigned set,
                            input int unsigned steps, input logic full_buffer = 1'b0);
    plru_tree_t  trees       [     $];
    plru_tree_t  kept        [     $];
    plru_tree_t  tree;
    plru_event_t event_seen;
    line_t       lines       [     $];
    line_t       guess;
    line_t       first_guess;
    logic        agree;
    int          way;
    int unsigned fills;
    int unsigned compared;
    int unsigned decided;
    int unsigned choice;
    string       guesses;
    logic        listed      [line_t];
    string       seen;
    line_t       filler;
    logic        found;
    int unsigned retries;

    free_victim_buffer();
    if (full_buffer) begin
      for (int unsigned index = 0; index < SF_WAYS + VB_DEPTH; index++) begin
        issue(TRACKER, SF_OP_ALLOC, make_line((bank + 1) % BANKS, set / 2, random_tag()));
      end
      drain();
      if (vb_busy !== '1) begin
        fail($sformatf("victim order: victim buffer %b not full", vb_busy));
      end
    end
    plru_key = set_key(make_line(bank, set, '0));
    if (set_fill.exists(plru_key) && set_fill[plru_key] != 0) begin
      fail("victim order: the set is not empty");
      return;
    end
    plru_events.delete();
    plru_watch = 1'b1;

    // fill the set and allocate one more at once
    for (int unsigned slot = 0; slot < SF_WAYS + 1; slot++) begin
      lines.push_back(make_line(bank, set, random_tag()));
      issue(TRACKER, SF_OP_ALLOC, lines[$]);
    end

    // hits in ways and in the buffer, misses and new lines, back to back or with gaps
    repeat (steps) begin
      choice = $urandom_range(99, 0);
      if (choice < 30) begin
        if (full_buffer && $urandom_range(1, 0) == 0) begin
          pick_present(filler, found, 1'b1, 1'b1);
          if (found) begin
            issue(ENGINE, SF_OP_VB_FREE, filler);
          end
        end
        lines.push_back(make_line(bank, set, random_tag()));
        issue(TRACKER, SF_OP_ALLOC, lines[$]);
      end else if (choice < 40) begin
        issue(TRACKER, SF_OP_ALLOC, pick_of(lines, 1'b0));
      end else if (choice < 45) begin
        issue(TRACKER, SF_OP_ALLOC, pick_of(lines, 1'b1));
      end else if (choice < 50) begin
        issue($urandom_range(PORTS - 1, 0), SF_OP_LOOKUP, pick_of(lines, 1'b1));
      end else if (choice < 95) begin
        issue($urandom_range(PORTS - 1, 0), SF_OP_LOOKUP, pick_of(lines, 1'b0));
      end else begin
        issue($urandom_range(PORTS - 1, 0), SF_OP_LOOKUP, make_line(bank, set, random_tag()));
      end
      if ($urandom_range(1, 0) == 1) begin
        idle($urandom_range(3, 1));
      end
    end
    drain();
    plru_watch = 1'b0;

    // replay in bank order
    tree_candidates(trees);
    fills    = 0;
    compared = 0;
    decided  = 0;
    retries  = 0;
    foreach (plru_events[index]) begin
      event_seen = plru_events[index];
      if (event_seen.retry) begin
        retries++;
      end
      if (event_seen.present && !event_seen.buffered &&
          (event_seen.op == SF_OP_LOOKUP || event_seen.op == SF_OP_ALLOC)) begin
        foreach (trees[candidate]) begin
          way = tree_find(trees[candidate], event_seen.addr);
          if (way < 0) begin
            fail($sformatf("victim order: %h not in the model's ways", event_seen.addr));
            return;
          end
          trees[candidate] = tree_touch(trees[candidate], way);
        end
      end else if (event_seen.op == SF_OP_ALLOC && !event_seen.present && !event_seen.retry) begin
        if (fills < SF_WAYS) begin
          foreach (trees[candidate]) begin
            way = int'(trees[candidate].first_way[fills]);
            trees[candidate].leaf_line[way] = event_seen.addr;
            trees[candidate].leaf_valid[way] = 1'b1;
            trees[candidate] = tree_touch(trees[candidate], way);
          end
          fills++;
        end else begin
          compared++;
          kept.delete();
          agree   = 1'b1;
          guesses = "";
          listed.delete();
          foreach (trees[candidate]) begin
            tree = trees[candidate];
            way  = tree_victim(tree);
            if (way < 0) begin
              fail("victim order: a node of the model was never set");
              return;
            end
            guess = tree.leaf_line[way];
            if (candidate == 0) begin
              first_guess = guess;
            end
            if (guess != first_guess) begin
              agree = 1'b0;
            end
            if (!listed.exists(guess)) begin
              listed[guess] = 1'b1;
              guesses = {guesses, $sformatf(" %h", guess)};
            end
            if (event_seen.evicted && guess == event_seen.victim) begin
              tree.leaf_line[way] = event_seen.addr;
              kept.push_back(tree_touch(tree, way));
            end
          end
          if (agree) begin
            decided++;
          end
          if (kept.size() == 0) begin
            seen = event_seen.evicted ? $sformatf("%h", event_seen.victim) : "nothing";
            fail($sformatf(
                 "victim order: alloc %h, operation %0d of the set, evicted %s, expected%s",
                 event_seen.addr,
                 index,
                 seen,
                 guesses
                 ));
            for (int past = 0; past <= index; past++) begin
              seen = plru_events[past].evicted ?
                  $sformatf(", evicted %h", plru_events[past].victim) : "";
              $display("%s victim order: %s %h%s%s", NAME, plru_events[past].op.name(),
                       plru_events[past].addr, plru_events[past].buffered ? " in the buffer" : "",
                       seen);
            end
            return;
          end
          trees = kept;
        end
      end
    end
    $display(
        "%s: victim order, %0d victims compared, %0d of them with one expected line, %0d retries",
        NAME, compared, decided, retries);
    if (compared < (full_buffer ? steps / 10 : steps / 5) || decided + 3 < compared) begin
      fail("victim order: too few victims with one expected line");
    end
    if (full_buffer && retries < steps / 10) begin
      fail("victim order: too few retried allocations with the victim buffer full");
    end
    free_victim_buffer();
  endtask

  // Every port may update, port 0 allocates and the other ports free buffered records. A line
  // is removed only when no other update of it is queued.
  task automatic random_op(input int unsigned port);
    line_t       addr;
    logic        found;
    int unsigned choice;
    acb_sf_rec_t rec;

    choice = $urandom_range(99, 0);
    found  = 1'b0;
    if (choice < 25) begin
      issue(port, SF_OP_LOOKUP, pick_line());
    end else if (choice < 60 && port == TRACKER) begin
      addr = pick_line();
      if ($urandom_range(1, 0) == 1 && free_reads.size() != 0 && !open_line.exists(addr)) begin
        int unsigned id;
        open_read(addr, id);
      end else begin
        issue(port, SF_OP_ALLOC, pick_line());
      end
    end else if (choice < 75 && port == TRACKER && open_reads.size() != 0) begin
      close_read($urandom_range(open_reads.size() - 1, 0),
                 ($urandom_range(99, 0) < 20) ? acb_sf_rec_t'('0) : random_rec());
    end else if (choice < 60) begin
      if ($urandom_range(99, 0) < free_percent) begin
        pick_present(addr, found, 1'b1, 1'b1);
      end
      if (found) begin
        evict_line(port, addr, $urandom_range(1, 0) == 1);
      end else begin
        issue(port, SF_OP_LOOKUP, pick_line());
      end
    end else begin
      if ($urandom_range(99, 0) < 20) begin
        pick_present(addr, found, $urandom_range(99, 0) < 30, 1'b1);
        rec = '0;
      end
      if (!found) begin
        pick_present(addr, found, $urandom_range(99, 0) < 30);
        rec = held_rec();
      end
      if (found) begin
        issue(port, SF_OP_UPDATE, addr, rec);
      end else begin
        issue(port, SF_OP_LOOKUP, pick_line());
      end
    end
    if ($urandom_range(99, 0) < 15) begin
      idle($urandom_range(3, 1));
    end
  endtask

  // Every port always busy on uniform banks, to measure operations per cycle. Each port keeps its
  // own lines, so that no update of a line can overtake its allocation on another port. The
  // half-update mix stands for a read with its eviction, which has two operations that write and
  // two that do not.
  task automatic rate(input string label, input int unsigned updates_percent);
    int unsigned start;
    int unsigned taken;
    line_t       lines [PORTS][$];

    drain();
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned index = 0; index < 64; index++) begin
        lines[port].push_back(make_line(
                              index % BANKS, (index / BANKS + 16 * port) % SETS, random_tag()));
      end
      if (updates_percent != 0) begin
        for (int unsigned index = 0; index < lines[port].size(); index++) begin
          issue(TRACKER, SF_OP_ALLOC, lines[port][index]);
        end
      end
    end
    drain();
    start = cycle;
    taken = count_accept;
    for (int unsigned port = 0; port < PORTS; port++) begin
      fork
        automatic int unsigned lane = port;
        for (int unsigned count = 0; count < RATE_OPS; count++) begin
          if ($urandom_range(99, 0) < updates_percent) begin
            issue(lane, SF_OP_UPDATE, lines[lane][$urandom_range(lines[lane].size()-1, 0)],
                  held_rec());
          end else begin
            issue(lane, SF_OP_LOOKUP, make_line(
                  $urandom_range(BANKS - 1, 0), $urandom_range(SETS - 1, 0), random_tag()));
          end
        end
      join_none
    end
    wait fork;
    $display("%s: %s on uniform banks, %.2f operations per cycle", NAME, label,
             real'(count_accept - taken) / real'(cycle - start));
    drain();

    // at four ports the lines of one run fill every way, so the next run starts empty
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned index = 0; index < lines[port].size(); index++) begin
        if (model_rec.exists(lines[port][index]) && model_vb[lines[port][index]] < 0) begin
          issue(TRACKER, SF_OP_UPDATE, lines[port][index], '0);
        end
      end
    end
    free_victim_buffer();
  endtask

  // A read served with a full filter: the tracker allocates over a victim and updates the line
  // once the allocation is answered, and the engine looks up each buffered victim and frees it.
  // The banks' RAM cycles per read must stay at three or fewer.
  task automatic eviction_rate();
    int unsigned start;
    int unsigned taken        [PORTS];
    int unsigned cycles;
    int unsigned reads;
    int unsigned started;
    logic        tracker_done;
    real         per_read;

    free_victim_buffer();
    close_reads();
    for (int unsigned set = 0; set < EVICT_SETS; set++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned way = 0; way < SF_WAYS; way++) begin
          issue(TRACKER, SF_OP_ALLOC, make_line(bank, set, random_tag()), '0);
        end
      end
    end
    // a bank may still hold two writes after the last answer
    drain();
    idle(2);
    start = cycle;
    for (int unsigned port = 0; port < 2; port++) begin
      taken[port] = count_port[port];
    end
    reads = count_read_done;
    bank_cycles = 0;
    bank_counting = 1'b1;
    tracker_done = 1'b0;
    started = 0;
    fork
      begin
        while (started < RATE_OPS / 2 || open_reads.size() != 0
               || free_reads.size() != PIN_IDS) begin
          if (open_reads.size() != 0 && read_answered[open_reads[0]] != cycle) begin
            close_read(0, held_rec());
          end else if (started < RATE_OPS / 2 && PIN_IDS - free_reads.size() < RATE_READS) begin
            int unsigned id;
            open_read(make_line(started % BANKS, (started / BANKS) % EVICT_SETS, random_tag()), id);
            started++;
          end else begin
            next_cycle();
          end
        end
        tracker_done = 1'b1;
      end
      while (!tracker_done) begin
        line_t addr;
        logic  found;
        pick_present(addr, found, 1'b1, 1'b1);
        if (found) begin
          evict_line(ENGINE, addr, 1'b1);
        end else begin
          next_cycle();
        end
      end
    join
    drain();
    idle(2);
    bank_counting = 1'b0;
    cycles = cycle - start;
    reads = count_read_done - reads;
    per_read = real'(bank_cycles) / real'(reads);
    $display("%s: reads with evictions, %0d reads in %0d cycles, %.2f bank cycles per read", NAME,
             reads, cycles, per_read);
    $display("%s: reads with evictions, %.2f tracker and %.2f engine operations per cycle", NAME,
             real'(count_port[TRACKER] - taken[TRACKER]) / real'(cycles),
             real'(count_port[ENGINE] - taken[ENGINE]) / real'(cycles));
    if (reads == 0 || bank_cycles > 3 * reads) begin
      fail($sformatf("reads with evictions: %0d bank cycles for %0d reads, more than three each",
                     bank_cycles, reads));
    end
    free_victim_buffer();
  endtask

  // a set of the given bank and index, emptied by a reset beforehand
  function automatic void pin_lines(int unsigned bank, int unsigned set, int unsigned count,
                                    output line_t lines[$]);
    lines.delete();
    for (int unsigned index = 0; index < count; index++) begin
      lines.push_back(make_line(bank, set, random_tag()));
    end
  endfunction

  function automatic int unsigned open_index(int unsigned id);
    foreach (open_reads[index]) begin
      if (open_reads[index] == id) begin
        return index;
      end
    end
    $error("%s: read %0d is not open", NAME, id);
    errors++;
    return 0;
  endfunction

  // Pins against the model: the last unpinned way, a held record in a set with pins, snoops and
  // writebacks of a pinned line, and a fence while a read holds its pin.
  task automatic pin_cases();
    line_t       lines [$];
    int unsigned ids   [$];
    int unsigned id;
    int unsigned key;
    acb_sf_rec_t rec;

    // every way taken by reads: the last one unpinned, then the only victim, and its update reads
    pin_lines(0, 2 % SETS, SF_WAYS + 1, lines);
    key = set_key(lines[0]);
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      open_read(lines[way], id);
      ids.push_back(id);
    end
    drain();
    if (pins_of(key) != SF_WAYS - 1 || pin_line.exists(ids[SF_WAYS-1])) begin
      fail($sformatf("last way: %0d pins in the set", pins_of(key)));
    end
    issue(TRACKER, SF_OP_ALLOC, lines[SF_WAYS]);
    drain();
    if (!model_vb.exists(lines[SF_WAYS-1]) || model_vb[lines[SF_WAYS-1]] < 0) begin
      fail("last way: the unpinned way was not the victim");
    end
    close_read(open_index(ids[SF_WAYS-1]), held_rec());
    while (open_reads.size() != 0) begin
      close_read(0, random_rec());
    end
    free_victim_buffer();
    ids.delete();

    // a held record in a set with pins: its read takes no pin, and victims spare it while others
    // are free of held peers
    pin_lines(1 % BANKS, 3 % SETS, SF_WAYS + 2, lines);
    issue(TRACKER, SF_OP_ALLOC, lines[0]);
    rec = random_rec();
    rec.present[1] = 1'b1;
    issue(TRACKER, SF_OP_UPDATE, lines[0], rec);
    drain();
    hold = PEERS_MAX'(2);
    for (int unsigned way = 1; way < SF_WAYS - 1; way++) begin
      open_read(lines[way], id);
    end
    open_read(lines[0], id);
    drain();
    if (pin_line.exists(id)) begin
      fail("held record: its read took a pin");
    end
    for (int unsigned way = SF_WAYS - 1; way < SF_WAYS + 2; way++) begin
      issue(TRACKER, SF_OP_ALLOC, lines[way]);
      drain();
    end
    close_reads();
    hold = '0;
    free_victim_buffer();

    // lookups of a pinned line from both ports keep its pin, then its read writes it blind
    pin_lines(0, 4 % SETS, SF_WAYS + 3, lines);
    open_read(lines[0], id);
    drain();
    issue(ENGINE, SF_OP_LOOKUP, lines[0]);
    issue(TRACKER, SF_OP_LOOKUP, lines[0]);
    for (int unsigned way = 1; way < SF_WAYS + 3; way++) begin
      issue(TRACKER, SF_OP_ALLOC, lines[way]);
      issue(ENGINE, SF_OP_LOOKUP, lines[0]);
    end
    drain();
    if (!pin_line.exists(id) || model_vb[lines[0]] >= 0) begin
      fail("snoops of a pinned line: the pin or the way was lost");
    end
    close_read(open_index(id), random_rec());
    issue(ENGINE, SF_OP_LOOKUP, lines[0]);
    drain();
    free_victim_buffer();

    // the requester of a pinned read is fenced: the pin holds through the fence, and the read's
    // update drops the peer and frees the way for victims
    pin_lines(1 % BANKS, 5 % SETS, SF_WAYS + 3, lines);
    issue(TRACKER, SF_OP_ALLOC, lines[0]);
    rec = random_rec();
    rec.present = 3'b010;
    issue(TRACKER, SF_OP_UPDATE, lines[0], rec);
    drain();
    open_read(lines[0], id);
    drain();
    hold = PEERS_MAX'(2);
    for (int unsigned way = 1; way < SF_WAYS + 1; way++) begin
      issue(TRACKER, SF_OP_ALLOC, lines[way]);
    end
    drain();
    if (!pin_line.exists(id) || model_vb[lines[0]] >= 0) begin
      fail("fenced read: its pinned way was taken");
    end
    rec.present = 3'b000;
    rec.bridge_state = ST_S;
    close_read(open_index(id), rec);
    hold = '0;
    drain();
    for (int unsigned way = SF_WAYS + 1; way < SF_WAYS + 3; way++) begin
      issue(TRACKER, SF_OP_ALLOC, lines[way]);
    end
    drain();
    free_victim_buffer();
  endtask

  // A reset while reads hold pins, with a read's update, a pinning allocation and a lookup in the
  // pipeline. The sweep leaves every way unpinned, so the set takes SF_WAYS - 1 new pins and then
  // gives up its one unpinned way to a victim.
  task automatic reset_in_traffic();
    line_t       lines[$];
    line_t       extra;
    int unsigned id;
    int unsigned key;

    pin_lines(1 % BANKS, 6 % SETS, SF_WAYS - 1, lines);
    for (int unsigned way = 0; way < SF_WAYS - 1; way++) begin
      open_read(lines[way], id);
    end
    drain();
    fork
      close_read(0, held_rec());
      begin
        int unsigned other;
        open_read(make_line(0, 7 % SETS, random_tag()), other);
      end
      issue(ENGINE, SF_OP_LOOKUP, lines[SF_WAYS-2]);
    join
    reset_and_sweep();

    pin_lines(1 % BANKS, 6 % SETS, SF_WAYS + 1, lines);
    key = set_key(lines[0]);
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      open_read(lines[way], id);
    end
    drain();
    if (pins_of(key) != SF_WAYS - 1) begin
      fail($sformatf("reset in traffic: %0d pins in the set afterwards", pins_of(key)));
    end
    extra = lines[SF_WAYS];
    issue(TRACKER, SF_OP_ALLOC, extra);
    drain();
    if (!model_vb.exists(lines[SF_WAYS-1]) || model_vb[lines[SF_WAYS-1]] < 0) begin
      fail("reset in traffic: the unpinned way was not the victim");
    end
    close_reads();
    free_victim_buffer();
  endtask

  initial begin
    int unsigned hot_bank [HOT_SETS];
    int unsigned hot_set  [HOT_SETS];
    line_t       old_lines[       $];

    done_o = 1'b0;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    free_percent = 50;
    recent_line = '0;
    recent_check = 1'b0;
    plru_watch = 1'b0;
    plru_key = 0;
    vb_used = '0;
    vb_held = '0;
    hold = '0;
    waiting = '0;
    max_wait = 0;
    req_valid = '0;
    req_op = {PORTS{SF_OP_LOOKUP}};
    req_addr = '0;
    req_rec = '0;
    req_id = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      next_id[port] = (port == TRACKER) ? SF_ID_W'(PIN_IDS) : '0;
      since[port] = 0;
      accept_cycle[port] = 0;
      count_port[port] = 0;
      last_line[port] = '0;
    end
    count_evict = 0;
    count_retry = 0;
    count_hit = 0;
    count_stall = 0;
    count_vb_free = 0;
    count_vb_kept = 0;
    count_held_evict = 0;
    count_share_full = 0;
    count_parallel = 0;
    count_collision = 0;
    count_cross_set = 0;
    count_accept = 0;
    count_pin = 0;
    count_blind = 0;
    count_last_unpinned = 0;
    count_held_no_pin = 0;
    count_read_done = 0;
    bank_counting = 1'b0;
    bank_cycles = 0;
    rst_n = 1'b0;

    // two hot sets share a bank and two share a set index
    hot_bank = '{0, 0, 1, 1, 0};
    hot_set = '{0, 1, 0, SETS - 1, SETS / 3};
    for (int unsigned index = 0; index < HOT_SETS; index++) begin
      for (int unsigned tag = 0; tag < HOT_TAGS; tag++) begin
        hot_lines.push_back(make_line(hot_bank[index], hot_set[index], random_tag()));
      end
    end

    reset_and_sweep();
    sweep_check();
    parallel_banks();
    collisions();

    for (int unsigned gap = 0; gap < 5; gap++) begin
      serial_line(make_line(gap % BANKS, 3 % SETS, random_tag()), gap);
      drain();
      cross_forwarding(gap);
    end
    for (int unsigned gap = 0; gap < 5; gap++) begin
      evict_set(gap % BANKS, (gap + 5) % SETS, gap);
    end
    retry_full();
    bank_conflicts();
    if (SF_WAYS <= 4) begin
      plru_order(BANKS - 1, SETS - 3, 80);
      plru_order(BANKS - 1, SETS - 5, 240, 1'b1);
    end

    for (int unsigned port = 0; port < PORTS; port++) begin
      fork
        automatic int unsigned lane = port;
        for (int unsigned count = 0; count < RANDOM_OPS / PORTS; count++) begin
          if (lane == TRACKER) begin
            free_percent = ((count / 1500) % 2 == 0) ? 60 : 3;
          end
          random_op(lane);
        end
      join_none
    end
    wait fork;
    close_reads();
    free_victim_buffer();

    // a second reset forgets every record
    foreach (model_rec[line]) begin
      old_lines.push_back(line);
    end
    reset_and_sweep();
    foreach (old_lines[index]) begin
      issue(index % PORTS, SF_OP_LOOKUP, old_lines[index]);
    end
    drain();
    held_victims();
    reset_and_sweep();
    pin_cases();
    reset_in_traffic();
    reset_and_sweep();

    rate("lookups", 0);
    rate("updates", 100);
    rate("half updates", 50);
    eviction_rate();

    $display(
        "%s: %0d hits, %0d evictions, %0d retries, %0d buffer frees, %0d emptied buffered records",
        NAME, count_hit, count_evict, count_retry, count_vb_free, count_vb_kept);
    $display(
        "%s: %0d cycles with two banks or more, %0d collisions, %0d stalls, longest wait %0d cycles",
        NAME, count_parallel, count_collision, count_stall, max_wait);
    $display("%s: %0d operations on one set from different ports within the pipeline", NAME,
             count_cross_set);
    $display("%s: %0d held evictions, %0d held victims past the held share", NAME,
             count_held_evict, count_share_full);
    $display("%s: %0d pins, %0d updates without a read, %0d last ways", NAME, count_pin,
             count_blind, count_last_unpinned);
    $display("%s: %0d reads of held records without a pin", NAME, count_held_no_pin);
    if (count_evict == 0 || count_retry == 0 || count_vb_free == 0 || count_vb_kept == 0 ||
        count_stall == 0 || count_parallel == 0 || count_collision == 0 || count_cross_set == 0 ||
        count_held_evict == 0 || count_share_full == 0 || count_pin == 0 || count_blind == 0 ||
        count_last_unpinned == 0 || count_held_no_pin == 0) begin
      fail("stream did not reach every case");
    end
    done_o = 1'b1;
  end

endmodule
