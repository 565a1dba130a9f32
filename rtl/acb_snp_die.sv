module acb_snp_die
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_ENTRIES = DEF_HT_DEPTH / NUM_SLICES,
    parameter int unsigned DIE_ENTRIES = 4,
    parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
    parameter int unsigned LINE_W = 8,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned HT_INDEX_W = $clog2(HT_ENTRIES),
    localparam int unsigned OWN = DIE_ENTRIES + VB_DEPTH,
    localparam int unsigned OWN_W = $clog2(OWN),
    localparam int unsigned VB_W = $clog2(VB_DEPTH)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [SOCKET_W-1:0] socket_id_i,
    input logic                recovery_done_i,
    input logic [      NP-1:0] fence_i,
    input logic [      NP-1:0] fence_hold_i,

    // snoops from the HN and snoops back from the hold store
    input  logic                          die_snp_valid_i,
    input  acb_msg_t                      die_snp_msg_i,
    output logic                          die_snp_ready_o,
    input  logic                          store_pop_valid_i,
    output logic                          store_pop_ready_o,
    input  acb_opcode_e                   store_pop_opcode_i,
    input  logic        [      TXN_W-1:0] store_pop_txn_i,
    input  logic        [    AGENT_W-1:0] store_pop_agent_i,
    input  logic        [LINE_ADDR_W-1:0] store_pop_addr_i,
    input  logic        [         NP-1:0] store_pop_hold_set_i,

    // snoops set aside, one per cycle
    input  logic                          store_room_i,
    output logic                          store_push_o,
    output acb_opcode_e                   store_push_opcode_o,
    output logic        [      TXN_W-1:0] store_push_txn_o,
    output logic        [    AGENT_W-1:0] store_push_agent_o,
    output logic        [LINE_ADDR_W-1:0] store_push_addr_o,
    output logic        [         NP-1:0] store_push_hold_set_o,
    output logic        [         NP-1:0] store_push_wait_peers_o,
    output logic        [ HT_ENTRIES-1:0] store_push_ht_match_o,
    output logic        [   VB_DEPTH-1:0] store_push_evict_match_o,
    input  logic        [ HT_ENTRIES-1:0] store_ht_line_held_i,

    // home tracker entries
    input  logic [ HT_ENTRIES-1:0][LINE_ADDR_W-1:0] ht_addr_i,
    input  logic [ HT_ENTRIES-1:0]                  ht_hold_i,
    input  logic [ HT_ENTRIES-1:0]                  ht_held_i,
    output logic [ HT_ENTRIES-1:0]                  ht_release_hold_o,
    input  logic [ HT_ENTRIES-1:0][         NP-1:0] ht_hold_set_i,
    input  logic [ HT_ENTRIES-1:0]                  ht_wb_i,
    input  logic [ HT_ENTRIES-1:0]                  ht_wb_data_i,
    input  logic [ HT_ENTRIES-1:0][     PEER_W-1:0] ht_peer_i,
    output logic [ HT_ENTRIES-1:0]                  ht_pin_o,
    output logic [ HT_ENTRIES-1:0]                  ht_snoop_held_o,
    input  logic [ HT_ENTRIES-1:0]                  ht_writeback_i,
    input  logic [ HT_ENTRIES-1:0]                  ht_rmw_i,
    input  logic                                    ht_alloc_valid_i,
    input  logic [ HT_INDEX_W-1:0]                  ht_alloc_index_i,
    input  logic [LINE_ADDR_W-1:0]                  ht_alloc_addr_i,
    input  logic                                    ht_free_valid_i,
    input  logic [ HT_INDEX_W-1:0]                  ht_free_index_i,

    // evictions of the victim buffer
    input  logic [   VB_DEPTH-1:0][LINE_ADDR_W-1:0] evict_addr_i,
    input  logic [   VB_DEPTH-1:0]                  evict_live_i,
    input  logic [   VB_DEPTH-1:0]                  evict_running_i,
    input  logic [   VB_DEPTH-1:0]                  evict_held_i,
    input  logic [   VB_DEPTH-1:0][         NP-1:0] evict_hold_set_i,
    output logic [   VB_DEPTH-1:0]                  evict_release_hold_o,
    input  logic [   VB_DEPTH-1:0]                  evict_answer_i,
    input  logic [   VB_DEPTH-1:0][         NP-1:0] evict_peers_i,
    input  logic [   VB_DEPTH-1:0]                  evict_dirty_i,
    input  logic [   VB_DEPTH-1:0]                  evict_poison_i,
    output logic [DIE_ENTRIES-1:0][LINE_ADDR_W-1:0] die_addr_o,
    output logic [DIE_ENTRIES-1:0]                  die_snooping_o,
    output logic [DIE_ENTRIES-1:0]                  die_held_o,
    // peers each snoop keeps, narrowed by later transactions of its line
    input  logic [DIE_ENTRIES-1:0][         NP-1:0] die_keep_i,

    // gather slots of the entries
    output logic        [DIE_ENTRIES-1:0]             start_o,
    output logic        [DIE_ENTRIES-1:0][    NP-1:0] start_peers_o,
    output acb_opcode_e [DIE_ENTRIES-1:0]             start_opcode_o,
    output logic        [DIE_ENTRIES-1:0]             start_owner_valid_o,
    output logic        [DIE_ENTRIES-1:0][PEER_W-1:0] start_owner_o,
    input  logic        [DIE_ENTRIES-1:0]             done_i,
    input  logic        [DIE_ENTRIES-1:0]             dirty_i,
    input  logic        [DIE_ENTRIES-1:0]             owned_i,
    input  logic        [DIE_ENTRIES-1:0][    NP-1:0] gone_i,
    input  logic        [DIE_ENTRIES-1:0]             poison_i,
    input  logic        [DIE_ENTRIES-1:0]             stray_i,

    // snoop filter answers
    input logic                    sf_rsp_valid_i,
    input logic        [OWN_W-1:0] sf_rsp_index_i,
    input logic                    sf_rsp_hit_i,
    input logic                    sf_rsp_retry_i,
    input acb_sf_rec_t             sf_rsp_rec_i,

    // schedulers, with the record and answer of the picked entry
    output logic        [DIE_ENTRIES-1:0] want_sf_o,
    output logic        [DIE_ENTRIES-1:0] want_resp_o,
    output logic        [DIE_ENTRIES-1:0] lookup_o,
    input  logic                          take_sf_i,
    input  logic        [      OWN_W-1:0] pick_sf_i,
    input  logic                          take_resp_i,
    input  logic        [      OWN_W-1:0] pick_resp_i,
    output acb_sf_rec_t                   record_o,
    output acb_msg_t                      resp_msg_o,
    output logic                          resp_data_o,
    output logic        [     LINE_W-1:0] resp_line_o,
    output logic                          resp_poison_o
);

  `include "acb_assert.svh"

  localparam int unsigned DIE_W = (DIE_ENTRIES > 1) ? $clog2(DIE_ENTRIES) : 1;
  localparam int unsigned EVICT_BASE = HT_ENTRIES + DIE_ENTRIES;
  localparam int unsigned VB_PAD = 1 << VB_W;

  typedef enum logic [3:0] {
    OWN_IDLE,
    DIE_MATCH,
    DIE_WAIT,
    DIE_SF_REQ,
    DIE_SF_WAIT,
    OWN_GATHER,
    OWN_REC_REQ,
    OWN_REC_WAIT,
    DIE_RESP,
    DIE_HOLD
  } own_state_e;

  typedef enum logic [1:0] {
    SOURCE_OWN,
    SOURCE_WB,
    SOURCE_EVICT,
    SOURCE_POISON
  } source_e;

  function automatic logic [NP-1:0] peer_bit(logic [PEER_W-1:0] peer);
    return NP'(1) << peer;
  endfunction

  own_state_e  [DIE_ENTRIES-1:0]                  own_state_q;
  logic        [DIE_ENTRIES-1:0][LINE_ADDR_W-1:0] die_addr_q;
  logic        [        OWN-1:0][LINE_ADDR_W-1:0] own_addr_q;
  acb_msg_t    [DIE_ENTRIES-1:0]                  die_msg_q;
  logic        [DIE_ENTRIES-1:0][ HT_ENTRIES-1:0] die_match_q;
  logic        [DIE_ENTRIES-1:0][ HT_ENTRIES-1:0] die_match;
  source_e     [DIE_ENTRIES-1:0]                  die_source_q;
  logic        [DIE_ENTRIES-1:0][     LINE_W-1:0] die_line_q;
  logic        [DIE_ENTRIES-1:0]                  die_hit_q;
  logic        [DIE_ENTRIES-1:0]                  die_wb_q;
  logic        [DIE_ENTRIES-1:0][     PEER_W-1:0] die_wb_peer_q;
  logic        [DIE_ENTRIES-1:0][         NP-1:0] die_wb_gone_q;
  acb_sf_rec_t [DIE_ENTRIES-1:0]                  die_rec_q;
  logic        [DIE_ENTRIES-1:0][         NP-1:0] die_hold_set_q;
  logic        [DIE_ENTRIES-1:0][         NP-1:0] die_peers_q;
  logic        [DIE_ENTRIES-1:0]                  die_gathered_q;
  logic        [DIE_ENTRIES-1:0]                  die_want_push;
  logic        [DIE_ENTRIES-1:0]                  die_overflow;
  logic        [DIE_ENTRIES-1:0]                  die_answer_held;
  logic        [DIE_ENTRIES-1:0][         NP-1:0] die_wait_peers;
  logic        [DIE_ENTRIES-1:0][   VB_DEPTH-1:0] die_evict_match;
  logic        [DIE_ENTRIES-1:0]                  die_poison;
  logic        [DIE_ENTRIES-1:0]                  die_stray;
  logic        [DIE_ENTRIES-1:0]                  die_dirty;
  logic        [DIE_ENTRIES-1:0]                  die_owned;
  logic        [DIE_ENTRIES-1:0][         NP-1:0] die_gone;
  logic        [DIE_ENTRIES-1:0]                  push_grant_onehot;
  logic        [DIE_ENTRIES-1:0]                  push_grant;
  logic        [      DIE_W-1:0]                  push_die;

  assign own_addr_q = {evict_addr_i, die_addr_q};
  assign die_addr_o = die_addr_q;

  // Writebacks of a line whose snoop has read the record hold their own record read, and with
  // it their release, until the snoop is done. Neither record write is then lost, and a
  // writeback that answers the snoop keeps its line until the answer has been read from it.
  always_comb begin
    ht_pin_o = '0;
    for (int unsigned die = 0; die < DIE_ENTRIES; die++) begin
      if ((own_state_q[die] != OWN_IDLE) && (own_state_q[die] != DIE_MATCH)
          && (own_state_q[die] != DIE_WAIT)) begin
        ht_pin_o = ht_pin_o | (die_match[die] & ht_writeback_i);
      end
    end
  end

  // The HN orders a request of the line behind a held snoop, and the hold outlasts the HN
  // limit, so tracker entries of that line keep their HN request back until the hold ends.
  // The lookup is included because it may end in a hold.
  always_comb begin
    ht_snoop_held_o = store_ht_line_held_i;
    for (int unsigned die = 0; die < DIE_ENTRIES; die++) begin
      if (die_held_o[die]) begin
        ht_snoop_held_o = ht_snoop_held_o | die_match[die];
      end
    end
  end

  // entry activity seen by the evictions of the line
  for (genvar die = 0; die < DIE_ENTRIES; die++) begin : g_activity
    assign die_held_o[die] = (own_state_q[die] == DIE_SF_REQ) || (own_state_q[die] == DIE_SF_WAIT)
                             || (own_state_q[die] == DIE_HOLD) || die_answer_held[die];
    assign die_snooping_o[die] = (own_state_q[die] == DIE_SF_REQ)
                                 || (own_state_q[die] == DIE_SF_WAIT)
                                 || (own_state_q[die] == DIE_HOLD)
                                 || (own_state_q[die] == OWN_GATHER)
                                 || (own_state_q[die] == OWN_REC_REQ)
                                 || (own_state_q[die] == OWN_REC_WAIT);
  end

  // a snoop that found no peer to snoop has no gather results of its own
  for (genvar die = 0; die < DIE_ENTRIES; die++) begin : g_die_result
    assign die_dirty[die]  = die_gathered_q[die] && dirty_i[die];
    assign die_owned[die]  = die_gathered_q[die] && owned_i[die];
    assign die_gone[die]   = die_gathered_q[die] ? gone_i[die] : '0;
    assign die_poison[die] = die_gathered_q[die] && poison_i[die];
    assign die_stray[die]  = die_gathered_q[die] && stray_i[die];
  end

  // Record write of the picked entry. It also goes to a record in the victim buffer, which keeps
  // the entry for its eviction, so a later reader never finds the peers this snoop invalidated.
  logic [DIE_W-1:0] sf_die;

  assign sf_die = DIE_W'(pick_sf_i);

  always_comb begin
    record_o = '0;
    if (die_msg_q[sf_die].opcode == OP_SNP_SHARED) begin
      record_o = die_rec_q[sf_die];
      record_o.present[NP-1:0] = die_rec_q[sf_die].present[NP-1:0] & ~die_gone[sf_die]
                                 & ~die_wb_gone_q[sf_die] & ~(fence_i & ~fence_hold_i);
      record_o.owner_valid = die_rec_q[sf_die].owner_valid && die_owned[sf_die];
      record_o.bridge_state = die_owned[sf_die] ? ST_O : ST_S;
    end
  end

  // answer of the picked entry, with the eviction flags padded to the index range
  logic [ DIE_W-1:0] resp_die;
  logic [VB_PAD-1:0] evict_dirty_pad;
  logic [VB_PAD-1:0] evict_poison_pad;

  assign evict_dirty_pad = VB_PAD'(evict_dirty_i);
  assign evict_poison_pad = VB_PAD'(evict_poison_i);

  assign resp_die = DIE_W'(pick_resp_i);

  always_comb begin
    resp_msg_o            = '0;
    resp_msg_o.opcode     = OP_SNP_RESP;
    resp_msg_o.txn        = die_msg_q[resp_die].txn;
    resp_msg_o.agent      = die_msg_q[resp_die].agent;
    resp_msg_o.addr       = die_msg_q[resp_die].addr;
    resp_msg_o.src_socket = socket_id_i;
    resp_msg_o.dst_socket = socket_id_i;
    resp_msg_o.state      = ST_I;
    resp_data_o           = 1'b0;
    if (die_hit_q[resp_die] && (die_msg_q[resp_die].opcode == OP_SNP_SHARED)
        && (die_source_q[resp_die] != SOURCE_EVICT)) begin
      resp_msg_o.state = die_owned[resp_die] ? ST_O : ST_S;
    end
    case (die_source_q[resp_die])
      SOURCE_OWN: resp_data_o = die_dirty[resp_die];
      SOURCE_WB, SOURCE_POISON: resp_data_o = 1'b1;
      default: resp_data_o = evict_dirty_pad[VB_W'(die_line_q[resp_die]-LINE_W'(EVICT_BASE))];
    endcase
    resp_msg_o.data_follows = resp_data_o;
    resp_msg_o.dirty        = resp_data_o;
  end

  assign resp_line_o = die_line_q[resp_die];

  always_comb begin
    case (die_source_q[resp_die])
      SOURCE_POISON: resp_poison_o = 1'b1;
      SOURCE_OWN: resp_poison_o = die_poison[resp_die] || die_stray[resp_die];
      SOURCE_EVICT:
      resp_poison_o = evict_poison_pad[VB_W'(die_line_q[resp_die]-LINE_W'(EVICT_BASE))];
      default: resp_poison_o = 1'b0;
    endcase
  end

  // intake, with the tracker compare registered and the reduction a cycle later
  logic                       die_free_found;
  logic     [      DIE_W-1:0] die_free;
  logic     [DIE_ENTRIES-1:0] die_idle;
  logic                       die_accept;
  logic     [ HT_ENTRIES-1:0] intake_match;
  logic     [ HT_ENTRIES-1:0] free_mask;
  logic     [ HT_ENTRIES-1:0] alloc_mask;
  // verilator lint_off UNUSEDSIGNAL
  // only the fields an own entry keeps are read
  acb_msg_t                   intake_msg;
  // verilator lint_on UNUSEDSIGNAL
  logic     [         NP-1:0] intake_hold_set;

  for (genvar die = 0; die < DIE_ENTRIES; die++) begin : g_die_idle
    assign die_idle[die] = (own_state_q[die] == OWN_IDLE);
  end

  // outputs not needed here are left open
  // verilator lint_off PINCONNECTEMPTY
  acb_find_first #(
      .N(DIE_ENTRIES)
  ) u_die_free (
      .req_i   (die_idle),
      .found_o (die_free_found),
      .index_o (die_free),
      .onehot_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // snoops whose hold has ended come back ahead of new ones
  assign store_pop_ready_o = die_free_found;
  assign die_snp_ready_o   = die_free_found && !store_pop_valid_i;
  assign die_accept        = (store_pop_valid_i || die_snp_valid_i) && die_free_found;

  always_comb begin
    intake_msg      = die_snp_msg_i;
    intake_hold_set = fence_hold_i;
    if (store_pop_valid_i) begin
      intake_msg        = '0;
      intake_msg.opcode = store_pop_opcode_i;
      intake_msg.txn    = store_pop_txn_i;
      intake_msg.agent  = store_pop_agent_i;
      intake_msg.addr   = store_pop_addr_i;
      intake_hold_set   = store_pop_hold_set_i;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < HT_ENTRIES; entry++) begin
      free_mask[entry]    = ht_free_valid_i && (ht_free_index_i == HT_INDEX_W'(entry));
      intake_match[entry] = (ht_addr_i[entry] == intake_msg.addr);
    end
  end

  // Allocations are registered before they reach the match vectors, which keeps the home
  // tracker's request path off the compare. In the cycle after an allocation the new entry's bit
  // is taken from the registered address, so the vectors read as if compared at once.
  logic                   alloc_valid_q;
  logic [ HT_INDEX_W-1:0] alloc_index_q;
  logic [LINE_ADDR_W-1:0] alloc_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_index_q <= '0;
    end else begin
      alloc_valid_q <= ht_alloc_valid_i;
      alloc_index_q <= ht_alloc_index_i;
    end
  end

  always_ff @(posedge clk_i) begin
    alloc_addr_q <= ht_alloc_addr_i;
  end

  always_comb begin
    for (int unsigned entry = 0; entry < HT_ENTRIES; entry++) begin
      alloc_mask[entry] = alloc_valid_q && (alloc_index_q == HT_INDEX_W'(entry));
    end
  end

  for (genvar die = 0; die < DIE_ENTRIES; die++) begin : g_match
    assign die_match[die] = (die_match_q[die] & ~alloc_mask)
                            | (alloc_mask & {HT_ENTRIES{alloc_addr_q == die_addr_q[die]}});
  end

  // one snoop per cycle is set aside, and only while the store has room
  logic push_found;

  acb_find_first #(
      .N(DIE_ENTRIES)
  ) u_push_pick (
      .req_i   (die_want_push),
      .found_o (push_found),
      .index_o (push_die),
      .onehot_o(push_grant_onehot)
  );

  assign store_push_o             = push_found && store_room_i;
  assign push_grant               = push_grant_onehot & {DIE_ENTRIES{store_room_i}};

  assign store_push_opcode_o      = die_msg_q[push_die].opcode;
  assign store_push_txn_o         = die_msg_q[push_die].txn;
  assign store_push_agent_o       = die_msg_q[push_die].agent;
  assign store_push_addr_o        = own_addr_q[push_die];
  assign store_push_hold_set_o    = die_hold_set_q[push_die];
  assign store_push_wait_peers_o  = die_wait_peers[push_die];
  assign store_push_ht_match_o    = die_match[push_die];
  assign store_push_evict_match_o = die_evict_match[push_die];

  // A snoop that would be set aside while the store is full goes on without its hold. The held
  // transactions of its line that it waits for lose theirs a cycle later, which keeps the wide
  // match reductions off the next-state logic of the tracker and the evictions.
  logic [HT_ENTRIES-1:0] ht_release_d;
  logic [  VB_DEPTH-1:0] evict_release_d;

  assign die_overflow = die_want_push & {DIE_ENTRIES{!store_room_i}};

  always_comb begin
    ht_release_d    = '0;
    evict_release_d = '0;
    for (int unsigned die = 0; die < DIE_ENTRIES; die++) begin
      if (die_overflow[die]) begin
        ht_release_d    = ht_release_d | (die_match[die] & ht_held_i);
        evict_release_d = evict_release_d | (die_evict_match[die] & evict_held_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ht_release_hold_o    <= '0;
      evict_release_hold_o <= '0;
    end else begin
      ht_release_hold_o    <= ht_release_d;
      evict_release_hold_o <= evict_release_d;
    end
  end

  // entry state
  for (genvar own = 0; own < DIE_ENTRIES; own++) begin : g_die
    localparam int unsigned SLOT = HT_ENTRIES + own;
    localparam logic [OWN_W-1:0] ME = OWN_W'(own);

    own_state_e                  state_d;
    logic       [        NP-1:0] peers;
    logic                        sf_event;
    logic                        evict_running;
    logic                        evict_answer;
    logic       [      VB_W-1:0] evict_index;
    logic                        hold_any;
    logic                        held_any;
    logic                        evict_held_any;
    logic       [        NP-1:0] answer_peers;
    logic                        answer_held;
    logic                        proceed;
    logic                        held_now;
    logic                        hold_over;
    logic       [        NP-1:0] ht_common;
    logic       [        NP-1:0] evict_common;
    logic                        wb_any;
    logic                        wb_ready;
    logic                        wb_owner;
    logic       [HT_INDEX_W-1:0] wb_index;
    logic       [    PEER_W-1:0] wb_peer;

    assign sf_event = sf_rsp_valid_i && (sf_rsp_index_i == ME);

    // live view of the tracker entries and evictions on the same line
    always_comb begin
      hold_any = |(die_match[own] & ht_hold_i);
      held_any = |(die_match[own] & ht_held_i);
      // A peer that a tracker entry or an eviction of the line arrived without is not held for
      // here, unless this snoop waits for that tracker entry rather than the entry for the snoop.
      for (int unsigned p = 0; p < NP; p++) begin
        ht_common[p] = 1'b1;
        for (int unsigned entry = 0; entry < HT_ENTRIES; entry++) begin
          if (die_match[own][entry] && !ht_hold_i[entry] && !ht_hold_set_i[entry][p]) begin
            ht_common[p] = 1'b0;
          end
        end
      end
      wb_any   = |(die_match[own] & ht_wb_i);
      wb_ready = |(die_match[own] & ht_wb_data_i);
      wb_index = '0;
      wb_peer  = '0;
      for (int unsigned entry = 0; entry < HT_ENTRIES; entry++) begin
        if (die_match[own][entry] && ht_wb_i[entry]) begin
          wb_index = wb_index | HT_INDEX_W'(entry);
          wb_peer  = wb_peer | ht_peer_i[entry];
        end
      end
      evict_running  = 1'b0;
      evict_answer   = 1'b0;
      evict_held_any = 1'b0;
      evict_common   = '1;
      answer_peers   = '0;
      evict_index    = '0;
      die_evict_match[own] = '0;
      for (int unsigned evict = 0; evict < VB_DEPTH; evict++) begin
        if (own_addr_q[DIE_ENTRIES+evict] == own_addr_q[own]) begin
          die_evict_match[own][evict] = evict_live_i[evict];
          if (evict_live_i[evict]) begin
            evict_common = evict_common & evict_hold_set_i[evict];
          end
          if (evict_running_i[evict]) begin
            evict_running = 1'b1;
          end
          if (evict_held_i[evict]) begin
            evict_held_any = 1'b1;
          end
          if (evict_answer_i[evict]) begin
            evict_answer = 1'b1;
            evict_index  = VB_W'(evict);
            answer_peers = evict_peers_i[evict];
          end
        end
      end
      // A writeback whose peer is no longer the owner was overtaken by an earlier snoop, and
      // its data may be older than the line, so it never answers.
      wb_owner = die_wb_q[own] && sf_rsp_hit_i && sf_rsp_rec_i.owner_valid
                 && (sf_rsp_rec_i.owner == die_wb_peer_q[own]);
      if (die_msg_q[own].opcode == OP_SNP_SHARED) begin
        peers = (sf_rsp_rec_i.owner_valid && !wb_owner) ? peer_bit(sf_rsp_rec_i.owner) : '0;
      end else begin
        peers = sf_rsp_rec_i.present[NP-1:0] & ~(wb_owner ? peer_bit(die_wb_peer_q[own]) : '0);
      end
    end

    assign proceed = !hold_any && !evict_running && (!wb_any || wb_ready)
                     && ((die_match[own] & ht_rmw_i) == '0);
    assign held_now = (sf_rsp_rec_i.present[NP-1:0] & fence_hold_i & die_hold_set_q[own]) != '0;
    // an answer from an eviction's buffer waits on the record that eviction read
    assign answer_held = (answer_peers & fence_hold_i & die_hold_set_q[own]) != '0;
    assign die_answer_held[own] = (own_state_q[own] == DIE_WAIT) && evict_answer && answer_held;
    assign hold_over = (die_rec_q[own].present[NP-1:0] & die_hold_set_q[own] & fence_hold_i) == '0;

    // a snoop that waits for a hold, its own or a transaction's of its line, is set aside
    assign die_want_push[own] = ((own_state_q[own] == DIE_HOLD) && !hold_over)
                                || ((own_state_q[own] == DIE_WAIT) && evict_answer && answer_held)
                                || ((own_state_q[own] == DIE_WAIT) && !evict_answer && !proceed
                                    && (held_any || evict_held_any));
    assign die_wait_peers[own] = (own_state_q[own] == DIE_HOLD)
                                 ? (die_rec_q[own].present[NP-1:0] & die_hold_set_q[own])
                                 : (answer_peers & die_hold_set_q[own]);

    always_comb begin
      state_d = own_state_q[own];
      case (own_state_q[own])
        OWN_IDLE: begin
          if (die_accept && (die_free == DIE_W'(own))) begin
            state_d = DIE_MATCH;
          end
        end
        DIE_MATCH: begin
          state_d = DIE_WAIT;
        end
        DIE_WAIT: begin
          if (evict_answer && (!answer_held || !store_room_i)) begin
            state_d = DIE_RESP;
          end else if (evict_answer) begin
            if (push_grant[own]) begin
              state_d = OWN_IDLE;
            end
          end else if (proceed) begin
            state_d = DIE_SF_REQ;
          end else if (push_grant[own]) begin
            state_d = OWN_IDLE;
          end
        end
        DIE_SF_REQ: begin
          if (take_sf_i && (pick_sf_i == ME)) begin
            state_d = DIE_SF_WAIT;
          end
        end
        DIE_SF_WAIT: begin
          if (sf_event && sf_rsp_retry_i) begin
            state_d = DIE_SF_REQ;
          end else if (sf_event && sf_rsp_hit_i && held_now) begin
            state_d = DIE_HOLD;
          end else if (sf_event && sf_rsp_hit_i) begin
            state_d = (peers != '0) ? OWN_GATHER : OWN_REC_REQ;
          end else if (sf_event) begin
            state_d = DIE_RESP;
          end
        end
        // set aside while the hold runs, and looked up again afterwards
        DIE_HOLD: begin
          if (hold_over || !store_room_i) begin
            state_d = (die_peers_q[own] != '0) ? OWN_GATHER : OWN_REC_REQ;
          end else if (push_grant[own]) begin
            state_d = OWN_IDLE;
          end
        end
        OWN_GATHER: begin
          if (done_i[own]) begin
            state_d = OWN_REC_REQ;
          end
        end
        OWN_REC_REQ: begin
          if (take_sf_i && (pick_sf_i == ME)) begin
            state_d = OWN_REC_WAIT;
          end
        end
        OWN_REC_WAIT: begin
          if (sf_event) begin
            state_d = DIE_RESP;
          end
        end
        DIE_RESP: begin
          if (take_resp_i && (pick_resp_i == ME)) begin
            state_d = OWN_IDLE;
          end
        end
        default: begin
          state_d = OWN_IDLE;
        end
      endcase
    end

    always_ff @(posedge clk_i) begin
      if (die_accept && (die_free == DIE_W'(own))) begin
        die_msg_q[own]      <= intake_msg;
        die_addr_q[own]     <= intake_msg.addr;
        die_hold_set_q[own] <= intake_hold_set;
        die_match_q[own]    <= intake_match;
        die_source_q[own]   <= SOURCE_OWN;
        die_line_q[own]     <= LINE_W'(SLOT);
        die_hit_q[own]      <= 1'b0;
        die_gathered_q[own] <= 1'b0;
        die_wb_q[own]       <= 1'b0;
        die_wb_gone_q[own]  <= '0;
        die_rec_q[own]      <= '0;
      end else begin
        die_match_q[own] <= die_match[own] & ~free_mask;
        die_hold_set_q[own] <= die_hold_set_q[own] & die_keep_i[own]
                               & ((own_state_q[own] == DIE_MATCH) ? (ht_common & evict_common) : '1);
      end
      if (die_overflow[own]) begin
        die_hold_set_q[own] <= '0;
      end
      if ((own_state_q[own] == DIE_WAIT) && (state_d == DIE_RESP)) begin
        die_source_q[own] <= SOURCE_EVICT;
        die_line_q[own]   <= LINE_W'(EVICT_BASE) + LINE_W'(evict_index);
      end
      if ((own_state_q[own] == DIE_WAIT) && (state_d == DIE_SF_REQ)) begin
        die_wb_q[own]      <= wb_any;
        die_wb_peer_q[own] <= wb_peer;
        if (wb_any) begin
          die_line_q[own] <= '0;
          die_line_q[own][HT_INDEX_W-1:0] <= wb_index;
        end
      end
      if ((own_state_q[own] == DIE_SF_WAIT) && sf_event && !sf_rsp_retry_i) begin
        die_hit_q[own]   <= sf_rsp_hit_i;
        die_rec_q[own]   <= sf_rsp_rec_i;
        die_peers_q[own] <= peers;
        // the writeback's peer answers I, so it leaves the record like a snooped peer
        die_wb_gone_q[own] <= wb_owner ? peer_bit(die_wb_peer_q[own]) : '0;
        if (!sf_rsp_hit_i) begin
          die_source_q[own] <= recovery_done_i ? SOURCE_OWN : SOURCE_POISON;
        end else if (wb_owner) begin
          die_source_q[own] <= SOURCE_WB;
        end
      end
      if (start_o[own]) begin
        die_gathered_q[own] <= 1'b1;
      end
      // a peer's dirty copy wins over the writeback buffer
      if ((own_state_q[own] == OWN_GATHER) && done_i[own] && dirty_i[own]) begin
        die_source_q[own] <= SOURCE_OWN;
        die_line_q[own]   <= LINE_W'(SLOT);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        own_state_q[own] <= OWN_IDLE;
      end else begin
        own_state_q[own] <= state_d;
      end
    end

    assign start_o[own] = ((own_state_q[own] == DIE_SF_WAIT) || (own_state_q[own] == DIE_HOLD))
                          && (state_d == OWN_GATHER);
    assign start_peers_o[own] = (own_state_q[own] == DIE_HOLD) ? die_peers_q[own] : peers;
    assign start_owner_valid_o[own] = (own_state_q[own] == DIE_HOLD) ? die_rec_q[own].owner_valid
                                                                     : sf_rsp_rec_i.owner_valid;
    assign start_owner_o[own] = (own_state_q[own] == DIE_HOLD) ? die_rec_q[own].owner
                                                               : sf_rsp_rec_i.owner;
    assign start_opcode_o[own] = (die_msg_q[own].opcode == OP_SNP_SHARED) ? OP_SNP_SHARED
                                                                          : OP_SNP_UNIQUE;
    assign want_sf_o[own] = (own_state_q[own] == DIE_SF_REQ)
                            || ((own_state_q[own] == OWN_REC_REQ) && die_hit_q[own]);
    assign want_resp_o[own] = (own_state_q[own] == DIE_RESP);
    assign lookup_o[own] = (own_state_q[own] == DIE_SF_REQ);

`ifndef SYNTHESIS
    `ACB_ASSERT(
        die_hold_for_fenced,
        (own_state_q[own] == DIE_HOLD) |-> ((die_rec_q[own].present[NP-1:0] & fence_i) != '0))
`endif
  end

endmodule
