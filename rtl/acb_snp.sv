module acb_snp
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_DEPTH = DEF_HT_DEPTH,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    parameter int unsigned DIE_ENTRIES = 4,
    parameter int unsigned HOLD_SNOOPS = 16,
    parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
    parameter int unsigned SEQ_ID_W = 8,
    parameter int unsigned LINE_W = 8,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned HT_ENTRIES = HT_DEPTH / NUM_SLICES,
    localparam int unsigned HT_INDEX_W = $clog2(HT_ENTRIES),
    localparam int unsigned OWN = DIE_ENTRIES + VB_DEPTH,
    localparam int unsigned OWN_W = $clog2(OWN),
    localparam int unsigned VB_W = $clog2(VB_DEPTH),
    localparam int unsigned BANKS = 3
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [SOCKET_W-1:0] socket_id_i,
    input logic                recovery_done_i,
    input logic [      NP-1:0] fence_i,
    input logic [      NP-1:0] fence_hold_i,
    input logic [WAIT_CLASSES-1:0]                   step_i,
    input logic [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps_i,
    output logic                                     expire_valid_o,
    output logic [          NP-1:0]                  expire_peers_o,
    output logic [ LINE_ADDR_W-1:0]                  expire_addr_o,
    output logic [       TXN_W-1:0]                  expire_txn_o,
    output logic                                     poison_valid_o,
    output logic [      PEER_W-1:0]                  poison_peer_o,
    output logic [ LINE_ADDR_W-1:0]                  poison_addr_o,

    // gather jobs from the home tracker, one slot per tracker entry
    input  logic                                 job_valid_i,
    input  logic        [HT_INDEX_W-1:0]         job_index_i,
    input  logic        [        NP-1:0]         job_peers_i,
    input  acb_opcode_e                          job_opcode_i,
    input  logic                                 job_owner_valid_i,
    input  logic        [    PEER_W-1:0]         job_owner_i,
    output logic        [HT_ENTRIES-1:0]         gather_done_o,
    output logic        [HT_ENTRIES-1:0]         gather_dirty_o,
    output logic        [HT_ENTRIES-1:0]         gather_owned_o,
    output logic        [HT_ENTRIES-1:0][NP-1:0] gather_gone_o,
    output logic        [HT_ENTRIES-1:0]         gather_poison_o,

    // home tracker entries, as seen by home-node snoops
    input  logic [ HT_ENTRIES-1:0][LINE_ADDR_W-1:0] ht_addr_i,
    input  logic [ HT_ENTRIES-1:0]                  ht_hold_i,
    input  logic [ HT_ENTRIES-1:0]                  ht_held_i,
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

    // snoops to the peers and their answers
    output logic     [   NP-1:0]             link_snp_valid_o,
    output acb_msg_t [   NP-1:0]             link_snp_msg_o,
    input  logic     [   NP-1:0]             link_snp_ready_i,
    input  logic     [   NP-1:0]             link_rsp_valid_i,
    input  acb_msg_t [   NP-1:0]             link_rsp_msg_i,
    output logic     [   NP-1:0]             link_idle_o,
    output logic     [HT_ENTRIES+OWN-1:0][NP-1:0] data_wait_o,
    input  logic     [BANKS-1:0]             written_valid_i,
    input  logic     [BANKS-1:0][LINE_W-1:0] written_line_i,

    // home node
    input  logic                   die_snp_valid_i,
    input  acb_msg_t               die_snp_msg_i,
    output logic                   die_snp_ready_o,
    input  logic     [     NP-1:0] die_rsp_valid_i,
    input  acb_msg_t [     NP-1:0] die_rsp_msg_i,
    output logic                   die_req_valid_o,
    output acb_msg_t               die_req_msg_o,
    input  logic                   die_req_ready_i,
    output logic                   die_rsp_valid_o,
    output acb_msg_t               die_rsp_msg_o,
    input  logic                   die_rsp_ready_i,
    output logic                   lb_read_valid_o,
    input  logic                   lb_read_ready_i,
    output logic     [ LINE_W-1:0] lb_read_line_o,
    output logic     [AGENT_W-1:0] lb_read_agent_o,
    output logic     [  TXN_W-1:0] lb_read_txn_o,
    output logic                   lb_read_poison_o,

    // snoop filter
    output logic                          sf_req_valid_o,
    input  logic                          sf_req_ready_i,
    output acb_sf_op_e                    sf_req_op_o,
    output logic        [LINE_ADDR_W-1:0] sf_req_addr_o,
    output acb_sf_rec_t                   sf_req_rec_o,
    output logic        [      OWN_W-1:0] sf_req_index_o,
    input  logic                          sf_rsp_valid_i,
    input  logic        [      OWN_W-1:0] sf_rsp_index_i,
    input  logic                          sf_rsp_hit_i,
    input  logic                          sf_rsp_retry_i,
    input  acb_sf_rec_t                   sf_rsp_rec_i,
    input  logic                          sf_evict_valid_i,
    input  logic        [LINE_ADDR_W-1:0] sf_evict_addr_i,
    // verilator lint_off UNUSEDSIGNAL
    // an eviction reads its record again once it owns the line
    input  acb_sf_rec_t                   sf_evict_rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [       VB_W-1:0] sf_evict_vb_index_i,

    // sequencer: evictions use the second lookup port
    output logic                   seq_lookup_valid_o,
    output logic [   SEQ_ID_W-1:0] seq_lookup_id_o,
    output logic [LINE_ADDR_W-1:0] seq_lookup_addr_o,
    input  logic                   seq_result_valid_i,
    input  logic [   SEQ_ID_W-1:0] seq_result_id_i,
    input  logic                   seq_result_owner_i,
    input  logic                   seq_wake_valid_i,
    input  logic [   SEQ_ID_W-1:0] seq_wake_id_i,
    output logic                   seq_release_valid_o,
    output logic [   SEQ_ID_W-1:0] seq_release_id_o
);

  `include "acb_assert.svh"

  localparam int unsigned ENTRIES = HT_ENTRIES + OWN;
  localparam int unsigned DIE_W = (DIE_ENTRIES > 1) ? $clog2(DIE_ENTRIES) : 1;
  localparam int unsigned DIE_BASE = HT_ENTRIES;
  localparam int unsigned EVICT_BASE = HT_ENTRIES + DIE_ENTRIES;

  typedef enum logic [4:0] {
    OWN_IDLE,
    DIE_MATCH,
    DIE_WAIT,
    DIE_SF_REQ,
    DIE_SF_WAIT,
    OWN_GATHER,
    OWN_REC_REQ,
    OWN_REC_WAIT,
    DIE_RESP,
    EVICT_LOOKUP,
    EVICT_PARKED,
    EVICT_READY,
    EVICT_SF_REQ,
    EVICT_SF_WAIT,
    EVICT_HN_REQ,
    EVICT_HN_WAIT,
    EVICT_HN_DATA,
    EVICT_HN_COMP,
    DIE_HOLD,
    EVICT_HOLD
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

  // gather slots, tracker slots first and own entries after them
  logic        [    ENTRIES-1:0]                  start;
  logic        [    ENTRIES-1:0][         NP-1:0] start_peers;
  acb_opcode_e [    ENTRIES-1:0]                  start_opcode;
  logic        [    ENTRIES-1:0]                  start_owner_valid;
  logic        [    ENTRIES-1:0][     PEER_W-1:0] start_owner;
  logic        [    ENTRIES-1:0]                  poison;
  logic        [    ENTRIES-1:0]                  done;
  logic        [    ENTRIES-1:0]                  dirty;
  logic        [    ENTRIES-1:0]                  owned;
  logic        [    ENTRIES-1:0][         NP-1:0] gone;
  logic        [    ENTRIES-1:0][LINE_ADDR_W-1:0] slot_addr;
  logic        [    ENTRIES-1:0]                  hn_wait;
  logic        [    ENTRIES-1:0]                  hn_expire;

  // own entries
  own_state_e  [        OWN-1:0]                  own_state_q;
  logic        [        OWN-1:0][LINE_ADDR_W-1:0] own_addr_q;
  acb_msg_t    [DIE_ENTRIES-1:0]                  die_msg_q;
  logic        [DIE_ENTRIES-1:0][ HT_ENTRIES-1:0] die_match_q;
  source_e     [DIE_ENTRIES-1:0]                  die_source_q;
  logic        [DIE_ENTRIES-1:0][     LINE_W-1:0] die_line_q;
  logic        [DIE_ENTRIES-1:0]                  die_hit_q;
  logic        [DIE_ENTRIES-1:0]                  die_keep_rec_q;
  logic        [DIE_ENTRIES-1:0]                  die_wb_q;
  logic        [DIE_ENTRIES-1:0][     PEER_W-1:0] die_wb_peer_q;
  acb_sf_rec_t [DIE_ENTRIES-1:0]                  die_rec_q;
  logic        [DIE_ENTRIES-1:0][         NP-1:0] die_hold_set_q;
  logic        [DIE_ENTRIES-1:0]                  die_want_push;
  logic        [DIE_ENTRIES-1:0]                  die_answer_held;
  logic        [DIE_ENTRIES-1:0][         NP-1:0] die_wait_peers;
  logic        [DIE_ENTRIES-1:0][   VB_DEPTH-1:0] die_evict_match;
  logic        [DIE_ENTRIES-1:0][         NP-1:0] die_peers_q;
  logic        [DIE_ENTRIES-1:0]                  die_poison;
  logic        [DIE_ENTRIES-1:0]                  die_gathered_q;
  logic        [DIE_ENTRIES-1:0]                  die_dirty;
  logic        [DIE_ENTRIES-1:0]                  die_owned;
  logic        [DIE_ENTRIES-1:0][         NP-1:0] die_gone;
  logic        [   VB_DEPTH-1:0]                  evict_dirty_q;
  logic        [   VB_DEPTH-1:0]                  evict_poison_q;
  acb_sf_rec_t [   VB_DEPTH-1:0]                  evict_rec_q;
  logic        [   VB_DEPTH-1:0][         NP-1:0] evict_hold_set_q;
  logic        [   VB_DEPTH-1:0]                  evict_held;
  logic        [   VB_DEPTH-1:0][LINE_ADDR_W-1:0] evict_addr;
  logic        [   VB_DEPTH-1:0][    AGENT_W-1:0] evict_hn_agent_q;
  logic        [   VB_DEPTH-1:0][      TXN_W-1:0] evict_hn_txn_q;
  logic        [   VB_DEPTH-1:0]                  late_q;
  logic        [   VB_DEPTH-1:0]                  late_data_q;

  // snoops set aside while they wait for a hold
  logic                                           store_room;
  logic                                           store_push;
  logic        [DIE_ENTRIES-1:0]                  push_grant_onehot;
  logic        [DIE_ENTRIES-1:0]                  push_grant;
  logic        [      DIE_W-1:0]                  push_die;
  logic                                           store_pop_valid;
  logic                                           store_pop_ready;
  acb_opcode_e                                    store_pop_opcode;
  logic        [      TXN_W-1:0]                  store_pop_txn;
  logic        [    AGENT_W-1:0]                  store_pop_agent;
  logic        [LINE_ADDR_W-1:0]                  store_pop_addr;
  logic        [         NP-1:0]                  store_pop_hold_set;
  logic        [ HT_ENTRIES-1:0]                  store_ht_line_held;
  logic        [   VB_DEPTH-1:0]                  store_evict_line_held;

  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_slot_addr
    if (slot < HT_ENTRIES) begin : g_ht
      assign slot_addr[slot] = ht_addr_i[slot];
    end else begin : g_own_addr
      assign slot_addr[slot] = own_addr_q[slot-HT_ENTRIES];
    end
  end

  acb_snp_gather #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .SLOTS      (ENTRIES),
      .SHARED     (HT_ENTRIES),
      .SLICE      (SLICE),
      .LINE_W     (LINE_W)
  ) u_gather (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .socket_id_i     (socket_id_i),
      .fence_i         (fence_i),
      .step_i          (step_i),
      .steps_i         (steps_i),
      .expire_valid_o  (expire_valid_o),
      .expire_peers_o  (expire_peers_o),
      .expire_addr_o   (expire_addr_o),
      .expire_txn_o    (expire_txn_o),
      .start_i         (start),
      .start_peers_i   (start_peers),
      .start_opcode_i  (start_opcode),
      .slot_addr_i     (slot_addr),
      .hn_wait_i       (hn_wait),
      .hn_expire_o     (hn_expire),
      .start_owner_valid_i(start_owner_valid),
      .start_owner_i   (start_owner),
      .link_snp_valid_o(link_snp_valid_o),
      .link_snp_msg_o  (link_snp_msg_o),
      .link_snp_ready_i(link_snp_ready_i),
      .link_rsp_valid_i(link_rsp_valid_i),
      .link_rsp_msg_i  (link_rsp_msg_i),
      .link_idle_o     (link_idle_o),
      .data_wait_o     (data_wait_o),
      .written_valid_i (written_valid_i),
      .written_line_i  (written_line_i),
      .done_o          (done),
      .dirty_o         (dirty),
      .owned_o         (owned),
      .gone_o          (gone),
      .poison_o        (poison),
      .poison_valid_o  (poison_valid_o),
      .poison_peer_o   (poison_peer_o),
      .poison_addr_o   (poison_addr_o)
  );

  // Writebacks of a line whose snoop has read the record hold their own record read, and with
  // it their release, until the snoop is done. Neither record write is then lost, and a
  // writeback that answers the snoop keeps its line until the answer has been read from it.
  always_comb begin
    ht_pin_o = '0;
    for (int unsigned die = 0; die < DIE_ENTRIES; die++) begin
      if ((own_state_q[die] != OWN_IDLE) && (own_state_q[die] != DIE_MATCH)
          && (own_state_q[die] != DIE_WAIT)) begin
        ht_pin_o = ht_pin_o | (die_match_q[die] & ht_writeback_i);
      end
    end
  end

  // The HN orders a request of the line behind a held snoop, and the hold outlasts the HN
  // limit, so tracker entries of that line keep their HN request back until the hold ends.
  // The lookup is included because it may end in a hold.
  always_comb begin
    ht_snoop_held_o = store_ht_line_held;
    for (int unsigned die = 0; die < DIE_ENTRIES; die++) begin
      if ((own_state_q[die] == DIE_SF_REQ) || (own_state_q[die] == DIE_SF_WAIT)
          || (own_state_q[die] == DIE_HOLD) || die_answer_held[die]) begin
        ht_snoop_held_o = ht_snoop_held_o | die_match_q[die];
      end
    end
  end

  // a snoop that found no peer to snoop has no gather results of its own
  for (genvar die = 0; die < DIE_ENTRIES; die++) begin : g_die_result
    assign die_dirty[die] = die_gathered_q[die] && dirty[DIE_BASE+die];
    assign die_owned[die] = die_gathered_q[die] && owned[DIE_BASE+die];
    assign die_gone[die]  = die_gathered_q[die] ? gone[DIE_BASE+die] : '0;
    assign die_poison[die] = die_gathered_q[die] && poison[DIE_BASE+die];
  end

  for (genvar slot = 0; slot < HT_ENTRIES; slot++) begin : g_job
    assign hn_wait[slot]      = 1'b0;
    assign start[slot]        = job_valid_i && (job_index_i == HT_INDEX_W'(slot));
    assign start_peers[slot]  = job_peers_i;
    assign start_opcode[slot] = job_opcode_i;
    assign start_owner_valid[slot] = job_owner_valid_i;
    assign start_owner[slot] = job_owner_i;
  end

  assign gather_done_o  = done[HT_ENTRIES-1:0];
  assign gather_dirty_o = dirty[HT_ENTRIES-1:0];
  assign gather_owned_o = owned[HT_ENTRIES-1:0];
  assign gather_gone_o  = gone[HT_ENTRIES-1:0];
  assign gather_poison_o = poison[HT_ENTRIES-1:0];

  // shared requests of the own entries
  logic [  OWN-1:0] want_sf;
  logic [  OWN-1:0] want_resp;
  logic [  OWN-1:0] want_hn_req;
  logic [  OWN-1:0] want_hn_data;
  logic             pick_sf_valid;
  logic [OWN_W-1:0] pick_sf;
  logic             pick_resp_valid;
  logic [OWN_W-1:0] pick_resp;
  logic             pick_hn_req_valid;
  logic [OWN_W-1:0] pick_hn_req;
  logic             pick_hn_data_valid;
  logic [OWN_W-1:0] pick_hn_data;
  logic             take_sf;
  logic             take_resp;
  logic             take_hn_req;
  logic             take_hn_data;
  logic             resp_data;

  logic [OWN-1:0] grant_sf;
  logic [OWN-1:0] grant_resp;
  logic [OWN-1:0] grant_hn_req;
  logic [OWN-1:0] grant_hn_data;

  acb_rr_pick #(
      .N(OWN)
  ) u_sf_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_sf),
      .take_i  (take_sf),
      .valid_o (pick_sf_valid),
      .index_o (pick_sf),
      .onehot_o(grant_sf)
  );

  acb_rr_pick #(
      .N(OWN)
  ) u_resp_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_resp),
      .take_i  (take_resp),
      .valid_o (pick_resp_valid),
      .index_o (pick_resp),
      .onehot_o(grant_resp)
  );

  acb_rr_pick #(
      .N(OWN)
  ) u_hn_req_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_hn_req),
      .take_i  (take_hn_req),
      .valid_o (pick_hn_req_valid),
      .index_o (pick_hn_req),
      .onehot_o(grant_hn_req)
  );

  acb_rr_pick #(
      .N(OWN)
  ) u_hn_data_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_hn_data),
      .take_i  (take_hn_data),
      .valid_o (pick_hn_data_valid),
      .index_o (pick_hn_data),
      .onehot_o(grant_hn_data)
  );

  // snoop filter requests; an eviction releases its line when its buffer free is accepted
  logic                          sf_valid_q;
  acb_sf_op_e                    sf_op_q;
  logic        [LINE_ADDR_W-1:0] sf_addr_q;
  acb_sf_rec_t                   sf_rec_q;
  logic        [      OWN_W-1:0] sf_index_q;
  acb_sf_op_e                    sf_op;
  acb_sf_rec_t                   sf_rec;
  logic                          sf_release;
  logic        [      DIE_W-1:0] sf_die;

  assign sf_die = DIE_W'(pick_sf);

  always_comb begin
    sf_op  = SF_OP_UPDATE;
    sf_rec = '0;
    if ((own_state_q[pick_sf] == DIE_SF_REQ) || (own_state_q[pick_sf] == EVICT_SF_REQ)) begin
      sf_op = SF_OP_LOOKUP;
    end else if (pick_sf >= OWN_W'(DIE_ENTRIES)) begin
      sf_op = SF_OP_VB_FREE;
    end else if ((pick_sf < OWN_W'(DIE_ENTRIES))
                 && (die_msg_q[sf_die].opcode == OP_SNP_SHARED)) begin
      sf_rec                 = die_rec_q[sf_die];
      sf_rec.present[NP-1:0] = die_rec_q[sf_die].present[NP-1:0] & ~die_gone[sf_die]
                               & ~(fence_i & ~fence_hold_i);
      sf_rec.owner_valid     = die_rec_q[sf_die].owner_valid && die_owned[sf_die];
      sf_rec.bridge_state    = die_owned[sf_die] ? ST_O : ST_S;
    end
  end

  assign take_sf = pick_sf_valid && (!sf_valid_q || sf_req_ready_i);
  assign sf_release = sf_valid_q && sf_req_ready_i && (sf_op_q == SF_OP_VB_FREE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sf_valid_q <= 1'b0;
      sf_index_q <= '0;
      sf_op_q    <= SF_OP_LOOKUP;
    end else if (take_sf) begin
      sf_valid_q <= 1'b1;
      sf_index_q <= pick_sf;
      sf_op_q    <= sf_op;
    end else if (sf_req_ready_i) begin
      sf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_sf) begin
      sf_addr_q <= own_addr_q[pick_sf];
      sf_rec_q  <= sf_rec;
    end
  end

  assign sf_req_valid_o = sf_valid_q;
  assign sf_req_op_o = sf_op_q;
  assign sf_req_addr_o = sf_addr_q;
  assign sf_req_rec_o = sf_rec_q;
  assign sf_req_index_o = sf_index_q;
  assign seq_release_valid_o = sf_release;
  assign seq_release_id_o = SEQ_ID_W'(HT_ENTRIES) + SEQ_ID_W'(sf_index_q) - SEQ_ID_W'(DIE_ENTRIES);

  // answers to home-node snoops, with data through the line buffer
  logic                 resp_valid_q;
  acb_msg_t             resp_msg_q;
  acb_msg_t             resp_msg;
  logic     [DIE_W-1:0] resp_die;

  assign resp_die = DIE_W'(pick_resp);

  always_comb begin
    resp_msg            = '0;
    resp_msg.opcode     = OP_SNP_RESP;
    resp_msg.txn        = die_msg_q[resp_die].txn;
    resp_msg.agent      = die_msg_q[resp_die].agent;
    resp_msg.addr       = die_msg_q[resp_die].addr;
    resp_msg.src_socket = socket_id_i;
    resp_msg.dst_socket = socket_id_i;
    resp_msg.state      = ST_I;
    resp_data           = 1'b0;
    if (die_hit_q[resp_die] && (die_msg_q[resp_die].opcode == OP_SNP_SHARED)
        && (die_source_q[resp_die] != SOURCE_EVICT)) begin
      resp_msg.state = die_owned[resp_die] ? ST_O : ST_S;
    end
    case (die_source_q[resp_die])
      SOURCE_OWN: resp_data = die_dirty[resp_die];
      SOURCE_WB, SOURCE_POISON: resp_data = 1'b1;
      default: resp_data = evict_dirty_q[VB_W'(die_line_q[resp_die]-LINE_W'(EVICT_BASE))];
    endcase
    resp_msg.data_follows = resp_data;
    resp_msg.dirty        = resp_data;
  end

  // Snoop answers and eviction data take turns at the line buffer when both want it.
  logic resp_wants_read;
  logic data_turn_q;

  assign resp_wants_read = pick_resp_valid && resp_data && (!resp_valid_q || die_rsp_ready_i);
  assign take_resp = pick_resp_valid && (!resp_valid_q || die_rsp_ready_i)
                     && (!resp_data || (lb_read_ready_i && !(data_turn_q && pick_hn_data_valid)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_turn_q <= 1'b0;
    end else if (resp_wants_read && pick_hn_data_valid && lb_read_ready_i) begin
      data_turn_q <= !data_turn_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else if (take_resp) begin
      resp_valid_q <= 1'b1;
    end else if (die_rsp_ready_i) begin
      resp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_resp) begin
      resp_msg_q <= resp_msg;
    end
  end

  assign die_rsp_valid_o = resp_valid_q;
  assign die_rsp_msg_o   = resp_msg_q;

  // eviction writebacks
  logic                hn_req_valid_q;
  acb_msg_t            hn_req_msg_q;
  logic     [VB_W-1:0] hn_req_evict;

  assign hn_req_evict = VB_W'(pick_hn_req - OWN_W'(DIE_ENTRIES));
  assign take_hn_req  = pick_hn_req_valid && (!hn_req_valid_q || die_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hn_req_valid_q <= 1'b0;
    end else if (take_hn_req) begin
      hn_req_valid_q <= 1'b1;
    end else if (die_req_ready_i) begin
      hn_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_hn_req) begin
      hn_req_msg_q <= '0;
      hn_req_msg_q.opcode <= evict_dirty_q[hn_req_evict] ? OP_WB_DIRTY : OP_WB_CLEAN;
      hn_req_msg_q.dirty <= evict_dirty_q[hn_req_evict];
      hn_req_msg_q.state <= ST_I;
      hn_req_msg_q.txn <= {UNIT_SNP, SLICE, TXN_INDEX_W'(DIE_BASE) + TXN_INDEX_W'(pick_hn_req)};
      hn_req_msg_q.addr <= evict_addr[hn_req_evict];
      hn_req_msg_q.src_socket <= socket_id_i;
      hn_req_msg_q.dst_socket <= socket_id_i;
    end
  end

  assign die_req_valid_o = hn_req_valid_q;
  assign die_req_msg_o   = hn_req_msg_q;

  // line buffer reads: snoop answers first, then eviction data
  logic [VB_W-1:0] hn_data_evict;

  assign hn_data_evict = VB_W'(pick_hn_data - OWN_W'(DIE_ENTRIES));
  assign take_hn_data  = pick_hn_data_valid && lb_read_ready_i
                         && !(resp_wants_read && !data_turn_q);

  always_comb begin
    lb_read_valid_o  = 1'b0;
    lb_read_line_o   = die_line_q[resp_die];
    lb_read_agent_o  = die_msg_q[resp_die].agent;
    lb_read_txn_o    = die_msg_q[resp_die].txn;
    case (die_source_q[resp_die])
      SOURCE_POISON: lb_read_poison_o = 1'b1;
      SOURCE_OWN: lb_read_poison_o = die_poison[resp_die];
      SOURCE_EVICT:
      lb_read_poison_o = evict_poison_q[VB_W'(die_line_q[resp_die]-LINE_W'(EVICT_BASE))];
      default: lb_read_poison_o = 1'b0;
    endcase
    if (take_resp && resp_data) begin
      lb_read_valid_o = 1'b1;
    end else if (take_hn_data) begin
      lb_read_valid_o  = 1'b1;
      lb_read_line_o   = LINE_W'(EVICT_BASE) + LINE_W'(hn_data_evict);
      lb_read_agent_o  = evict_hn_agent_q[hn_data_evict];
      lb_read_txn_o    = evict_hn_txn_q[hn_data_evict];
      lb_read_poison_o = evict_poison_q[hn_data_evict];
    end
  end

  // home-node snoop intake: the tracker compare is registered, the reduction follows
  logic                   die_free_found;
  logic [      DIE_W-1:0] die_free;
  logic [DIE_ENTRIES-1:0] die_idle;
  logic                   die_accept;
  logic [ HT_ENTRIES-1:0] intake_match;
  logic [ HT_ENTRIES-1:0] free_mask;
  logic [ HT_ENTRIES-1:0] alloc_mask;
  // verilator lint_off UNUSEDSIGNAL
  // only the fields an own entry keeps are read
  acb_msg_t               intake_msg;
  // verilator lint_on UNUSEDSIGNAL
  logic [         NP-1:0] intake_hold_set;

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
  assign store_pop_ready = die_free_found;
  assign die_snp_ready_o = die_free_found && !store_pop_valid;
  assign die_accept      = (store_pop_valid || die_snp_valid_i) && die_free_found;

  always_comb begin
    intake_msg      = die_snp_msg_i;
    intake_hold_set = fence_hold_i;
    if (store_pop_valid) begin
      intake_msg        = '0;
      intake_msg.opcode = store_pop_opcode;
      intake_msg.txn    = store_pop_txn;
      intake_msg.agent  = store_pop_agent;
      intake_msg.addr   = store_pop_addr;
      intake_hold_set   = store_pop_hold_set;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < HT_ENTRIES; entry++) begin
      free_mask[entry] = ht_free_valid_i && (ht_free_index_i == HT_INDEX_W'(entry));
      alloc_mask[entry] = ht_alloc_valid_i && (ht_alloc_index_i == HT_INDEX_W'(entry));
      // an entry allocated in this cycle still shows its old line
      intake_match[entry] = alloc_mask[entry] ? (ht_alloc_addr_i == intake_msg.addr)
                                              : (ht_addr_i[entry] == intake_msg.addr);
    end
  end

  // One snoop per cycle is set aside, and only while the store has room. A snoop that finds it
  // full stays in its entry and waits there.
  logic push_found;

  acb_find_first #(
      .N(DIE_ENTRIES)
  ) u_push_pick (
      .req_i   (die_want_push),
      .found_o (push_found),
      .index_o (push_die),
      .onehot_o(push_grant_onehot)
  );

  assign store_push = push_found && store_room;
  assign push_grant = push_grant_onehot & {DIE_ENTRIES{store_room}};

  acb_snp_hold #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_ENTRIES (HT_ENTRIES),
      .VB_DEPTH   (VB_DEPTH),
      .DEPTH      (HOLD_SNOOPS)
  ) u_hold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fence_hold_i      (fence_hold_i),
      .push_valid_i      (store_push),
      .room_o            (store_room),
      .push_opcode_i     (die_msg_q[push_die].opcode),
      .push_txn_i        (die_msg_q[push_die].txn),
      .push_agent_i      (die_msg_q[push_die].agent),
      .push_addr_i       (own_addr_q[push_die]),
      .push_hold_set_i   (die_hold_set_q[push_die]),
      .push_wait_peers_i (die_wait_peers[push_die]),
      .push_ht_match_i   (die_match_q[push_die]),
      .push_evict_match_i(die_evict_match[push_die]),
      .pop_valid_o       (store_pop_valid),
      .pop_ready_i       (store_pop_ready),
      .pop_opcode_o      (store_pop_opcode),
      .pop_txn_o         (store_pop_txn),
      .pop_agent_o       (store_pop_agent),
      .pop_addr_o        (store_pop_addr),
      .pop_hold_set_o    (store_pop_hold_set),
      .ht_alloc_valid_i  (ht_alloc_valid_i),
      .ht_alloc_index_i  (ht_alloc_index_i),
      .ht_alloc_addr_i   (ht_alloc_addr_i),
      .ht_free_valid_i   (ht_free_valid_i),
      .ht_free_index_i   (ht_free_index_i),
      .ht_held_i         (ht_held_i),
      .evict_created_i   (sf_evict_valid_i),
      .evict_index_i     (sf_evict_vb_index_i),
      .evict_addr_i      (sf_evict_addr_i),
      .evict_held_i      (evict_held),
      .ht_line_held_o    (store_ht_line_held),
      .evict_line_held_o (store_evict_line_held)
  );

  // evictions are created by the snoop filter and stamped in the sequencer at once
  logic            evict_lookup_valid_q;
  logic [VB_W-1:0] evict_lookup_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_lookup_valid_q <= 1'b0;
      evict_lookup_index_q <= '0;
    end else begin
      evict_lookup_valid_q <= sf_evict_valid_i;
      evict_lookup_index_q <= sf_evict_vb_index_i;
    end
  end

  assign seq_lookup_valid_o = evict_lookup_valid_q;
  assign seq_lookup_id_o    = SEQ_ID_W'(HT_ENTRIES) + SEQ_ID_W'(evict_lookup_index_q);
  assign seq_lookup_addr_o  = evict_addr[evict_lookup_index_q];

  // an eviction of the line that has not reached the peers yet
  function automatic logic evict_pending(logic [LINE_ADDR_W-1:0] addr);
    logic pending;
    pending = 1'b0;
    for (int unsigned evict = 0; evict < VB_DEPTH; evict++) begin
      if ((own_addr_q[DIE_ENTRIES+evict] == addr)
          && ((own_state_q[DIE_ENTRIES+evict] == EVICT_LOOKUP)
              || (own_state_q[DIE_ENTRIES+evict] == EVICT_PARKED))) begin
        pending = 1'b1;
      end
    end
    return pending;
  endfunction

  // own entry state
  for (genvar own = 0; own < OWN; own++) begin : g_own
    localparam int unsigned SLOT = HT_ENTRIES + own;
    localparam logic [OWN_W-1:0] ME = OWN_W'(own);

    own_state_e    state_d;
    logic [NP-1:0] peers;

    if (own < DIE_ENTRIES) begin : g_die
      logic                  sf_event;
      logic                  evict_running;
      logic                  evict_answer;
      logic [      VB_W-1:0] evict_index;
      logic                  hold_any;
      logic                  held_any;
      logic                  evict_held_any;
      logic [        NP-1:0] answer_peers;
      logic                  answer_held;
      logic                  proceed;
      logic                  held_now;
      logic                  hold_over;
      logic [        NP-1:0] ht_common;
      logic                  wb_any;
      logic                  wb_ready;
      logic                  wb_owner;
      logic [HT_INDEX_W-1:0] wb_index;
      logic [    PEER_W-1:0] wb_peer;

      assign sf_event = sf_rsp_valid_i && (sf_rsp_index_i == ME);

      // live view of the tracker entries and evictions on the same line
      always_comb begin
        hold_any = |(die_match_q[own] & ht_hold_i);
        held_any = |(die_match_q[own] & ht_held_i);
        // A peer that a tracker entry of the line arrived without is not held for here, unless
        // this snoop waits for that entry rather than the entry for the snoop.
        for (int unsigned p = 0; p < NP; p++) begin
          ht_common[p] = 1'b1;
          for (int unsigned entry = 0; entry < HT_ENTRIES; entry++) begin
            if (die_match_q[own][entry] && !ht_hold_i[entry] && !ht_hold_set_i[entry][p]) begin
              ht_common[p] = 1'b0;
            end
          end
        end
        wb_any   = |(die_match_q[own] & ht_wb_i);
        wb_ready = |(die_match_q[own] & ht_wb_data_i);
        wb_index = '0;
        wb_peer  = '0;
        for (int unsigned entry = 0; entry < HT_ENTRIES; entry++) begin
          if (die_match_q[own][entry] && ht_wb_i[entry]) begin
            wb_index = wb_index | HT_INDEX_W'(entry);
            wb_peer  = wb_peer | ht_peer_i[entry];
          end
        end
        evict_running  = 1'b0;
        evict_answer   = 1'b0;
        evict_held_any = 1'b0;
        answer_peers   = '0;
        evict_index    = '0;
        die_evict_match[own] = '0;
        for (int unsigned evict = 0; evict < VB_DEPTH; evict++) begin
          if (own_addr_q[DIE_ENTRIES+evict] == own_addr_q[own]) begin
            die_evict_match[own][evict] = (own_state_q[DIE_ENTRIES+evict] != OWN_IDLE);
            case (own_state_q[DIE_ENTRIES+evict])
              EVICT_HOLD: begin
                evict_running  = 1'b1;
                evict_held_any = 1'b1;
              end
              EVICT_READY, EVICT_SF_REQ, EVICT_SF_WAIT, OWN_GATHER:
              evict_running = 1'b1;
              EVICT_HN_REQ, EVICT_HN_WAIT, EVICT_HN_DATA, EVICT_HN_COMP, OWN_REC_REQ,
              OWN_REC_WAIT: begin
                evict_answer = 1'b1;
                evict_index  = VB_W'(evict);
                answer_peers = evict_rec_q[evict].present[NP-1:0];
              end
              default: ;
            endcase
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
                       && ((die_match_q[own] & ht_rmw_i) == '0);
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
            if (evict_answer && !answer_held) begin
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
            if (take_sf && (pick_sf == ME)) begin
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
            if (hold_over) begin
              state_d = (die_peers_q[own] != '0) ? OWN_GATHER : OWN_REC_REQ;
            end else if (push_grant[own]) begin
              state_d = OWN_IDLE;
            end
          end
          OWN_GATHER: begin
            if (done[SLOT]) begin
              state_d = OWN_REC_REQ;
            end
          end
          OWN_REC_REQ: begin
            if (die_keep_rec_q[own] && !die_poison[own]) begin
              state_d = DIE_RESP;
            end else if (take_sf && (pick_sf == ME)) begin
              state_d = OWN_REC_WAIT;
            end
          end
          OWN_REC_WAIT: begin
            if (sf_event) begin
              state_d = DIE_RESP;
            end
          end
          DIE_RESP: begin
            if (take_resp && (pick_resp == ME)) begin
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
          own_addr_q[own]     <= intake_msg.addr;
          die_hold_set_q[own] <= intake_hold_set;
          die_match_q[own]    <= intake_match;
          die_source_q[own]   <= SOURCE_OWN;
          die_line_q[own]     <= LINE_W'(SLOT);
          die_hit_q[own]      <= 1'b0;
          die_gathered_q[own] <= 1'b0;
          die_keep_rec_q[own] <= 1'b0;
          die_wb_q[own]       <= 1'b0;
          die_rec_q[own]      <= '0;
        end else begin
          // a tracker entry allocated later is matched afresh, since its old line is gone
          die_match_q[own] <= (die_match_q[own] & ~free_mask & ~alloc_mask)
              | (alloc_mask & {HT_ENTRIES{ht_alloc_addr_i == own_addr_q[own]}});
        end
        if (own_state_q[own] == DIE_MATCH) begin
          die_hold_set_q[own] <= die_hold_set_q[own] & ht_common;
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
          die_rec_q[own]     <= sf_rsp_rec_i;
          die_peers_q[own]   <= peers;
          if (!sf_rsp_hit_i) begin
            die_source_q[own] <= recovery_done_i ? SOURCE_OWN : SOURCE_POISON;
          end else if (wb_owner) begin
            die_source_q[own] <= SOURCE_WB;
          end
        end
        if (start[SLOT]) begin
          die_gathered_q[own] <= 1'b1;
        end
        // a peer's dirty copy wins over the writeback buffer
        if ((own_state_q[own] == OWN_GATHER) && done[SLOT] && dirty[SLOT]) begin
          die_source_q[own] <= SOURCE_OWN;
          die_line_q[own]   <= LINE_W'(SLOT);
        end
        // An eviction of the line may appear while the snoop runs. Its victim-buffer entry must
        // stay until the eviction frees it, so the record is then left as it is. A snoop that
        // took a fenced owner's answer as poison still writes it, so the owner is taken once.
        if ((own_state_q[own] != OWN_IDLE) && (evict_running || evict_answer || evict_pending(
                own_addr_q[own]
            ))) begin
          die_keep_rec_q[own] <= 1'b1;
        end
      end

      assign start[SLOT] = ((own_state_q[own] == DIE_SF_WAIT) || (own_state_q[own] == DIE_HOLD))
                           && (state_d == OWN_GATHER);
      assign start_peers[SLOT] = (own_state_q[own] == DIE_HOLD) ? die_peers_q[own] : peers;
      assign start_owner_valid[SLOT] = (own_state_q[own] == DIE_HOLD) ? die_rec_q[own].owner_valid
                                                                      : sf_rsp_rec_i.owner_valid;
      assign start_owner[SLOT] = (own_state_q[own] == DIE_HOLD) ? die_rec_q[own].owner
                                                                : sf_rsp_rec_i.owner;
      assign start_opcode[SLOT] = (die_msg_q[own].opcode == OP_SNP_SHARED) ? OP_SNP_SHARED
                                                                             : OP_SNP_UNIQUE;
      assign want_sf[own]       = (own_state_q[own] == DIE_SF_REQ)
                                  || ((own_state_q[own] == OWN_REC_REQ)
                                      && (!die_keep_rec_q[own] || die_poison[own]) && die_hit_q[own]);
      assign want_resp[own] = (own_state_q[own] == DIE_RESP);
      assign want_hn_req[own] = 1'b0;
      assign want_hn_data[own] = 1'b0;
      assign hn_wait[SLOT] = 1'b0;

`ifndef SYNTHESIS
      `ACB_ASSERT(die_hold_for_fenced,
                  (own_state_q[own] == DIE_HOLD)
                  |-> ((die_rec_q[own].present[NP-1:0] & fence_i) != '0))
`endif

    end else begin : g_evict
      localparam logic [VB_W-1:0] EVICT = VB_W'(own - DIE_ENTRIES);
      localparam logic [SEQ_ID_W-1:0] SEQ_ID = SEQ_ID_W'(HT_ENTRIES + own - DIE_ENTRIES);

      logic     created;
      logic     go;
      logic     snoop_active;
      logic     snoop_held;
      logic     held_now;
      logic     hold_over;
      logic     sf_event;
      logic     hn_event;
      logic     gather_go;
      // verilator lint_off UNUSEDSIGNAL
      // only the opcode and the write-data ids are read
      acb_msg_t hn_msg;
      // verilator lint_on UNUSEDSIGNAL

      always_comb begin
        hn_event = 1'b0;
        hn_msg   = die_rsp_msg_i[0];
        for (int unsigned lane = 0; lane < NP; lane++) begin
          if (die_rsp_valid_i[lane]
              && (die_rsp_msg_i[lane].txn[TXN_INDEX_W-1:0] == TXN_INDEX_W'(SLOT))) begin
            hn_event = 1'b1;
            hn_msg   = die_rsp_msg_i[lane];
          end
        end
      end

      assign created = sf_evict_valid_i && (sf_evict_vb_index_i == EVICT);
      assign go      = ((own_state_q[own] == EVICT_LOOKUP) && seq_result_valid_i
                        && (seq_result_id_i == SEQ_ID) && seq_result_owner_i)
                       || ((own_state_q[own] == EVICT_PARKED) && seq_wake_valid_i
                           && (seq_wake_id_i == SEQ_ID));

      // The record copied at creation can miss a later write that landed in the victim buffer,
      // so the eviction reads it again once it owns the line and snoops from that copy.
      assign sf_event = sf_rsp_valid_i && (sf_rsp_index_i == ME) && !sf_rsp_retry_i;
      assign peers = sf_rsp_hit_i ? sf_rsp_rec_i.present[NP-1:0] : '0;

      // An owned eviction holds back while a home-node snoop of the line runs between its
      // record read and its record write. Both would snoop the same peers, and the one answered
      // second would miss the dirty data.
      always_comb begin
        snoop_active = 1'b0;
        snoop_held   = store_evict_line_held[EVICT];
        for (int unsigned die = 0; die < DIE_ENTRIES; die++) begin
          if ((own_addr_q[die] == own_addr_q[own])
              && ((own_state_q[die] == DIE_SF_REQ) || (own_state_q[die] == DIE_SF_WAIT)
                  || (own_state_q[die] == DIE_HOLD) || (own_state_q[die] == OWN_GATHER)
                  || (own_state_q[die] == OWN_REC_REQ)
                  || (own_state_q[die] == OWN_REC_WAIT))) begin
            snoop_active = 1'b1;
          end
          if ((own_addr_q[die] == own_addr_q[own])
              && ((own_state_q[die] == DIE_SF_REQ) || (own_state_q[die] == DIE_SF_WAIT)
                  || (own_state_q[die] == DIE_HOLD) || die_answer_held[die])) begin
            snoop_held = 1'b1;
          end
        end
      end

      assign held_now = (sf_rsp_rec_i.present[NP-1:0] & fence_hold_i & evict_hold_set_q[EVICT]) != '0;
      assign hold_over = (evict_rec_q[EVICT].present[NP-1:0] & evict_hold_set_q[EVICT] & fence_hold_i)
                         == '0;
      assign evict_held[EVICT] = (own_state_q[own] == EVICT_HOLD);

      always_comb begin
        state_d = own_state_q[own];
        case (own_state_q[own])
          OWN_IDLE: begin
            if (created) begin
              state_d = EVICT_LOOKUP;
            end
          end
          EVICT_LOOKUP: begin
            if (go) begin
              state_d = EVICT_READY;
            end else if (seq_result_valid_i && (seq_result_id_i == SEQ_ID)) begin
              state_d = EVICT_PARKED;
            end
          end
          EVICT_PARKED: begin
            if (go) begin
              state_d = EVICT_READY;
            end
          end
          // A record freed after a timed-out HN wait can be taken by a new eviction before the
          // HN answers. That eviction waits, so the HN never sees two writebacks with one txn
          // and late beats are still read from the old data.
          EVICT_READY: begin
            if (!snoop_active && !late_q[EVICT]) begin
              state_d = EVICT_SF_REQ;
            end
          end
          EVICT_SF_REQ: begin
            if (take_sf && (pick_sf == ME)) begin
              state_d = EVICT_SF_WAIT;
            end
          end
          EVICT_SF_WAIT: begin
            if (sf_rsp_valid_i && (sf_rsp_index_i == ME) && sf_rsp_retry_i) begin
              state_d = EVICT_SF_REQ;
            end else if (sf_event && sf_rsp_hit_i && held_now) begin
              state_d = EVICT_HOLD;
            end else if (sf_event) begin
              state_d = (peers != '0) ? OWN_GATHER : EVICT_HN_REQ;
            end
          end
          EVICT_HOLD: begin
            if (hold_over) begin
              state_d = (evict_rec_q[EVICT].present[NP-1:0] != '0) ? OWN_GATHER : EVICT_HN_REQ;
            end
          end
          OWN_GATHER: begin
            if (done[SLOT]) begin
              state_d = EVICT_HN_REQ;
            end
          end
          EVICT_HN_REQ: begin
            if (take_hn_req && (pick_hn_req == ME)) begin
              state_d = EVICT_HN_WAIT;
            end
          end
          EVICT_HN_WAIT: begin
            if (hn_expire[SLOT]) begin
              state_d = OWN_REC_REQ;
            end else if (hn_event && (hn_msg.opcode == OP_WR_GO)) begin
              state_d = EVICT_HN_DATA;
            end else if (hn_event && (hn_msg.opcode == OP_COMP)) begin
              state_d = OWN_REC_REQ;
            end
          end
          EVICT_HN_DATA: begin
            if (take_hn_data && (pick_hn_data == ME)) begin
              state_d = EVICT_HN_COMP;
            end
          end
          EVICT_HN_COMP: begin
            if (hn_expire[SLOT] || (hn_event && (hn_msg.opcode == OP_COMP))) begin
              state_d = OWN_REC_REQ;
            end
          end
          OWN_REC_REQ: begin
            if (take_sf && (pick_sf == ME)) begin
              state_d = OWN_REC_WAIT;
            end
          end
          OWN_REC_WAIT: begin
            if (sf_release && (sf_index_q == ME)) begin
              state_d = OWN_IDLE;
            end
          end
          default: begin
            state_d = OWN_IDLE;
          end
        endcase
      end

      always_ff @(posedge clk_i) begin
        if (created) begin
          own_addr_q[own]       <= sf_evict_addr_i;
          evict_dirty_q[EVICT]  <= 1'b0;
          evict_poison_q[EVICT] <= 1'b0;
          evict_hold_set_q[EVICT] <= fence_hold_i;
        end
        if ((own_state_q[own] == EVICT_SF_WAIT) && sf_event) begin
          evict_rec_q[EVICT]     <= sf_rsp_hit_i ? sf_rsp_rec_i : '0;
        end
        if ((own_state_q[own] == OWN_GATHER) && done[SLOT]) begin
          evict_dirty_q[EVICT]  <= dirty[SLOT];
          evict_poison_q[EVICT] <= poison[SLOT];
        end
        if (hn_event && (hn_msg.opcode == OP_WR_GO)) begin
          evict_hn_agent_q[EVICT] <= hn_msg.agent;
          evict_hn_txn_q[EVICT]   <= hn_msg.rtxn;
        end
      end

      assign evict_addr[EVICT] = own_addr_q[own];
      // The start is decoded apart from the next state, which also follows the HN timer, and the
      // timer in turn follows the start. Taking it from the next state closes a loop.
      assign gather_go = ((own_state_q[own] == EVICT_SF_WAIT) && sf_event
                          && !held_now && (peers != '0))
                         || ((own_state_q[own] == EVICT_HOLD) && hold_over
                             && (evict_rec_q[EVICT].present[NP-1:0] != '0));
      assign start[SLOT] = gather_go;
      assign start_peers[SLOT] = (own_state_q[own] == EVICT_HOLD) ? evict_rec_q[EVICT].present[NP-1:0]
                                                                  : peers;
      assign start_owner_valid[SLOT] = (own_state_q[own] == EVICT_HOLD)
                                       ? evict_rec_q[EVICT].owner_valid
                                       : (sf_rsp_hit_i && sf_rsp_rec_i.owner_valid);
      assign start_owner[SLOT] = (own_state_q[own] == EVICT_HOLD) ? evict_rec_q[EVICT].owner
                                                                  : sf_rsp_rec_i.owner;
      assign start_opcode[SLOT] = OP_SNP_INV;
      assign want_sf[own] = (own_state_q[own] == EVICT_SF_REQ) || (own_state_q[own] == OWN_REC_REQ);
      assign want_resp[own] = 1'b0;
      assign want_hn_req[own] = (own_state_q[own] == EVICT_HN_REQ);
      assign want_hn_data[own] = (own_state_q[own] == EVICT_HN_DATA) || late_data_q[EVICT];
      // The HN may order the writeback behind a held snoop of the line, so the wait is not timed
      // until that snoop goes on and is then timed afresh.
      assign hn_wait[SLOT] = ((own_state_q[own] == EVICT_HN_WAIT)
                              || (own_state_q[own] == EVICT_HN_COMP)) && !hn_event && !snoop_held;

      // after a timed-out wait, a late WR_GO still gets its beats and the COMP is dropped
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          late_q[EVICT]      <= 1'b0;
          late_data_q[EVICT] <= 1'b0;
        end else begin
          if (hn_expire[SLOT]) begin
            late_q[EVICT] <= 1'b1;
          end else if (late_q[EVICT] && hn_event && (hn_msg.opcode == OP_COMP)) begin
            late_q[EVICT] <= 1'b0;
          end
          if (late_q[EVICT] && hn_event && (hn_msg.opcode == OP_WR_GO)) begin
            late_data_q[EVICT] <= 1'b1;
          end else if (late_data_q[EVICT] && take_hn_data && (pick_hn_data == ME)) begin
            late_data_q[EVICT] <= 1'b0;
          end
        end
      end

`ifndef SYNTHESIS
      `ACB_ASSERT(evict_into_idle, created |-> (own_state_q[own] == OWN_IDLE))
      `ACB_ASSERT(evict_start_matches_state,
                  gather_go == (((own_state_q[own] == EVICT_SF_WAIT)
                                 || (own_state_q[own] == EVICT_HOLD))
                                && (state_d == OWN_GATHER)))
      `ACB_ASSERT(evict_hold_for_fenced,
                  (own_state_q[own] == EVICT_HOLD)
                  |-> ((evict_rec_q[EVICT].present[NP-1:0] & fence_i) != '0))
      `ACB_ASSERT(
          evict_hn_expected,
          hn_event |-> ((own_state_q[own] == EVICT_HN_WAIT) || (own_state_q[own] == EVICT_HN_COMP)
                        || late_q[EVICT]))
      `ACB_ASSERT(late_expire_in_wait, hn_expire[SLOT] |-> !late_q[EVICT])
`endif
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        own_state_q[own] <= OWN_IDLE;
      end else begin
        own_state_q[own] <= state_d;
      end
    end
  end

`ifndef SYNTHESIS
  // an own entry is taken before its scheduler has taken (G + 1) x 64 others
  localparam int unsigned CLASSES = 4;
  localparam int unsigned PICK_GROUP = (OWN < 64) ? OWN : 64;
  localparam int unsigned PICK_GROUPS = (OWN + PICK_GROUP - 1) / PICK_GROUP;
  localparam int unsigned WAIT_BOUND = (PICK_GROUPS + 1) * PICK_GROUP;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  logic [CLASSES-1:0][OWN-1:0]             class_want;
  logic [CLASSES-1:0][OWN-1:0]             class_grant;
  logic [CLASSES-1:0]                      class_take;
  logic [CLASSES-1:0][OWN-1:0][WAIT_W-1:0] waits_q;

  assign class_want  = {want_hn_data, want_hn_req, want_resp, want_sf};
  assign class_grant = {grant_hn_data, grant_hn_req, grant_resp, grant_sf};
  assign class_take  = {take_hn_data, take_hn_req, take_resp, take_sf};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waits_q <= '0;
    end else begin
      for (int unsigned class_index = 0; class_index < CLASSES; class_index++) begin
        for (int unsigned own = 0; own < OWN; own++) begin
          if (!class_want[class_index][own]
              || (class_take[class_index] && class_grant[class_index][own])) begin
            waits_q[class_index][own] <= '0;
          end else if (class_take[class_index]
                       && (32'(waits_q[class_index][own]) <= WAIT_BOUND)) begin
            waits_q[class_index][own] <= waits_q[class_index][own] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : g_wait_check
    for (genvar own = 0; own < OWN; own++) begin : g_own_check
      `ACB_ASSERT(wait_bounded, 32'(waits_q[class_index][own]) <= WAIT_BOUND)
    end
  end

  `ACB_ASSERT(resp_held, die_rsp_valid_o && !die_rsp_ready_i |=> die_rsp_valid_o)
  `ACB_ASSERT(wb_held, die_req_valid_o && !die_req_ready_i |=> die_req_valid_o)
  `ACB_ASSERT(sf_req_held, sf_req_valid_o && !sf_req_ready_i |=> sf_req_valid_o)
  `ACB_ASSERT(lb_read_taken, lb_read_valid_o |-> lb_read_ready_i)
`endif

endmodule
