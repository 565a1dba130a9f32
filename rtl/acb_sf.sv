module acb_sf
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
    parameter int unsigned SF_WAYS = DEF_SF_WAYS,
    parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
    localparam int unsigned VB_W = $clog2(VB_DEPTH)
) (
    input  logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic sweep_done_o,

    // one operation per cycle once ready
    input  logic                          req_valid_i,
    output logic                          req_ready_o,
    input  acb_sf_op_e                    req_op_i,
    input  logic        [LINE_ADDR_W-1:0] req_addr_i,
    input  acb_sf_rec_t                   req_rec_i,
    input  logic        [    SF_ID_W-1:0] req_id_i,

    // in request order, fixed latency
    output logic                      rsp_valid_o,
    output logic        [SF_ID_W-1:0] rsp_id_o,
    output logic                      rsp_hit_o,
    output logic                      rsp_retry_o,
    output acb_sf_rec_t               rsp_rec_o,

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
  localparam int unsigned SET_LSB = 1 + BANK_W;
  localparam int unsigned WAY_W = $clog2(SF_WAYS);
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_LSB - SET_W + 1;
  localparam int unsigned PLRU_W = SF_WAYS - 1;
  localparam logic [PEERS_MAX-1:0] PEER_MASK = PEERS_MAX'((1 << (NUM_SOCKETS - 1)) - 1);

  typedef struct packed {
    logic [TAG_W-2:0]  tag_high;
    logic [SET_W-1:0]  set;
    logic [BANK_W-1:0] bank;
    logic              tag_low;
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

  // stage 3 signals used for forwarding
  logic                       s3_valid_q;
  logic        [ SF_ID_W-1:0] s3_id_q;
  logic        [  BANK_W-1:0] s3_bank_q;
  logic        [   SET_W-1:0] s3_set_q;
  logic                       s3_hit_q;
  acb_sf_rec_t                s3_rec_q;
  logic                       s3_way_we_q;
  logic        [   WAY_W-1:0] s3_way_q;
  entry_t                     s3_entry_q;
  logic                       s3_plru_we_q;
  logic        [  PLRU_W-1:0] s3_plru_q;
  logic                       s3_vb_we_q;
  logic                       s3_vb_insert_q;
  logic        [VB_DEPTH-1:0] s3_vb_hit_q;
  vb_entry_t                  s3_vb_entry_q;
  logic                       s3_retry;
  logic                       s3_way_write;
  logic                       s3_plru_write;
  logic                       s3_vb_write;
  logic        [VB_DEPTH-1:0] s3_vb_target;

  vb_entry_t   [VB_DEPTH-1:0] vb_q;
  logic        [VB_DEPTH-1:0] vb_valid;
  logic                       vb_room;
  logic                       vb_full;
  logic        [    VB_W-1:0] vb_free_index;
  logic        [VB_DEPTH-1:0] vb_free_onehot;

  // stage 0: accept and read the bank
  logic                       accept;
  line_t                      req_line;

  assign req_line = line_t'(req_addr_i);
  assign accept   = req_valid_i && req_ready_o;

  logic   [BANKS-1:0]              bank_read;
  entry_t [BANKS-1:0][SF_WAYS-1:0] bank_entry;
  logic   [BANKS-1:0][ PLRU_W-1:0] bank_plru;
  logic   [BANKS-1:0]              pending;
  logic   [BANKS-1:0][  SET_W-1:0] pending_set;
  logic   [BANKS-1:0]              pending_way_en;
  logic   [BANKS-1:0][  WAY_W-1:0] pending_way;
  entry_t [BANKS-1:0]              pending_entry;
  logic   [BANKS-1:0]              pending_plru_en;
  logic   [BANKS-1:0][ PLRU_W-1:0] pending_plru;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    assign bank_read[bank] = accept && (req_line.bank == BANK_W'(bank));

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
        .read_set_i       (req_line.set),
        .read_entry_o     (bank_entry[bank]),
        .read_plru_o      (bank_plru[bank]),
        .write_set_i      (s3_set_q),
        .write_way_en_i   (s3_way_write && (s3_bank_q == BANK_W'(bank))),
        .write_way_i      (s3_way_q),
        .write_entry_i    (s3_entry_q),
        .write_plru_en_i  (s3_plru_write && (s3_bank_q == BANK_W'(bank))),
        .write_plru_i     (s3_plru_q),
        .pending_o        (pending[bank]),
        .pending_set_o    (pending_set[bank]),
        .pending_way_en_o (pending_way_en[bank]),
        .pending_way_o    (pending_way[bank]),
        .pending_entry_o  (pending_entry[bank]),
        .pending_plru_en_o(pending_plru_en[bank]),
        .pending_plru_o   (pending_plru[bank])
    );
  end

  // a bank holds back one write behind a read, so a second write to a bank with one pending
  // stops new requests for a cycle and lets the pending write drain
  assign req_ready_o = sweep_done_q &&
                       !(s3_valid_q && (s3_way_we_q || s3_plru_we_q) && pending[s3_bank_q]);

  logic                      s1_valid_q;
  acb_sf_op_e                s1_op_q;
  line_t                     s1_addr_q;
  acb_sf_rec_t               s1_rec_q;
  logic        [SF_ID_W-1:0] s1_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_op_q   <= req_op_i;
      s1_addr_q <= req_line;
      s1_rec_q  <= req_rec_i;
      s1_id_q   <= req_id_i;
    end
  end

  // stage 1: tag compare over every way and the victim buffer
  logic        [  BANK_W-1:0] s1_bank;
  logic        [   SET_W-1:0] s1_set;
  logic        [   TAG_W-1:0] s1_tag;
  entry_t      [ SF_WAYS-1:0] s1_entry;
  logic        [  PLRU_W-1:0] s1_plru;
  vb_entry_t   [VB_DEPTH-1:0] s1_vb;
  logic        [ SF_WAYS-1:0] s1_way_valid;
  logic        [ SF_WAYS-1:0] s1_way_hit;
  logic        [VB_DEPTH-1:0] s1_vb_hit;
  acb_sf_rec_t                s1_vb_rec;
  logic                       s1_same_line;
  logic                       s1_same_set;

  logic                       s2_valid_q;
  line_t                      s2_addr_q;

  assign s1_bank = s1_addr_q.bank;
  assign s1_set  = s1_addr_q.set;
  assign s1_tag  = {s1_addr_q.tag_high, s1_addr_q.tag_low};

  // writes not yet in the rams, oldest first
  always_comb begin
    s1_entry = bank_entry[s1_bank];
    s1_plru  = bank_plru[s1_bank];
    if (pending[s1_bank] && (pending_set[s1_bank] == s1_set)) begin
      if (pending_way_en[s1_bank]) begin
        s1_entry[pending_way[s1_bank]] = pending_entry[s1_bank];
      end
      if (pending_plru_en[s1_bank]) begin
        s1_plru = pending_plru[s1_bank];
      end
    end
    if ((s3_bank_q == s1_bank) && (s3_set_q == s1_set)) begin
      if (s3_way_write) begin
        s1_entry[s3_way_q] = s3_entry_q;
      end
      if (s3_plru_write) begin
        s1_plru = s3_plru_q;
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
      s1_vb[entry] = (s3_vb_write && s3_vb_target[entry]) ? s3_vb_entry_q : vb_q[entry];
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      s1_way_valid[way] = s1_entry[way].valid;
      s1_way_hit[way]   = s1_entry[way].valid && (s1_entry[way].tag == s1_tag);
    end
    s1_vb_rec = '0;
    for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
      s1_vb_hit[entry] = s1_vb[entry].valid && (s1_vb[entry].addr == s1_addr_q);
      s1_vb_rec = s1_vb_rec | ({$bits(acb_sf_rec_t) {s1_vb_hit[entry]}} & s1_vb[entry].rec);
    end
  end

  // relation to the operation one ahead, which writes only after this one has read
  assign s1_same_line = s2_valid_q && (s2_addr_q == s1_addr_q);
  assign s1_same_set  = s2_valid_q && (s2_addr_q.bank == s1_bank) && (s2_addr_q.set == s1_set);

  acb_sf_op_e                            s2_op_q;
  acb_sf_rec_t                           s2_rec_q;
  logic        [ SF_ID_W-1:0]            s2_id_q;
  logic        [ SF_WAYS-1:0]            s2_way_valid_q;
  logic        [ SF_WAYS-1:0]            s2_way_hit_q;
  logic        [ SF_WAYS-1:0][TAG_W-1:0] s2_way_tag_q;
  acb_sf_rec_t [ SF_WAYS-1:0]            s2_way_rec_q;
  logic        [  PLRU_W-1:0]            s2_plru_q;
  logic        [VB_DEPTH-1:0]            s2_vb_hit_q;
  acb_sf_rec_t                           s2_vb_rec_q;
  logic                                  s2_same_line_q;
  logic                                  s2_same_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_op_q        <= s1_op_q;
      s2_addr_q      <= s1_addr_q;
      s2_rec_q       <= s1_rec_q;
      s2_id_q        <= s1_id_q;
      s2_way_valid_q <= s1_way_valid;
      s2_way_hit_q   <= s1_way_hit;
      s2_plru_q      <= s1_plru;
      s2_vb_hit_q    <= s1_vb_hit;
      s2_vb_rec_q    <= s1_vb_rec;
      s2_same_line_q <= s1_same_line;
      s2_same_set_q  <= s1_same_set;
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        s2_way_tag_q[way] <= s1_entry[way].tag;
        s2_way_rec_q[way] <= s1_entry[way].rec;
      end
    end
  end

  // stage 2: merge the result of the operation in stage 3, then select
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

  assign s2_bank = s2_addr_q.bank;
  assign s2_set  = s2_addr_q.set;
  assign s2_tag  = {s2_addr_q.tag_high, s2_addr_q.tag_low};

  always_comb begin
    s2_way_valid = s2_way_valid_q;
    s2_way_hit   = s2_way_hit_q;
    s2_way_tag   = s2_way_tag_q;
    s2_way_rec   = s2_way_rec_q;
    s2_plru      = s2_plru_q;
    s2_vb_hit    = s2_vb_hit_q;
    s2_vb_rec    = s2_vb_rec_q;
    if (s3_way_write && s2_same_set_q) begin
      s2_way_valid[s3_way_q] = s3_entry_q.valid;
      s2_way_hit[s3_way_q]   = s3_entry_q.valid && s2_same_line_q;
      s2_way_tag[s3_way_q]   = s3_entry_q.tag;
      s2_way_rec[s3_way_q]   = s3_entry_q.rec;
    end
    if (s3_plru_write && s2_same_set_q) begin
      s2_plru = s3_plru_q;
    end
    // an inserted victim is this line exactly when this line was the way it came from
    for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
      if (s3_vb_write && s3_vb_target[entry]) begin
        s2_vb_hit[entry] = s3_vb_entry_q.valid &&
                           (s3_vb_insert_q ? (s2_same_set_q && s2_way_hit_q[s3_way_q]) :
                                             s2_same_line_q);
        if (s2_vb_hit[entry]) begin
          s2_vb_rec = s3_vb_entry_q.rec;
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

  // hits are one-hot, so records and tags are picked with and-or trees
  always_comb begin
    s2_found_way    = |s2_way_hit;
    s2_found_vb     = |s2_vb_hit;
    s2_hit_way      = way_index(s2_way_hit);
    s2_plru_way     = plru_victim(s2_plru);
    s2_alloc_way    = s2_way_free ? s2_free_way : s2_plru_way;
    s2_alloc_onehot = s2_way_free ? s2_free_onehot : (SF_WAYS'(1) << s2_plru_way);
    s2_hit_rec      = s2_found_way ? '0 : s2_vb_rec;
    s2_victim_tag   = '0;
    s2_victim_rec   = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      s2_hit_rec = s2_hit_rec | ({$bits(acb_sf_rec_t) {s2_way_hit[way]}} & s2_way_rec[way]);
      s2_victim_tag = s2_victim_tag | ({TAG_W{s2_alloc_onehot[way]}} & s2_way_tag[way]);
      s2_victim_rec = s2_victim_rec |
          ({$bits(acb_sf_rec_t) {s2_alloc_onehot[way]}} & s2_way_rec[way]);
    end
    s2_new_line  = (s2_op_q == SF_OP_ALLOC) && !s2_found_way && !s2_found_vb;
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

  always_comb begin
    s2_way_we    = 1'b0;
    s2_plru_we   = 1'b0;
    s2_vb_we     = 1'b0;
    s2_vb_insert = 1'b0;
    s2_entry     = '{valid: !s2_rec_empty, tag: s2_tag, rec: s2_rec_q};
    s2_vb_entry  = '{valid: !s2_rec_empty, addr: s2_addr_q, rec: s2_rec_q};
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
                    tag_high: s2_victim_tag[TAG_W-1:1],
                    set: s2_set,
                    bank: s2_bank,
                    tag_low: s2_victim_tag[0]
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
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_id_q        <= s2_id_q;
      s3_bank_q      <= s2_bank;
      s3_set_q       <= s2_set;
      s3_hit_q       <= s2_found_way || s2_found_vb;
      s3_rec_q       <= (s2_found_way || s2_found_vb) ? s2_hit_rec : '0;
      s3_way_we_q    <= s2_way_we;
      s3_way_q       <= s2_new_line ? s2_alloc_way : s2_hit_way;
      s3_entry_q     <= s2_entry;
      s3_plru_we_q   <= s2_plru_we;
      s3_plru_q      <= plru_touch(s2_plru, s2_touch_way);
      s3_vb_we_q     <= s2_vb_we;
      s3_vb_insert_q <= s2_vb_insert;
      s3_vb_hit_q    <= s2_vb_hit;
      s3_vb_entry_q  <= s2_vb_entry;
    end
  end

  // stage 3: victim buffer, writes and response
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

  assign vb_full       = !vb_room;

  // an allocation that needs a victim and finds the buffer full changes nothing
  assign s3_retry      = s3_valid_q && s3_vb_insert_q && vb_full;
  assign s3_way_write  = s3_valid_q && s3_way_we_q && !s3_retry;
  assign s3_plru_write = s3_valid_q && s3_plru_we_q && !s3_retry;
  assign s3_vb_write   = s3_valid_q && s3_vb_we_q && !s3_retry;
  assign s3_vb_target  = s3_vb_insert_q ? vb_free_onehot : s3_vb_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
        if (s3_vb_write && s3_vb_target[entry]) begin
          vb_q[entry] <= s3_vb_entry_q;
        end
      end
    end
  end

  // responses three cycles after the request is accepted
  assign rsp_valid_o      = s3_valid_q;
  assign rsp_id_o         = s3_id_q;
  assign rsp_hit_o        = s3_hit_q;
  assign rsp_retry_o      = s3_retry;
  assign rsp_rec_o        = s3_rec_q;

  assign evict_valid_o    = s3_vb_write && s3_vb_insert_q;
  assign evict_addr_o     = s3_vb_entry_q.addr;
  assign evict_rec_o      = s3_vb_entry_q.rec;
  assign evict_vb_index_o = vb_free_index;
  assign vb_busy_o        = vb_valid;

`ifndef SYNTHESIS
  logic s2_tag_clash;
  logic vb_clash;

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

  always_comb begin
    vb_clash = 1'b0;
    for (int unsigned first = 0; first < VB_DEPTH; first++) begin
      for (int unsigned second = first + 1; second < VB_DEPTH; second++) begin
        if (vb_q[first].valid && vb_q[second].valid && (vb_q[first].addr == vb_q[second].addr)) begin
          vb_clash = 1'b1;
        end
      end
    end
  end

  `ACB_ASSERT(req_only_when_ready, req_valid_i |-> req_ready_o)
  `ACB_ASSERT(req_op_known,
              req_valid_i |-> (req_op_i inside {SF_OP_LOOKUP, SF_OP_ALLOC, SF_OP_UPDATE}))
  `ACB_ASSERT(update_peers_in_range,
              req_valid_i && (req_op_i == SF_OP_UPDATE) |-> (req_rec_i.present & ~PEER_MASK) == '0)
  `ACB_ASSERT(hit_onehot, s2_valid_q |-> $onehot0({s2_way_hit, s2_vb_hit}))
  `ACB_ASSERT(set_tags_distinct, s2_valid_q |-> !s2_tag_clash)
  `ACB_ASSERT(vb_lines_distinct, !vb_clash)
  `ACB_ASSERT(update_has_record,
              s2_valid_q && (s2_op_q == SF_OP_UPDATE) |-> s2_found_way || s2_found_vb)
  `ACB_ASSERT(evict_into_free_entry, evict_valid_o |-> !vb_valid[vb_free_index])
  `ACB_COVER(evict_seen, evict_valid_o)
  `ACB_COVER(retry_seen, rsp_retry_o)
  `ACB_COVER(forward_one_ahead, s2_valid_q && s2_same_set_q && s3_way_write)
`endif

endmodule
