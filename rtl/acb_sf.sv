module acb_sf
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
    parameter int unsigned SF_WAYS = DEF_SF_WAYS,
    parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
    parameter int unsigned PORTS = 2,
    localparam int unsigned VB_W = $clog2(VB_DEPTH)
) (
    input  logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic sweep_done_o,

    // peers whose lines are held after a fence, displaced last
    input logic [NUM_SOCKETS-2:0] hold_i,

    // one operation per port per cycle, allocations on port 0 only
    input  logic        [PORTS-1:0]                  req_valid_i,
    output logic        [PORTS-1:0]                  req_ready_o,
    input  acb_sf_op_e  [PORTS-1:0]                  req_op_i,
    input  logic        [PORTS-1:0][LINE_ADDR_W-1:0] req_addr_i,
    input  acb_sf_rec_t [PORTS-1:0]                  req_rec_i,
    input  logic        [PORTS-1:0][    SF_ID_W-1:0] req_id_i,

    // in request order per port, fixed latency
    output logic        [PORTS-1:0]              rsp_valid_o,
    output logic        [PORTS-1:0][SF_ID_W-1:0] rsp_id_o,
    output logic        [PORTS-1:0]              rsp_hit_o,
    output logic        [PORTS-1:0]              rsp_retry_o,
    output acb_sf_rec_t [PORTS-1:0]              rsp_rec_o,

    // a record displaced by an allocation, now held in the victim buffer
    output logic                          evict_valid_o,
    output logic        [LINE_ADDR_W-1:0] evict_addr_o,
    output acb_sf_rec_t                   evict_rec_o,
    output logic        [       VB_W-1:0] evict_vb_index_o,
    output logic        [   VB_DEPTH-1:0] vb_busy_o
);

  `include "acb_assert.svh"

  localparam int unsigned BANKS = SF_BANKS_PER_SLICE;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SETS = SF_ENTRIES / (SF_BANKS * SF_WAYS);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned SET_LSB = SLICE_W + BANK_W;
  localparam int unsigned WAY_W = $clog2(SF_WAYS);
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_LSB - SET_W + SLICE_W;
  localparam int unsigned PLRU_W = SF_WAYS - 1;
  localparam int unsigned REC_W = $bits(acb_sf_rec_t);
  localparam logic [PEERS_MAX-1:0] PEER_MASK = PEERS_MAX'((1 << (NUM_SOCKETS - 1)) - 1);

  typedef struct packed {
    logic [TAG_W-SLICE_W-1:0] tag_high;
    logic [SET_W-1:0]  set;
    logic [BANK_W-1:0] bank;
    logic [SLICE_W-1:0] tag_low;
  } line_t;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    acb_sf_rec_t      rec;
  } entry_t;

  typedef struct packed {
    logic        valid;
    line_t       addr;
    acb_sf_rec_t rec;
  } vb_entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  function automatic logic [WAY_W-1:0] way_index(logic [SF_WAYS-1:0] onehot);
    logic [WAY_W-1:0] index;
    index = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      index = index | ({WAY_W{onehot[way]}} & WAY_W'(way));
    end
    return index;
  endfunction

  // tree bits in heap order, a set bit sends the victim to the upper half below it
  function automatic logic [WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] tree);
    logic [WAY_W-1:0] way;
    logic [WAY_W-1:0] node;
    way = '0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      node = WAY_W'((1 << level) - 1) + (way >> (WAY_W - level));
      way[WAY_W-1-level] = tree[node];
    end
    return way;
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] tree, logic [WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    logic [ WAY_W-1:0] node;
    next = tree;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      node = WAY_W'((1 << level) - 1) + (way >> (WAY_W - level));
      next[node] = !way[WAY_W-1-level];
    end
    return next;
  endfunction

  // sweep
  logic             sweep_done_q;
  logic [SET_W-1:0] sweep_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
      sweep_set_q  <= '0;
    end else if (!sweep_done_q) begin
      sweep_set_q  <= sweep_set_q + 1'b1;
      sweep_done_q <= (sweep_set_q == SET_W'(SETS - 1));
    end
  end

  assign sweep_done_o = sweep_done_q;

  // stage registers of every port, read across ports for forwarding
  logic      [   PORTS-1:0]               s1_valid_q;
  line_t     [   PORTS-1:0]               s1_addr_q;
  logic      [   PORTS-1:0]               s2_valid_q;
  line_t     [   PORTS-1:0]               s2_addr_q;
  logic      [   PORTS-1:0]               s3_valid_q;
  logic      [   PORTS-1:0][  BANK_W-1:0] s3_bank_q;
  logic      [   PORTS-1:0][   SET_W-1:0] s3_set_q;
  logic      [   PORTS-1:0]               s3_way_we_q;
  logic      [   PORTS-1:0][   WAY_W-1:0] s3_way_q;
  entry_t    [   PORTS-1:0]               s3_entry_q;
  logic      [   PORTS-1:0]               s3_plru_we_q;
  logic      [   PORTS-1:0][  PLRU_W-1:0] s3_plru_q;
  logic      [   PORTS-1:0]               s3_vb_insert_q;
  vb_entry_t [   PORTS-1:0]               s3_vb_entry_q;
  logic      [   PORTS-1:0]               s3_retry;
  logic      [   PORTS-1:0]               s3_way_write;
  logic      [   PORTS-1:0]               s3_plru_write;
  logic      [   PORTS-1:0]               s3_vb_write;
  logic      [   PORTS-1:0][VB_DEPTH-1:0] s3_vb_target;

  // victim buffer
  vb_entry_t [VB_DEPTH-1:0]               vb_q;
  logic      [VB_DEPTH-1:0]               vb_valid;
  logic                                   vb_room;
  logic      [    VB_W-1:0]               vb_free_index;
  logic      [VB_DEPTH-1:0]               vb_free_onehot;

  // each bank sees at most one operation per stage, so stage 3 feeds the bank ports by bank
  logic      [   BANKS-1:0]               write_way_en;
  logic      [   BANKS-1:0][   SET_W-1:0] write_set;
  logic      [   BANKS-1:0][   WAY_W-1:0] write_way;
  entry_t    [   BANKS-1:0]               write_entry;
  logic      [   BANKS-1:0]               write_plru_en;
  logic      [   BANKS-1:0][  PLRU_W-1:0] write_plru;
  logic      [   BANKS-1:0]               write_waits;

  always_comb begin
    write_way_en  = '0;
    write_set     = '0;
    write_way     = '0;
    write_entry   = '0;
    write_plru_en = '0;
    write_plru    = '0;
    write_waits   = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (s3_valid_q[port] && (s3_bank_q[port] == BANK_W'(bank))) begin
          write_way_en[bank]  = s3_way_write[port];
          write_set[bank]     = s3_set_q[port];
          write_way[bank]     = s3_way_q[port];
          write_entry[bank]   = s3_entry_q[port];
          write_plru_en[bank] = s3_plru_write[port];
          write_plru[bank]    = s3_plru_q[port];
          write_waits[bank]   = s3_way_we_q[port] || s3_plru_we_q[port];
        end
      end
    end
  end

  // stage 0: bank choice, oldest request first
  logic   [PORTS-1:0]              accept;
  line_t  [PORTS-1:0]              req_line;
  logic   [BANKS-1:0]              bank_read;
  logic   [BANKS-1:0][  SET_W-1:0] bank_read_set;
  entry_t [BANKS-1:0][SF_WAYS-1:0] bank_entry;
  logic   [BANKS-1:0][ PLRU_W-1:0] bank_plru;
  logic   [BANKS-1:0]              pending;
  logic   [BANKS-1:0]              bank_busy;
  logic   [BANKS-1:0][  SET_W-1:0] pending_set;
  logic   [BANKS-1:0]              pending_way_en;
  logic   [BANKS-1:0][  WAY_W-1:0] pending_way;
  entry_t [BANKS-1:0]              pending_entry;
  logic   [BANKS-1:0]              pending_plru_en;
  logic   [BANKS-1:0][ PLRU_W-1:0] pending_plru;

  // older_q[a][b] is set when the request of port a is older than that of port b
  logic   [PORTS-1:0][  PORTS-1:0] older_q;
  logic   [PORTS-1:0]              carry;

  // a bank holds back one write behind a read, so it takes no read while a second write arrives
  assign bank_busy = write_waits & pending;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      req_line[port] = line_t'(req_addr_i[port]);
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      req_ready_o[port] = sweep_done_q && !bank_busy[req_line[port].bank];
      for (int unsigned other = 0; other < PORTS; other++) begin
        if ((other != port) && req_valid_i[other] && older_q[other][port]
            && (req_line[other].bank == req_line[port].bank)) begin
          req_ready_o[port] = 1'b0;
        end
      end
    end
  end

  assign accept = req_valid_i & req_ready_o;
  assign carry  = req_valid_i & ~req_ready_o;

  // Set matches for the forwarding in stage 1 are taken here, so that stage 1 keeps only the tag
  // compare. The write a bank holds in stage 1 is the one arriving now, if any, because the read
  // of an accepted request keeps the bank from draining it.
  logic [PORTS-1:0][SF_WAYS-1:0] req_pending_way;
  logic [PORTS-1:0]              req_pending_plru;
  logic [PORTS-1:0][  PORTS-1:0] req_write_match;
  logic [PORTS-1:0][  BANKS-1:0] req_bank_onehot;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      logic [BANK_W-1:0] bank;
      logic              match;
      bank = req_line[port].bank;
      req_bank_onehot[port] = BANKS'(1) << bank;
      if (write_way_en[bank] || write_plru_en[bank]) begin
        match = (write_set[bank] == req_line[port].set);
        req_pending_way[port] = SF_WAYS'(match && write_way_en[bank]) << write_way[bank];
        req_pending_plru[port] = match && write_plru_en[bank];
      end else begin
        match = pending[bank] && (pending_set[bank] == req_line[port].set);
        req_pending_way[port] = SF_WAYS'(match && pending_way_en[bank]) << pending_way[bank];
        req_pending_plru[port] = match && pending_plru_en[bank];
      end
      for (int unsigned other = 0; other < PORTS; other++) begin
        req_write_match[port][other] = s2_valid_q[other]
            && (s2_addr_q[other].bank == req_line[port].bank)
            && (s2_addr_q[other].set == req_line[port].set);
      end
    end
  end

  // A waiting request is older than any request that arrives after it. Requests that arrive
  // together go by port number, highest first, which keeps an engine update ahead of a tracker
  // access registered in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned other = 0; other < PORTS; other++) begin
          if (carry[port] && carry[other]) begin
            older_q[port][other] <= older_q[port][other];
          end else if (carry[port] || carry[other]) begin
            older_q[port][other] <= carry[port];
          end else begin
            older_q[port][other] <= (port > other);
          end
        end
      end
    end
  end

  // A buffer free touches only the victim buffer, so it leaves its RAM cycle to a held write.
  always_comb begin
    bank_read     = '0;
    bank_read_set = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (accept[port] && (req_op_i[port] != SF_OP_VB_FREE)
            && (req_line[port].bank == BANK_W'(bank))) begin
          bank_read[bank]     = 1'b1;
          bank_read_set[bank] = req_line[port].set;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    acb_sf_bank #(
        .SETS   (SETS),
        .WAYS   (SF_WAYS),
        .ENTRY_W(ENTRY_W)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .sweep_i          (!sweep_done_q),
        .sweep_set_i      (sweep_set_q),
        .read_i           (bank_read[bank]),
        .read_set_i       (bank_read_set[bank]),
        .read_entry_o     (bank_entry[bank]),
        .read_plru_o      (bank_plru[bank]),
        .write_set_i      (write_set[bank]),
        .write_way_en_i   (write_way_en[bank]),
        .write_way_i      (write_way[bank]),
        .write_entry_i    (write_entry[bank]),
        .write_plru_en_i  (write_plru_en[bank]),
        .write_plru_i     (write_plru[bank]),
        .pending_o        (pending[bank]),
        .pending_set_o    (pending_set[bank]),
        .pending_way_en_o (pending_way_en[bank]),
        .pending_way_o    (pending_way[bank]),
        .pending_entry_o  (pending_entry[bank]),
        .pending_plru_en_o(pending_plru_en[bank]),
        .pending_plru_o   (pending_plru[bank])
    );
  end

  // victim-buffer entries written in this cycle
  logic [VB_DEPTH-1:0] vb_written;

  always_comb begin
    vb_written = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (s3_vb_write[port]) begin
        vb_written = vb_written | s3_vb_target[port];
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    acb_sf_op_e                s1_op_q;
    logic                      s1_read_q;
    logic        [  BANKS-1:0] s1_bank_onehot_q;
    logic        [SF_WAYS-1:0] s1_pending_way_q;
    logic                      s1_pending_plru_q;
    logic        [  PORTS-1:0] s1_write_match_q;
    acb_sf_rec_t               s1_rec_q;
    logic        [SF_ID_W-1:0] s1_id_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s1_valid_q[port] <= 1'b0;
      end else begin
        s1_valid_q[port] <= accept[port];
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept[port]) begin
        s1_op_q           <= req_op_i[port];
        s1_read_q         <= (req_op_i[port] != SF_OP_VB_FREE);
        s1_bank_onehot_q  <= req_bank_onehot[port];
        s1_pending_way_q  <= req_pending_way[port];
        s1_pending_plru_q <= req_pending_plru[port];
        s1_write_match_q  <= req_write_match[port];
        s1_addr_q[port]   <= req_line[port];
        s1_rec_q          <= req_rec_i[port];
        s1_id_q           <= req_id_i[port];
      end
    end

    // stage 1: tag compare over every way and the victim buffer
    line_t                      s1_addr;
    logic        [  BANK_W-1:0] s1_bank;
    logic        [   SET_W-1:0] s1_set;
    logic        [   TAG_W-1:0] s1_tag;
    entry_t      [ SF_WAYS-1:0] s1_entry;
    logic        [  PLRU_W-1:0] s1_plru;
    logic        [ SF_WAYS-1:0] s1_way_valid;
    logic        [ SF_WAYS-1:0] s1_way_hit;
    logic        [VB_DEPTH-1:0] s1_vb_match;
    logic        [   PORTS-1:0] s1_write_hit;
    logic        [VB_DEPTH-1:0] s1_vb_hit;
    logic                       s1_same_line;
    logic        [   PORTS-1:0] s1_ahead;

    assign s1_addr = s1_addr_q[port];
    assign s1_bank = s1_addr.bank;
    assign s1_set  = s1_addr.set;
    assign s1_tag  = {s1_addr.tag_high, s1_addr.tag_low};

    // writes not yet in the rams, oldest first
    entry_t              s1_pending_entry;
    logic   [PLRU_W-1:0] s1_pending_plru;

    always_comb begin
      s1_entry         = '0;
      s1_plru          = '0;
      s1_pending_entry = '0;
      s1_pending_plru  = '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        s1_entry = s1_entry | ({(SF_WAYS * ENTRY_W) {s1_bank_onehot_q[bank]}} & bank_entry[bank]);
        s1_plru = s1_plru | ({PLRU_W{s1_bank_onehot_q[bank]}} & bank_plru[bank]);
        s1_pending_entry = s1_pending_entry |
            ({ENTRY_W{s1_bank_onehot_q[bank]}} & pending_entry[bank]);
        s1_pending_plru = s1_pending_plru | ({PLRU_W{s1_bank_onehot_q[bank]}} & pending_plru[bank]);
      end
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        if (s1_pending_way_q[way]) begin
          s1_entry[way] = s1_pending_entry;
        end
      end
      if (s1_pending_plru_q) begin
        s1_plru = s1_pending_plru;
      end
      for (int unsigned other = 0; other < PORTS; other++) begin
        if (s1_write_match_q[other] && s3_way_write[other]) begin
          s1_entry[s3_way_q[other]] = s3_entry_q[other];
        end
        if (s1_write_match_q[other] && s3_plru_write[other]) begin
          s1_plru = s3_plru_q[other];
        end
      end
    end

    always_comb begin
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        s1_way_valid[way] = s1_read_q && s1_entry[way].valid;
        s1_way_hit[way]   = s1_way_valid[way] && (s1_entry[way].tag == s1_tag);
      end
    end

    // The buffer is compared as registered and against the writes of stage 3 apart, and the
    // two are merged per entry at the end. The write targets come late from the free-entry
    // search, so they select only in the last gate level.
    always_comb begin
      for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
        s1_vb_match[entry] = vb_q[entry].valid && (vb_q[entry].addr == s1_addr);
      end
      for (int unsigned other = 0; other < PORTS; other++) begin
        s1_write_hit[other] = s3_vb_entry_q[other].valid && (s3_vb_entry_q[other].addr == s1_addr);
      end
      s1_vb_hit = s1_vb_match & ~vb_written;
      for (int unsigned other = 0; other < PORTS; other++) begin
        if (s3_vb_write[other] && s1_write_hit[other]) begin
          s1_vb_hit = s1_vb_hit | s3_vb_target[other];
        end
      end
    end

    // relation to the operation one ahead in the same set, which writes only after this one read
    always_comb begin
      s1_same_line = 1'b0;
      for (int unsigned other = 0; other < PORTS; other++) begin
        s1_ahead[other] = s2_valid_q[other] && (s2_addr_q[other].bank == s1_bank)
                          && (s2_addr_q[other].set == s1_set);
        if (s1_ahead[other] && (s2_addr_q[other] == s1_addr)) begin
          s1_same_line = 1'b1;
        end
      end
    end

    acb_sf_op_e                            s2_op_q;
    acb_sf_rec_t                           s2_rec_q;
    logic        [ SF_ID_W-1:0]            s2_id_q;
    logic        [ SF_WAYS-1:0]            s2_way_valid_q;
    logic        [ SF_WAYS-1:0]            s2_way_hit_q;
    logic        [ SF_WAYS-1:0][TAG_W-1:0] s2_way_tag_q;
    acb_sf_rec_t [ SF_WAYS-1:0]            s2_way_rec_q;
    logic        [  PLRU_W-1:0]            s2_plru_q;
    logic        [VB_DEPTH-1:0]            s2_vb_hit_q;
    logic                                  s2_same_line_q;
    logic        [   PORTS-1:0]            s2_ahead_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s2_valid_q[port] <= 1'b0;
      end else begin
        s2_valid_q[port] <= s1_valid_q[port];
      end
    end

    always_ff @(posedge clk_i) begin
      if (s1_valid_q[port]) begin
        s2_op_q         <= s1_op_q;
        s2_addr_q[port] <= s1_addr;
        s2_rec_q        <= s1_rec_q;
        s2_id_q         <= s1_id_q;
        s2_way_valid_q  <= s1_way_valid;
        s2_way_hit_q    <= s1_way_hit;
        s2_plru_q       <= s1_plru;
        s2_vb_hit_q     <= s1_vb_hit;
        s2_same_line_q  <= s1_same_line;
        s2_ahead_q      <= s1_ahead;
        for (int unsigned way = 0; way < SF_WAYS; way++) begin
          s2_way_tag_q[way] <= s1_entry[way].tag;
          s2_way_rec_q[way] <= s1_entry[way].rec;
        end
      end
    end

    // stage 2: merge the result of the operation in stage 3 of this bank, then select
    line_t                                 s2_addr;
    logic        [  BANK_W-1:0]            s2_bank;
    logic        [   SET_W-1:0]            s2_set;
    logic        [   TAG_W-1:0]            s2_tag;
    logic        [ SF_WAYS-1:0]            s2_way_valid;
    logic        [ SF_WAYS-1:0]            s2_way_hit;
    logic        [ SF_WAYS-1:0][TAG_W-1:0] s2_way_tag;
    acb_sf_rec_t [ SF_WAYS-1:0]            s2_way_rec;
    logic        [  PLRU_W-1:0]            s2_plru;
    logic        [VB_DEPTH-1:0]            s2_vb_hit;
    acb_sf_rec_t                           s2_vb_rec;

    assign s2_addr = s2_addr_q[port];
    assign s2_bank = s2_addr.bank;
    assign s2_set  = s2_addr.set;
    assign s2_tag  = {s2_addr.tag_high, s2_addr.tag_low};

    always_comb begin
      s2_way_valid = s2_way_valid_q;
      s2_way_hit   = s2_way_hit_q;
      s2_way_tag   = s2_way_tag_q;
      s2_way_rec   = s2_way_rec_q;
      s2_plru      = s2_plru_q;
      s2_vb_hit    = s2_vb_hit_q;
      s2_vb_rec    = '0;
      // the buffer now holds what stage 1 compared, with that cycle's writes applied
      for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
        s2_vb_rec = s2_vb_rec | ({REC_W{s2_vb_hit_q[entry]}} & vb_q[entry].rec);
      end
      for (int unsigned other = 0; other < PORTS; other++) begin
        if (s2_ahead_q[other] && s3_way_write[other]) begin
          s2_way_valid[s3_way_q[other]] = s3_entry_q[other].valid;
          s2_way_hit[s3_way_q[other]]   = s3_entry_q[other].valid && s2_same_line_q;
          s2_way_tag[s3_way_q[other]]   = s3_entry_q[other].tag;
          s2_way_rec[s3_way_q[other]]   = s3_entry_q[other].rec;
        end
        if (s2_ahead_q[other] && s3_plru_write[other]) begin
          s2_plru = s3_plru_q[other];
        end
      end
      // An inserted victim is this line exactly when this line was the way it came from. Buffer
      // writes of other sets hold other lines and change no hit here.
      for (int unsigned other = 0; other < PORTS; other++) begin
        for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
          if (s2_ahead_q[other] && s3_vb_write[other] && s3_vb_target[other][entry]) begin
            s2_vb_hit[entry] = s3_vb_entry_q[other].valid &&
                               (s3_vb_insert_q[other] ? s2_way_hit_q[s3_way_q[other]] :
                                                        s2_same_line_q);
            if (s2_vb_hit[entry]) begin
              s2_vb_rec = s3_vb_entry_q[other].rec;
            end
          end
        end
      end
    end

    logic                      s2_found_way;
    logic                      s2_found_vb;
    logic        [  WAY_W-1:0] s2_hit_way;
    acb_sf_rec_t               s2_hit_rec;
    logic                      s2_way_free;
    logic        [  WAY_W-1:0] s2_free_way;
    logic        [SF_WAYS-1:0] s2_free_onehot;
    logic        [  WAY_W-1:0] s2_plru_way;
    logic        [SF_WAYS-1:0] s2_way_held;
    logic                      s2_way_open;
    logic        [  WAY_W-1:0] s2_open_way;
    logic        [SF_WAYS-1:0] s2_open_onehot;
    logic        [  WAY_W-1:0] s2_full_way;
    logic        [  WAY_W-1:0] s2_alloc_way;
    logic        [SF_WAYS-1:0] s2_alloc_onehot;
    logic        [  TAG_W-1:0] s2_victim_tag;
    acb_sf_rec_t               s2_victim_rec;
    logic                      s2_new_line;
    logic        [  WAY_W-1:0] s2_touch_way;

    acb_find_first #(
        .N(SF_WAYS)
    ) u_free_way (
        .req_i   (~s2_way_valid),
        .found_o (s2_way_free),
        .index_o (s2_free_way),
        .onehot_o(s2_free_onehot)
    );

    always_comb begin
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        s2_way_held[way] = (s2_way_rec[way].present[NUM_SOCKETS-2:0] & hold_i) != '0;
      end
    end

    acb_find_first #(
        .N(SF_WAYS)
    ) u_open_way (
        .req_i   (~s2_way_held),
        .found_o (s2_way_open),
        .index_o (s2_open_way),
        .onehot_o(s2_open_onehot)
    );

    // hits are one-hot, so records and tags are picked with and-or trees
    always_comb begin
      s2_found_way    = |s2_way_hit;
      s2_found_vb     = |s2_vb_hit;
      s2_hit_way      = way_index(s2_way_hit);
      s2_plru_way     = plru_victim(s2_plru);
      // a record of a held peer is displaced only when every way holds one
      s2_full_way     = (s2_way_held[s2_plru_way] && s2_way_open) ? s2_open_way : s2_plru_way;
      s2_alloc_way    = s2_way_free ? s2_free_way : s2_full_way;
      s2_alloc_onehot = s2_way_free ? s2_free_onehot
                      : (s2_way_held[s2_plru_way] && s2_way_open) ? s2_open_onehot
                      : (SF_WAYS'(1) << s2_plru_way);
      s2_hit_rec      = s2_found_way ? '0 : s2_vb_rec;
      s2_victim_tag   = '0;
      s2_victim_rec   = '0;
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        s2_hit_rec = s2_hit_rec | ({REC_W{s2_way_hit[way]}} & s2_way_rec[way]);
        s2_victim_tag = s2_victim_tag | ({TAG_W{s2_alloc_onehot[way]}} & s2_way_tag[way]);
        s2_victim_rec = s2_victim_rec | ({REC_W{s2_alloc_onehot[way]}} & s2_way_rec[way]);
      end
      s2_new_line  = (port == 0) && (s2_op_q == SF_OP_ALLOC) && !s2_found_way && !s2_found_vb;
      s2_touch_way = s2_new_line ? s2_alloc_way : s2_hit_way;
    end

    logic      s2_rec_empty;
    logic      s2_way_we;
    logic      s2_plru_we;
    logic      s2_vb_we;
    logic      s2_vb_insert;
    entry_t    s2_entry;
    vb_entry_t s2_vb_entry;

    assign s2_rec_empty = (s2_rec_q.present == '0) && (s2_rec_q.bridge_state == ST_I);

    // A buffered record stays until its eviction frees it, even when an update empties it,
    // because the eviction still owns the entry.
    always_comb begin
      s2_way_we    = 1'b0;
      s2_plru_we   = 1'b0;
      s2_vb_we     = 1'b0;
      s2_vb_insert = 1'b0;
      s2_entry     = '{valid: !s2_rec_empty, tag: s2_tag, rec: s2_rec_q};
      s2_vb_entry  = '{valid: 1'b1, addr: s2_addr, rec: s2_rec_q};
      case (s2_op_q)
        SF_OP_LOOKUP: begin
          s2_plru_we = s2_found_way;
        end
        SF_OP_ALLOC: begin
          s2_plru_we = !s2_found_vb;
          if (s2_new_line) begin
            s2_way_we = 1'b1;
            s2_entry  = '{valid: 1'b1, tag: s2_tag, rec: '0};
            if (!s2_way_free) begin
              s2_vb_we = 1'b1;
              s2_vb_insert = 1'b1;
              s2_vb_entry = '{
                  valid: 1'b1,
                  addr: '{
                      tag_high: s2_victim_tag[TAG_W-1:SLICE_W],
                      set: s2_set,
                      bank: s2_bank,
                      tag_low: s2_victim_tag[SLICE_W-1:0]
                  },
                  rec: s2_victim_rec
              };
            end
          end
        end
        SF_OP_UPDATE: begin
          s2_way_we = s2_found_way;
          s2_vb_we  = !s2_found_way && s2_found_vb;
        end
        SF_OP_VB_FREE: begin
          s2_vb_we    = s2_found_vb;
          s2_vb_entry = '0;
        end
        default: begin
        end
      endcase
    end

    logic        [ SF_ID_W-1:0] s3_id_q;
    logic                       s3_hit_q;
    acb_sf_rec_t                s3_rec_q;
    logic        [VB_DEPTH-1:0] s3_vb_hit_q;
    logic                       s3_vb_we_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s3_valid_q[port] <= 1'b0;
      end else begin
        s3_valid_q[port] <= s2_valid_q[port];
      end
    end

    always_ff @(posedge clk_i) begin
      if (s2_valid_q[port]) begin
        s3_id_q              <= s2_id_q;
        s3_bank_q[port]      <= s2_bank;
        s3_set_q[port]       <= s2_set;
        s3_hit_q             <= s2_found_way || s2_found_vb;
        s3_rec_q             <= (s2_found_way || s2_found_vb) ? s2_hit_rec : '0;
        s3_way_we_q[port]    <= s2_way_we;
        s3_way_q[port]       <= s2_new_line ? s2_alloc_way : s2_hit_way;
        s3_entry_q[port]     <= s2_entry;
        s3_plru_we_q[port]   <= s2_plru_we;
        s3_plru_q[port]      <= plru_touch(s2_plru, s2_touch_way);
        s3_vb_we_q           <= s2_vb_we;
        s3_vb_insert_q[port] <= s2_vb_insert;
        s3_vb_hit_q          <= s2_vb_hit;
        s3_vb_entry_q[port]  <= s2_vb_entry;
      end
    end

    // stage 3: an allocation that needs a victim and finds the buffer full changes nothing
    assign s3_retry[port]      = s3_valid_q[port] && s3_vb_insert_q[port] && !vb_room;
    assign s3_way_write[port]  = s3_valid_q[port] && s3_way_we_q[port] && !s3_retry[port];
    assign s3_plru_write[port] = s3_valid_q[port] && s3_plru_we_q[port] && !s3_retry[port];
    assign s3_vb_write[port]   = s3_valid_q[port] && s3_vb_we_q && !s3_retry[port];
    assign s3_vb_target[port]  = s3_vb_insert_q[port] ? vb_free_onehot : s3_vb_hit_q;

    // responses three cycles after the request is accepted
    assign rsp_valid_o[port]   = s3_valid_q[port];
    assign rsp_id_o[port]      = s3_id_q;
    assign rsp_hit_o[port]     = s3_hit_q;
    assign rsp_retry_o[port]   = s3_retry[port];
    assign rsp_rec_o[port]     = s3_rec_q;

`ifndef SYNTHESIS
    logic s2_tag_clash;

    always_comb begin
      s2_tag_clash = 1'b0;
      for (int unsigned first = 0; first < SF_WAYS; first++) begin
        for (int unsigned second = first + 1; second < SF_WAYS; second++) begin
          if (s2_way_valid[first] && s2_way_valid[second] &&
              (s2_way_tag[first] == s2_way_tag[second])) begin
            s2_tag_clash = 1'b1;
          end
        end
      end
    end

    `ACB_ASSERT(hit_onehot, s2_valid_q[port] |-> $onehot0({s2_way_hit, s2_vb_hit}))
    `ACB_ASSERT(set_tags_distinct, s2_valid_q[port] |-> !s2_tag_clash)
    `ACB_ASSERT(update_has_record,
                s2_valid_q[port] && (s2_op_q == SF_OP_UPDATE) |-> s2_found_way || s2_found_vb)
    `ACB_ASSERT(free_has_buffered_record,
                s2_valid_q[port] && (s2_op_q == SF_OP_VB_FREE) |-> s2_found_vb)
    `ACB_COVER(forward_one_ahead, s2_valid_q[port] && ((s2_ahead_q & s3_way_write) != '0))
    `ACB_COVER(update_buffered, s2_valid_q[port] && (s2_op_q == SF_OP_UPDATE) && s2_found_vb)
`endif
  end

  // victim buffer
  always_comb begin
    for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
      vb_valid[entry] = vb_q[entry].valid;
    end
  end

  acb_find_first #(
      .N(VB_DEPTH)
  ) u_vb_free (
      .req_i   (~vb_valid),
      .found_o (vb_room),
      .index_o (vb_free_index),
      .onehot_o(vb_free_onehot)
  );

  // different ports never write one entry in the same cycle, since a line has one bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_q <= '0;
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
          if (s3_vb_write[port] && s3_vb_target[port][entry]) begin
            vb_q[entry] <= s3_vb_entry_q[port];
          end
        end
      end
    end
  end

  assign evict_valid_o    = s3_vb_write[0] && s3_vb_insert_q[0];
  assign evict_addr_o     = s3_vb_entry_q[0].addr;
  assign evict_rec_o      = s3_vb_entry_q[0].rec;
  assign evict_vb_index_o = vb_free_index;
  assign vb_busy_o        = vb_valid;

`ifndef SYNTHESIS
  // A bank is busy for at most three cycles in a row and then free for three, and a request
  // waits for at most one older request of every other port.
  localparam int unsigned WAIT_MAX = 2 + PORTS + 3 * ((PORTS - 1) / 3);

  logic vb_clash;
  logic vb_write_clash;
  logic bank_clash;
  logic collision;
  int unsigned wait_cycles[PORTS];

  // Lines stay distinct when every insertion brings a new line and other writes keep theirs,
  // which costs one compare per entry instead of one per pair.
  always_comb begin
    vb_clash = 1'b0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
        if (s3_vb_write[port] && s3_vb_insert_q[port] && vb_q[entry].valid
            && (vb_q[entry].addr == s3_vb_entry_q[port].addr)) begin
          vb_clash = 1'b1;
        end
        if (s3_vb_write[port] && !s3_vb_insert_q[port] && s3_vb_target[port][entry]
            && s3_vb_entry_q[port].valid && (vb_q[entry].addr != s3_vb_entry_q[port].addr)) begin
          vb_clash = 1'b1;
        end
      end
    end
  end

  always_comb begin
    vb_write_clash = 1'b0;
    bank_clash = 1'b0;
    collision = 1'b0;
    for (int unsigned first = 0; first < PORTS; first++) begin
      for (int unsigned second = first + 1; second < PORTS; second++) begin
        if (s3_vb_write[first] && s3_vb_write[second]
            && ((s3_vb_target[first] & s3_vb_target[second]) != '0)) begin
          vb_write_clash = 1'b1;
        end
        if (req_line[first].bank == req_line[second].bank) begin
          bank_clash = bank_clash || (accept[first] && accept[second]);
          collision  = collision || (accept[first] && carry[second])
                                 || (carry[first] && accept[second]);
        end
      end
    end
  end

  // wait of a request that is held, counted from its first cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        wait_cycles[port] <= 0;
      end
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        wait_cycles[port] <= (carry[port] && sweep_done_q) ? wait_cycles[port] + 1 : 0;
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : gen_port_check
    `ACB_ASSERT(wait_bounded, wait_cycles[port] <= WAIT_MAX)
    `ACB_ASSERT(
        req_held,
        carry[port] |=> req_valid_i[port] && $stable(req_addr_i[port]) && $stable(req_op_i[port]))
    `ACB_ASSERT(req_op_known,
                req_valid_i[port] |-> ((port == 0) ?
                (req_op_i[port] inside {SF_OP_LOOKUP, SF_OP_ALLOC, SF_OP_UPDATE, SF_OP_VB_FREE}) :
                (req_op_i[port] inside {SF_OP_LOOKUP, SF_OP_UPDATE, SF_OP_VB_FREE})))
    `ACB_ASSERT(update_peers_in_range,
                req_valid_i[port] && (req_op_i[port] == SF_OP_UPDATE)
                |-> (req_rec_i[port].present & ~PEER_MASK) == '0)
  end

  `ACB_ASSERT(vb_lines_distinct, !vb_clash)
  `ACB_ASSERT(vb_writes_disjoint, !vb_write_clash)
  `ACB_ASSERT(one_read_per_bank, !bank_clash)
  `ACB_ASSERT(evict_into_free_entry, evict_valid_o |-> !vb_valid[vb_free_index])
  `ACB_COVER(evict_seen, evict_valid_o)
  `ACB_COVER(retry_seen, s3_retry[0])
  `ACB_COVER(two_banks_at_once, $countones(accept) > 1)
  `ACB_COVER(bank_collision, collision)
`endif

endmodule
