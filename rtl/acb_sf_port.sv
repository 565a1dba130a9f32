module acb_sf_port
  import acb_pkg::*;
#(
    parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
    parameter int unsigned SF_WAYS = DEF_SF_WAYS,
    parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
    parameter int unsigned PORTS = 2,
    parameter int unsigned PORT = 0,
    parameter int unsigned PIN_IDS = DEF_HT_DEPTH / NUM_SLICES,
    localparam int unsigned BANKS = SF_BANKS_PER_SLICE,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned SETS = SF_ENTRIES / (SF_BANKS * SF_WAYS),
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = $clog2(SF_WAYS),
    localparam int unsigned TAG_W = LINE_ADDR_W - BANK_W - SET_W,
    localparam int unsigned PLRU_W = SF_WAYS - 1,
    localparam int unsigned ENTRY_W = 2 + TAG_W + $bits(acb_sf_rec_t),
    localparam int unsigned VB_ENTRY_W = 1 + LINE_ADDR_W + $bits(acb_sf_rec_t)
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // stage 0, registered when accepted
    // peers whose lines are held after a fence, displaced last
    input logic [PEERS_MAX-1:0] hold_i,

    input logic                          accept_i,
    input acb_sf_op_e                    req_op_i,
    input logic                          req_read_i,
    input logic                          req_pin_i,
    input logic        [      WAY_W-1:0] req_pin_way_i,
    input logic        [LINE_ADDR_W-1:0] req_addr_i,
    input acb_sf_rec_t                   req_rec_i,
    input logic        [    SF_ID_W-1:0] req_id_i,
    input logic        [      BANKS-1:0] req_bank_onehot_i,
    input logic        [    SF_WAYS-1:0] req_pending_way_i,
    input logic                          req_pending_plru_i,
    input logic        [      PORTS-1:0] req_write_match_i,
    input logic        [      PORTS-1:0] req_write_same_i,
    input logic        [   VB_DEPTH-1:0] req_vb_hit_i,

    // bank read data and held writes
    input logic [BANKS-1:0][SF_WAYS-1:0][ENTRY_W-1:0] bank_entry_i,
    input logic [BANKS-1:0][ PLRU_W-1:0]              bank_plru_i,
    input logic [BANKS-1:0][ENTRY_W-1:0]              pending_entry_i,
    input logic [BANKS-1:0][ PLRU_W-1:0]              pending_plru_i,

    // stages 2 and 3 of every port
    input logic [PORTS-1:0]                  s2_valid_i,
    input logic [PORTS-1:0][LINE_ADDR_W-1:0] s2_addr_i,
    input logic [PORTS-1:0]                  s3_way_write_i,
    input logic [PORTS-1:0][      WAY_W-1:0] s3_way_i,
    input logic [PORTS-1:0][    ENTRY_W-1:0] s3_entry_i,
    input logic [PORTS-1:0]                  s3_plru_write_i,
    input logic [PORTS-1:0][     PLRU_W-1:0] s3_plru_i,
    input logic [PORTS-1:0]                  s3_vb_write_i,
    input logic [PORTS-1:0]                  s3_vb_insert_i,
    input logic [PORTS-1:0][ VB_ENTRY_W-1:0] s3_vb_entry_i,
    input logic [PORTS-1:0][   VB_DEPTH-1:0] s3_vb_target_i,

    input acb_sf_rec_t [VB_DEPTH-1:0] vb_rec_i,

    // this port's stages
    output logic                   s2_valid_o,
    output logic [LINE_ADDR_W-1:0] s2_addr_o,
    output logic                   s3_valid_o,
    output logic [     BANK_W-1:0] s3_bank_o,
    output logic [      SET_W-1:0] s3_set_o,
    output logic                   s3_way_we_o,
    output logic [      WAY_W-1:0] s3_way_o,
    output logic                   s3_pin_take_o,
    output logic [    ENTRY_W-1:0] s3_entry_o,
    output logic                   s3_plru_we_o,
    output logic [     PLRU_W-1:0] s3_plru_o,
    output logic                   s3_vb_we_o,
    output logic                   s3_vb_insert_o,
    output logic                   s3_vb_held_o,
    output logic [ VB_ENTRY_W-1:0] s3_vb_entry_o,
    output logic [   VB_DEPTH-1:0] s3_vb_hit_o,

    output logic        [SF_ID_W-1:0] rsp_id_o,
    output logic                      rsp_hit_o,
    output acb_sf_rec_t               rsp_rec_o
);

  `include "acb_assert.svh"

  localparam int unsigned REC_W = $bits(acb_sf_rec_t);
  localparam int unsigned VB_GROUP = 64;
  localparam int unsigned VB_GROUPS = (VB_DEPTH + VB_GROUP - 1) / VB_GROUP;

  typedef struct packed {
    logic [TAG_W-SLICE_W-1:0] tag_high;
    logic [SET_W-1:0]         set;
    logic [BANK_W-1:0]        bank;
    logic [SLICE_W-1:0]       tag_low;
  } line_t;

  typedef struct packed {
    logic             valid;
    logic             pin;
    logic [TAG_W-1:0] tag;
    acb_sf_rec_t      rec;
  } entry_t;

  typedef struct packed {
    logic        valid;
    line_t       addr;
    acb_sf_rec_t rec;
  } vb_entry_t;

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

  entry_t    [PORTS-1:0] s3_entry;
  vb_entry_t [PORTS-1:0] s3_vb_entry;
  line_t     [PORTS-1:0] s2_addr;

  always_comb begin
    for (int unsigned other = 0; other < PORTS; other++) begin
      s3_entry[other]    = entry_t'(s3_entry_i[other]);
      s3_vb_entry[other] = vb_entry_t'(s3_vb_entry_i[other]);
      s2_addr[other]     = line_t'(s2_addr_i[other]);
    end
  end

  // stage 1 registers
  logic                       s1_valid_q;
  acb_sf_op_e                 s1_op_q;
  logic                       s1_read_q;
  logic                       s1_pin_q;
  logic        [   WAY_W-1:0] s1_pin_way_q;
  line_t                      s1_addr_q;
  logic        [   BANKS-1:0] s1_bank_onehot_q;
  logic        [ SF_WAYS-1:0] s1_pending_way_q;
  logic                       s1_pending_plru_q;
  logic        [   PORTS-1:0] s1_write_match_q;
  logic        [   PORTS-1:0] s1_write_same_q;
  logic        [VB_DEPTH-1:0] s1_vb_hit_q;
  acb_sf_rec_t                s1_rec_q;
  logic        [ SF_ID_W-1:0] s1_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      s1_op_q           <= req_op_i;
      s1_read_q         <= req_read_i;
      s1_pin_q          <= req_pin_i;
      s1_pin_way_q      <= req_pin_way_i;
      s1_addr_q         <= line_t'(req_addr_i);
      s1_bank_onehot_q  <= req_bank_onehot_i;
      s1_pending_way_q  <= req_pending_way_i;
      s1_pending_plru_q <= req_pending_plru_i;
      s1_write_match_q  <= req_write_match_i;
      s1_write_same_q   <= req_write_same_i;
      s1_vb_hit_q       <= req_vb_hit_i;
      s1_rec_q          <= req_rec_i;
      s1_id_q           <= req_id_i;
    end
  end

  // stage 1: tag compare over every way, first half of the buffer match reduction
  logic   [ BANK_W-1:0] s1_bank;
  logic   [  SET_W-1:0] s1_set;
  logic   [  TAG_W-1:0] s1_tag;
  entry_t [SF_WAYS-1:0] s1_held_entry;
  entry_t [SF_WAYS-1:0] s1_entry;
  logic   [ PLRU_W-1:0] s1_plru;
  logic   [SF_WAYS-1:0] s1_held_hit;
  logic   [SF_WAYS-1:0] s1_way_valid;
  logic   [SF_WAYS-1:0] s1_way_hit;
  logic                 s1_same_line;
  logic   [  PORTS-1:0] s1_ahead;

  assign s1_bank = s1_addr_q.bank;
  assign s1_set  = s1_addr_q.set;
  assign s1_tag  = {s1_addr_q.tag_high, s1_addr_q.tag_low};

  // rams with the writes they still hold, then the write of stage 3
  entry_t              s1_pending_entry;
  logic   [PLRU_W-1:0] s1_pending_plru;

  always_comb begin
    s1_held_entry    = '0;
    s1_plru          = '0;
    s1_pending_entry = '0;
    s1_pending_plru  = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      s1_held_entry = s1_held_entry |
          ({(SF_WAYS * ENTRY_W) {s1_bank_onehot_q[bank]}} & bank_entry_i[bank]);
      s1_plru = s1_plru | ({PLRU_W{s1_bank_onehot_q[bank]}} & bank_plru_i[bank]);
      s1_pending_entry = s1_pending_entry |
          ({ENTRY_W{s1_bank_onehot_q[bank]}} & pending_entry_i[bank]);
      s1_pending_plru = s1_pending_plru | ({PLRU_W{s1_bank_onehot_q[bank]}} & pending_plru_i[bank]);
    end
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      if (s1_pending_way_q[way]) begin
        s1_held_entry[way] = s1_pending_entry;
      end
    end
    if (s1_pending_plru_q) begin
      s1_plru = s1_pending_plru;
    end
    s1_entry = s1_held_entry;
    for (int unsigned other = 0; other < PORTS; other++) begin
      if (s1_write_match_q[other] && s3_way_write_i[other]) begin
        s1_entry[s3_way_i[other]] = s3_entry[other];
      end
      if (s1_write_match_q[other] && s3_plru_write_i[other]) begin
        s1_plru = s3_plru_i[other];
      end
    end
  end

  // The tags are compared before the write of stage 3 is merged. That write is this line exactly
  // when its operation has this line, which stage 0 compared.
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      s1_held_hit[way]  = s1_read_q && s1_held_entry[way].valid && (s1_held_entry[way].tag == s1_tag);
      s1_way_valid[way] = s1_read_q && s1_entry[way].valid;
    end
    s1_way_hit = s1_held_hit;
    for (int unsigned other = 0; other < PORTS; other++) begin
      if (s1_write_match_q[other] && s3_way_write_i[other]) begin
        s1_way_hit[s3_way_i[other]] = s1_read_q && s3_entry[other].valid && s1_write_same_q[other];
      end
    end
  end

  // the match vector holds the buffer as it was at the start of this cycle
  logic        [VB_GROUPS-1:0] s1_vb_group_found;
  acb_sf_rec_t [VB_GROUPS-1:0] s1_vb_group_rec;

  always_comb begin
    for (int unsigned group = 0; group < VB_GROUPS; group++) begin
      s1_vb_group_found[group] = 1'b0;
      s1_vb_group_rec[group]   = '0;
      for (int unsigned slot = 0; slot < VB_GROUP; slot++) begin
        if (group * VB_GROUP + slot < VB_DEPTH) begin
          s1_vb_group_found[group] = s1_vb_group_found[group] | s1_vb_hit_q[group*VB_GROUP+slot];
          s1_vb_group_rec[group] = s1_vb_group_rec[group]
              | ({REC_W{s1_vb_hit_q[group*VB_GROUP+slot]}} & vb_rec_i[group*VB_GROUP+slot]);
        end
      end
    end
  end

  // A buffer write of stage 3 concerns this line when it updates or frees this line, or when it
  // inserts the victim taken from the way where this line was.
  logic                       s1_vb_override;
  logic                       s1_vb_override_hit;
  acb_sf_rec_t                s1_vb_override_rec;
  logic        [VB_DEPTH-1:0] s1_vb_hit;

  always_comb begin
    s1_vb_override     = 1'b0;
    s1_vb_override_hit = 1'b0;
    s1_vb_override_rec = '0;
    s1_vb_hit          = s1_vb_hit_q;
    for (int unsigned other = 0; other < PORTS; other++) begin
      if (s1_write_match_q[other] && s3_vb_write_i[other]) begin
        if (s3_vb_insert_i[other] && s1_held_hit[s3_way_i[other]]) begin
          s1_vb_override     = 1'b1;
          s1_vb_override_hit = 1'b1;
          s1_vb_override_rec = s3_vb_entry[other].rec;
          s1_vb_hit          = s3_vb_target_i[other];
        end else if (!s3_vb_insert_i[other] && s1_write_same_q[other]) begin
          s1_vb_override     = 1'b1;
          s1_vb_override_hit = s3_vb_entry[other].valid;
          s1_vb_override_rec = s3_vb_entry[other].rec;
          if (!s3_vb_entry[other].valid) begin
            s1_vb_hit = '0;
          end
        end
      end
    end
  end

  // relation to the operation one ahead in the same set, which writes only after this one read
  always_comb begin
    s1_same_line = 1'b0;
    for (int unsigned other = 0; other < PORTS; other++) begin
      s1_ahead[other] = s2_valid_i[other] && (s2_addr[other].bank == s1_bank)
                        && (s2_addr[other].set == s1_set);
      if (s1_ahead[other] && (s2_addr[other] == s1_addr_q)) begin
        s1_same_line = 1'b1;
      end
    end
  end

  // stage 2 registers
  logic                                   s2_valid_q;
  acb_sf_op_e                             s2_op_q;
  line_t                                  s2_addr_q;
  acb_sf_rec_t                            s2_rec_q;
  logic        [  SF_ID_W-1:0]            s2_id_q;
  logic        [  SF_WAYS-1:0]            s2_way_valid_q;
  logic        [  SF_WAYS-1:0]            s2_way_hit_q;
  logic        [  SF_WAYS-1:0]            s2_way_pin_q;
  logic                                   s2_pin_q;
  logic        [    WAY_W-1:0]            s2_pin_way_q;
  logic        [  SF_WAYS-1:0][TAG_W-1:0] s2_way_tag_q;
  acb_sf_rec_t [  SF_WAYS-1:0]            s2_way_rec_q;
  logic        [   PLRU_W-1:0]            s2_plru_q;
  logic        [VB_GROUPS-1:0]            s2_vb_group_found_q;
  acb_sf_rec_t [VB_GROUPS-1:0]            s2_vb_group_rec_q;
  logic                                   s2_vb_override_q;
  logic                                   s2_vb_override_hit_q;
  acb_sf_rec_t                            s2_vb_override_rec_q;
  logic        [ VB_DEPTH-1:0]            s2_vb_hit_q;
  logic                                   s2_same_line_q;
  logic        [    PORTS-1:0]            s2_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_op_q              <= s1_op_q;
      s2_addr_q            <= s1_addr_q;
      s2_rec_q             <= s1_rec_q;
      s2_id_q              <= s1_id_q;
      s2_way_valid_q       <= s1_way_valid;
      s2_way_hit_q         <= s1_way_hit;
      s2_pin_q             <= s1_pin_q;
      s2_pin_way_q         <= s1_pin_way_q;
      s2_plru_q            <= s1_plru;
      s2_vb_group_found_q  <= s1_vb_group_found;
      s2_vb_group_rec_q    <= s1_vb_group_rec;
      s2_vb_override_q     <= s1_vb_override;
      s2_vb_override_hit_q <= s1_vb_override_hit;
      s2_vb_override_rec_q <= s1_vb_override_rec;
      s2_vb_hit_q          <= s1_vb_hit;
      s2_same_line_q       <= s1_same_line;
      s2_ahead_q           <= s1_ahead;
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        s2_way_tag_q[way] <= s1_entry[way].tag;
        s2_way_pin_q[way] <= s1_way_valid[way] && s1_entry[way].pin;
        s2_way_rec_q[way] <= s1_entry[way].rec;
      end
    end
  end

  assign s2_valid_o = s2_valid_q;
  assign s2_addr_o  = s2_addr_q;

  // stage 2: second half of the buffer reduction, merge of the operation in stage 3, select
  logic        [  BANK_W-1:0]            s2_bank;
  logic        [   SET_W-1:0]            s2_set;
  logic        [   TAG_W-1:0]            s2_tag;
  logic        [ SF_WAYS-1:0]            s2_way_valid;
  logic        [ SF_WAYS-1:0]            s2_way_hit;
  logic        [ SF_WAYS-1:0]            s2_way_pin;
  logic        [ SF_WAYS-1:0][TAG_W-1:0] s2_way_tag;
  acb_sf_rec_t [ SF_WAYS-1:0]            s2_way_rec;
  logic        [  PLRU_W-1:0]            s2_plru;
  logic                                  s2_found_vb;
  acb_sf_rec_t                           s2_vb_rec;
  logic        [VB_DEPTH-1:0]            s2_vb_hit;

  assign s2_bank = s2_addr_q.bank;
  assign s2_set  = s2_addr_q.set;
  assign s2_tag  = {s2_addr_q.tag_high, s2_addr_q.tag_low};

  always_comb begin
    s2_way_valid = s2_way_valid_q;
    s2_way_hit   = s2_way_hit_q;
    s2_way_pin   = s2_way_pin_q;
    s2_way_tag   = s2_way_tag_q;
    s2_way_rec   = s2_way_rec_q;
    s2_plru      = s2_plru_q;
    s2_vb_hit    = s2_vb_hit_q;
    s2_found_vb  = |s2_vb_group_found_q;
    s2_vb_rec    = '0;
    for (int unsigned group = 0; group < VB_GROUPS; group++) begin
      s2_vb_rec = s2_vb_rec | s2_vb_group_rec_q[group];
    end
    if (s2_vb_override_q) begin
      s2_found_vb = s2_vb_override_hit_q;
      s2_vb_rec   = s2_vb_override_rec_q;
    end
    for (int unsigned other = 0; other < PORTS; other++) begin
      if (s2_ahead_q[other] && s3_way_write_i[other]) begin
        s2_way_valid[s3_way_i[other]] = s3_entry[other].valid;
        s2_way_hit[s3_way_i[other]]   = s3_entry[other].valid && s2_same_line_q;
        s2_way_pin[s3_way_i[other]]   = s3_entry[other].valid && s3_entry[other].pin;
        s2_way_tag[s3_way_i[other]]   = s3_entry[other].tag;
        s2_way_rec[s3_way_i[other]]   = s3_entry[other].rec;
      end
      if (s2_ahead_q[other] && s3_plru_write_i[other]) begin
        s2_plru = s3_plru_i[other];
      end
      // buffer writes of other sets hold other lines and change no hit here
      if (s2_ahead_q[other] && s3_vb_write_i[other]) begin
        if (s3_vb_insert_i[other] && s2_way_hit_q[s3_way_i[other]]) begin
          s2_found_vb = 1'b1;
          s2_vb_rec   = s3_vb_entry[other].rec;
          s2_vb_hit   = s3_vb_target_i[other];
        end else if (!s3_vb_insert_i[other] && s2_same_line_q) begin
          s2_found_vb = s3_vb_entry[other].valid;
          s2_vb_rec   = s3_vb_entry[other].rec;
          if (!s3_vb_entry[other].valid) begin
            s2_vb_hit = '0;
          end
        end
      end
    end
  end

  logic                      s2_found_way;
  logic        [  WAY_W-1:0] s2_hit_way;
  acb_sf_rec_t               s2_hit_rec;
  logic                      s2_way_free;
  logic        [  WAY_W-1:0] s2_free_way;
  logic        [SF_WAYS-1:0] s2_free_onehot;
  logic        [  WAY_W-1:0] s2_plru_way;
  logic        [SF_WAYS-1:0] s2_way_held;
  logic                      s2_way_open;
  logic                      s2_way_loose;
  logic        [  WAY_W-1:0] s2_loose_way;
  logic        [SF_WAYS-1:0] s2_loose_onehot;
  logic                      s2_plru_pick;
  logic                      s2_hit_held;
  logic                      s2_hit_pinned;
  logic        [SF_WAYS-1:0] s2_target_onehot;
  logic                      s2_pin_take;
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
      s2_way_held[way] = (s2_way_rec[way].present & hold_i) != '0;
    end
  end

  // a pinned way is never a victim, and at most SF_WAYS - 1 are pinned
  acb_find_first #(
      .N(SF_WAYS)
  ) u_open_way (
      .req_i   (~s2_way_held & ~s2_way_pin),
      .found_o (s2_way_open),
      .index_o (s2_open_way),
      .onehot_o(s2_open_onehot)
  );

  acb_find_first #(
      .N(SF_WAYS)
  ) u_loose_way (
      .req_i   (~s2_way_pin),
      .found_o (s2_way_loose),
      .index_o (s2_loose_way),
      .onehot_o(s2_loose_onehot)
  );

  // hits are one-hot, so records and tags are picked with and-or trees
  always_comb begin
    s2_found_way    = |s2_way_hit;
    s2_hit_way      = way_index(s2_way_hit);
    s2_plru_way     = plru_victim(s2_plru);
    // a record of a held peer is displaced only when every unpinned way holds one
    s2_plru_pick    = !s2_way_pin[s2_plru_way] && (!s2_way_held[s2_plru_way] || !s2_way_open);
    s2_full_way     = s2_plru_pick ? s2_plru_way : s2_way_open ? s2_open_way : s2_loose_way;
    s2_alloc_way    = s2_way_free ? s2_free_way : s2_full_way;
    s2_alloc_onehot = s2_way_free ? s2_free_onehot
                    : s2_plru_pick ? (SF_WAYS'(1) << s2_plru_way)
                    : s2_way_open ? s2_open_onehot : s2_loose_onehot;
    s2_hit_rec      = s2_found_way ? '0 : s2_vb_rec;
    s2_victim_tag   = '0;
    s2_victim_rec   = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      s2_hit_rec = s2_hit_rec | ({REC_W{s2_way_hit[way]}} & s2_way_rec[way]);
      s2_victim_tag = s2_victim_tag | ({TAG_W{s2_alloc_onehot[way]}} & s2_way_tag[way]);
      s2_victim_rec = s2_victim_rec | ({REC_W{s2_alloc_onehot[way]}} & s2_way_rec[way]);
    end
    s2_new_line  = (PORT == 0) && (s2_op_q == SF_OP_ALLOC) && !s2_found_way && !s2_found_vb;
    s2_touch_way = s2_new_line ? s2_alloc_way : s2_hit_way;
  end

  // A read pins its way unless that way would be the last unpinned one of the set, is pinned
  // already or holds a record of a held peer, which keeps a held read from taking a way.
  always_comb begin
    s2_hit_held      = s2_found_way && ((s2_hit_rec.present & hold_i) != '0);
    s2_hit_pinned    = (s2_way_hit & s2_way_pin) != '0;
    s2_target_onehot = s2_new_line ? s2_alloc_onehot : s2_way_hit;
    s2_pin_take      = (PORT == 0) && (s2_op_q == SF_OP_ALLOC) && (32'(s2_id_q) < PIN_IDS)
                       && !s2_found_vb && (s2_found_way || s2_new_line) && !s2_hit_held
                       && !s2_hit_pinned && ((s2_way_pin | s2_target_onehot) != '1);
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
    s2_entry     = '{valid: !s2_rec_empty, pin: 1'b0, tag: s2_tag, rec: s2_rec_q};
    s2_vb_entry  = '{valid: 1'b1, addr: s2_addr_q, rec: s2_rec_q};
    case (s2_op_q)
      SF_OP_LOOKUP: begin
        s2_plru_we = s2_found_way;
      end
      SF_OP_ALLOC: begin
        s2_plru_we = !s2_found_vb;
        if (s2_found_way && s2_pin_take) begin
          s2_way_we = 1'b1;
          s2_entry  = '{valid: 1'b1, pin: 1'b1, tag: s2_tag, rec: s2_hit_rec};
        end
        if (s2_new_line) begin
          s2_way_we = 1'b1;
          s2_entry  = '{valid: 1'b1, pin: s2_pin_take, tag: s2_tag, rec: '0};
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
      // the read's own update writes its pinned way blind and clears the pin
      SF_OP_UPDATE: begin
        s2_way_we = s2_found_way || s2_pin_q;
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

  // stage 3 registers
  logic                      s3_valid_q;
  logic        [SF_ID_W-1:0] s3_id_q;
  logic                      s3_hit_q;
  acb_sf_rec_t               s3_rec_q;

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
      s3_bank_o      <= s2_bank;
      s3_set_o       <= s2_set;
      s3_hit_q       <= s2_found_way || s2_found_vb || s2_pin_q;
      s3_rec_q       <= s2_pin_q ? s2_rec_q : (s2_found_way || s2_found_vb) ? s2_hit_rec : '0;
      s3_way_we_o    <= s2_way_we;
      s3_way_o       <= s2_pin_q ? s2_pin_way_q : s2_new_line ? s2_alloc_way : s2_hit_way;
      s3_pin_take_o  <= s2_pin_take;
      s3_entry_o     <= s2_entry;
      s3_plru_we_o   <= s2_plru_we;
      s3_plru_o      <= plru_touch(s2_plru, s2_touch_way);
      s3_vb_we_o     <= s2_vb_we;
      s3_vb_insert_o <= s2_vb_insert;
      s3_vb_held_o   <= (s2_alloc_onehot & s2_way_held) != '0;
      s3_vb_hit_o    <= s2_vb_hit;
      s3_vb_entry_o  <= s2_vb_entry;
    end
  end

  assign s3_valid_o = s3_valid_q;
  assign rsp_id_o   = s3_id_q;
  assign rsp_hit_o  = s3_hit_q;
  assign rsp_rec_o  = s3_rec_q;

`ifndef SYNTHESIS
  logic        s2_tag_clash;
  acb_sf_rec_t s2_vb_rec_check;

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

  // the record of the staged reduction against a read of the buffer through the final vector
  always_comb begin
    s2_vb_rec_check = '0;
    for (int unsigned entry = 0; entry < VB_DEPTH; entry++) begin
      s2_vb_rec_check = s2_vb_rec_check | ({REC_W{s2_vb_hit[entry]}} & vb_rec_i[entry]);
    end
    for (int unsigned other = 0; other < PORTS; other++) begin
      if (s3_vb_write_i[other] && ((s3_vb_target_i[other] & s2_vb_hit) != '0)) begin
        s2_vb_rec_check = s3_vb_entry[other].rec;
      end
    end
  end

  `ACB_ASSERT(hit_onehot, s2_valid_q |-> $onehot0({s2_way_hit, s2_vb_hit}))
  `ACB_ASSERT(vb_found_staged, s2_valid_q |-> s2_found_vb == (s2_vb_hit != '0))
  `ACB_ASSERT(vb_rec_staged, s2_valid_q && s2_found_vb |-> s2_vb_rec == s2_vb_rec_check)
  `ACB_ASSERT(set_tags_distinct, s2_valid_q |-> !s2_tag_clash)
  `ACB_ASSERT(update_has_record,
              s2_valid_q && (s2_op_q == SF_OP_UPDATE) |-> s2_found_way || s2_found_vb || s2_pin_q)
  `ACB_ASSERT(pin_only_update, s2_valid_q && s2_pin_q |-> (s2_op_q == SF_OP_UPDATE) && !s2_found_vb)
  `ACB_ASSERT(victim_not_pinned,
              s2_valid_q && s2_new_line && !s2_way_free
              |-> s2_way_loose && ((s2_alloc_onehot & s2_way_pin) == '0))
  `ACB_ASSERT(set_not_all_pinned,
              s2_valid_q |-> (s2_way_pin | (s2_pin_take ? s2_target_onehot : '0)) != '1)
  `ACB_ASSERT(pinned_way_keeps_line,
              s2_valid_q && s2_way_we && !s2_pin_q && ((s2_target_onehot & s2_way_pin) != '0)
              |-> s2_found_way)
  // only the read that pinned a way updates it, because the home entry keeps the line's other work back
  `ACB_ASSERT(update_of_pin_by_its_read,
              s2_valid_q && (s2_op_q == SF_OP_UPDATE) && !s2_pin_q |-> (s2_way_hit & s2_way_pin) == '0)
  `ACB_ASSERT(free_has_buffered_record, s2_valid_q && (s2_op_q == SF_OP_VB_FREE) |-> s2_found_vb)
  `ACB_COVER(forward_one_ahead, s2_valid_q && ((s2_ahead_q & s3_way_write_i) != '0))
  `ACB_COVER(update_buffered, s2_valid_q && (s2_op_q == SF_OP_UPDATE) && s2_found_vb)
  `ACB_COVER(update_pinned_blind, s2_valid_q && s2_pin_q)
  `ACB_COVER(last_way_unpinned,
             s2_valid_q && s2_new_line && !s2_pin_take && ((s2_way_pin | s2_target_onehot) == '1))
  `ACB_COVER(insert_seen_in_stage_1,
             s1_valid_q && s1_vb_override && s1_vb_override_hit && (s1_vb_hit != s1_vb_hit_q))
`endif

endmodule
