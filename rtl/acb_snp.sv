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
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic [    SOCKET_W-1:0]                   socket_id_i,
    input  logic                                      recovery_done_i,
    input  logic [          NP-1:0]                   fence_i,
    input  logic [          NP-1:0]                   fence_hold_i,
    input  logic [WAIT_CLASSES-1:0]                   step_i,
    input  logic [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps_i,
    output logic                                      expire_valid_o,
    output logic [          NP-1:0]                   expire_peers_o,
    output logic [ LINE_ADDR_W-1:0]                   expire_addr_o,
    output logic [       TXN_W-1:0]                   expire_txn_o,
    output logic                                      poison_valid_o,
    output logic [      PEER_W-1:0]                   poison_peer_o,
    output logic [ LINE_ADDR_W-1:0]                   poison_addr_o,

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
    output logic [ HT_ENTRIES-1:0]                  ht_release_hold_o,
    input  logic [ HT_ENTRIES-1:0][         NP-1:0] ht_hold_set_i,
    output logic [ HT_ENTRIES-1:0][         NP-1:0] ht_hold_keep_o,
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
    output logic     [            NP-1:0]             link_snp_valid_o,
    output acb_msg_t [            NP-1:0]             link_snp_msg_o,
    input  logic     [            NP-1:0]             link_snp_ready_i,
    input  logic     [            NP-1:0]             link_rsp_valid_i,
    input  acb_msg_t [            NP-1:0]             link_rsp_msg_i,
    output logic     [            NP-1:0]             link_idle_o,
    output logic     [            NP-1:0]             link_state_err_o,
    output logic     [HT_ENTRIES+OWN-1:0][    NP-1:0] data_wait_o,
    input  logic     [            NP-1:0]             beat_valid_i,
    input  logic     [            NP-1:0][LINE_W-1:0] beat_line_i,
    input  logic     [         BANKS-1:0]             written_valid_i,
    input  logic     [         BANKS-1:0][LINE_W-1:0] written_line_i,

    // home node
    input  logic                   die_snp_valid_i,
    input  acb_msg_t               die_snp_msg_i,
    output logic                   die_snp_ready_o,
    input  logic     [     NP-1:0] die_rsp_valid_i,
    input  acb_msg_t [     NP-1:0] die_rsp_msg_i,
    output logic                   die_req_valid_o,
    output acb_msg_t               die_req_msg_o,
    output logic     [ PEER_W-1:0] die_req_peer_o,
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
    // only the presence bits are read, as an eviction reads its record again once it owns the line
    input  acb_sf_rec_t                   sf_evict_rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [       VB_W-1:0] sf_evict_vb_index_i,
    input  logic        [     PEER_W-1:0] sf_evict_peer_i,
    input  logic                          sf_evict_held_i,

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
    output logic [   SEQ_ID_W-1:0] seq_release_id_o,
    output logic [   VB_DEPTH-1:0] seq_round_started_o
);

  localparam int unsigned ENTRIES = HT_ENTRIES + OWN;
  localparam int unsigned DIE_BASE = HT_ENTRIES;
  localparam int unsigned EVICT_BASE = HT_ENTRIES + DIE_ENTRIES;

  // gather slots, tracker slots first and own entries after them
  logic        [    ENTRIES-1:0]                  start;
  logic        [    ENTRIES-1:0][         NP-1:0] start_peers;
  acb_opcode_e [    ENTRIES-1:0]                  start_opcode;
  logic        [    ENTRIES-1:0]                  start_owner_valid;
  logic        [    ENTRIES-1:0][     PEER_W-1:0] start_owner;
  logic        [    ENTRIES-1:0]                  poison;
  logic        [    ENTRIES-1:0]                  stray;
  logic        [    ENTRIES-1:0]                  done;
  logic        [    ENTRIES-1:0]                  dirty;
  // verilator lint_off UNUSEDSIGNAL
  // evictions take neither the owned flag nor the peers gone
  logic        [    ENTRIES-1:0]                  owned;
  logic        [    ENTRIES-1:0][         NP-1:0] gone;
  // verilator lint_on UNUSEDSIGNAL
  logic        [    ENTRIES-1:0][LINE_ADDR_W-1:0] slot_addr;
  logic        [    ENTRIES-1:0]                  hn_wait;
  // verilator lint_off UNUSEDSIGNAL
  // only evictions wait on the HN here
  logic        [    ENTRIES-1:0]                  hn_expire;
  // verilator lint_on UNUSEDSIGNAL

  // on-die snoops and evictions as seen by each other
  logic        [DIE_ENTRIES-1:0][LINE_ADDR_W-1:0] die_addr;
  logic        [DIE_ENTRIES-1:0]                  die_snooping;
  logic        [DIE_ENTRIES-1:0]                  die_held;
  logic        [   VB_DEPTH-1:0][LINE_ADDR_W-1:0] evict_addr;
  logic        [   VB_DEPTH-1:0]                  evict_live;
  logic        [   VB_DEPTH-1:0]                  evict_running;
  logic        [   VB_DEPTH-1:0]                  evict_held;
  logic        [   VB_DEPTH-1:0]                  evict_release_hold;
  logic        [   VB_DEPTH-1:0][         NP-1:0] evict_hold_set;
  logic        [   VB_DEPTH-1:0][         NP-1:0] evict_keep;
  logic        [DIE_ENTRIES-1:0][         NP-1:0] die_keep;
  logic        [         NP-1:0]                  created_hold_set;
  logic        [   VB_DEPTH-1:0]                  evict_answer;
  logic        [   VB_DEPTH-1:0][         NP-1:0] evict_peers;
  logic        [   VB_DEPTH-1:0]                  evict_dirty;
  logic        [   VB_DEPTH-1:0][     PEER_W-1:0] evict_peer;
  logic        [   VB_DEPTH-1:0]                  evict_poison;
  logic        [   VB_DEPTH-1:0][    AGENT_W-1:0] evict_hn_agent;
  logic        [   VB_DEPTH-1:0][      TXN_W-1:0] evict_hn_txn;

  // own-entry schedulers
  logic        [        OWN-1:0]                  want_sf;
  logic        [        OWN-1:0]                  want_resp;
  logic        [        OWN-1:0]                  want_hn_req;
  logic        [        OWN-1:0]                  want_hn_data;
  logic        [        OWN-1:0]                  lookup;
  logic                                           take_sf;
  logic        [      OWN_W-1:0]                  pick_sf;
  logic                                           take_resp;
  logic        [      OWN_W-1:0]                  pick_resp;
  logic                                           take_hn_req;
  logic        [      OWN_W-1:0]                  pick_hn_req;
  logic                                           take_hn_data;
  logic        [      OWN_W-1:0]                  pick_hn_data;
  logic                                           sf_release;
  logic        [      OWN_W-1:0]                  sf_index;
  acb_sf_rec_t                                    die_record;
  acb_msg_t                                       resp_msg;
  logic                                           resp_data;
  logic        [     LINE_W-1:0]                  resp_line;
  logic                                           resp_poison;

  // snoops set aside while they wait for a hold
  logic                                           store_room;
  logic                                           store_push;
  acb_opcode_e                                    store_push_opcode;
  logic        [      TXN_W-1:0]                  store_push_txn;
  logic        [    AGENT_W-1:0]                  store_push_agent;
  logic        [LINE_ADDR_W-1:0]                  store_push_addr;
  logic        [         NP-1:0]                  store_push_hold_set;
  logic        [         NP-1:0]                  store_push_wait_peers;
  logic        [ HT_ENTRIES-1:0]                  store_push_ht_match;
  logic        [   VB_DEPTH-1:0]                  store_push_evict_match;
  logic                                           store_pop_valid;
  logic                                           store_pop_ready;
  acb_opcode_e                                    store_pop_opcode;
  logic        [      TXN_W-1:0]                  store_pop_txn;
  logic        [    AGENT_W-1:0]                  store_pop_agent;
  logic        [LINE_ADDR_W-1:0]                  store_pop_addr;
  logic        [         NP-1:0]                  store_pop_hold_set;
  logic        [ HT_ENTRIES-1:0]                  store_ht_line_held;
  logic        [   VB_DEPTH-1:0]                  store_evict_line_held;
  logic                                           new_alloc_valid;
  logic        [LINE_ADDR_W-1:0]                  new_alloc_addr;
  logic        [         NP-1:0]                  new_alloc_set;
  logic                                           new_evict_valid;
  logic        [LINE_ADDR_W-1:0]                  new_evict_addr;
  logic        [         NP-1:0]                  new_evict_set;

  assign slot_addr = {evict_addr, die_addr, ht_addr_i};

  // a victim outside the held share gets no hold set, so its eviction is never held
  assign created_hold_set = sf_evict_held_i ? (fence_hold_i & sf_evict_rec_i.present[NP-1:0]) : '0;

  acb_snp_prune #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_ENTRIES (HT_ENTRIES),
      .DIE_ENTRIES(DIE_ENTRIES),
      .VB_DEPTH   (VB_DEPTH)
  ) u_prune (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ht_alloc_valid_i(ht_alloc_valid_i),
      .ht_alloc_index_i(ht_alloc_index_i),
      .ht_alloc_addr_i (ht_alloc_addr_i),
      .evict_created_i (sf_evict_valid_i),
      .evict_index_i   (sf_evict_vb_index_i),
      .evict_line_i    (sf_evict_addr_i),
      .evict_hold_set_i(created_hold_set),
      .ht_addr_i       (ht_addr_i),
      .ht_hold_set_i   (ht_hold_set_i),
      .evict_addr_i    (evict_addr),
      .die_addr_i      (die_addr),
      .ht_keep_o       (ht_hold_keep_o),
      .evict_keep_o    (evict_keep),
      .die_keep_o      (die_keep),
      .alloc_valid_o   (new_alloc_valid),
      .alloc_addr_o    (new_alloc_addr),
      .alloc_hold_set_o(new_alloc_set),
      .evict_valid_o   (new_evict_valid),
      .evict_addr_o    (new_evict_addr),
      .evict_hold_set_o(new_evict_set)
  );

  acb_snp_gather #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .SLOTS      (ENTRIES),
      .SHARED     (HT_ENTRIES),
      .SLICE      (SLICE),
      .LINE_W     (LINE_W)
  ) u_gather (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .socket_id_i        (socket_id_i),
      .fence_i            (fence_i),
      .step_i             (step_i),
      .steps_i            (steps_i),
      .expire_valid_o     (expire_valid_o),
      .expire_peers_o     (expire_peers_o),
      .expire_addr_o      (expire_addr_o),
      .expire_txn_o       (expire_txn_o),
      .start_i            (start),
      .start_peers_i      (start_peers),
      .start_opcode_i     (start_opcode),
      .slot_addr_i        (slot_addr),
      .hn_wait_i          (hn_wait),
      .hn_expire_o        (hn_expire),
      .start_owner_valid_i(start_owner_valid),
      .start_owner_i      (start_owner),
      .link_snp_valid_o   (link_snp_valid_o),
      .link_snp_msg_o     (link_snp_msg_o),
      .link_snp_ready_i   (link_snp_ready_i),
      .link_rsp_valid_i   (link_rsp_valid_i),
      .link_rsp_msg_i     (link_rsp_msg_i),
      .link_idle_o        (link_idle_o),
      .link_state_err_o   (link_state_err_o),
      .data_wait_o        (data_wait_o),
      .beat_valid_i       (beat_valid_i),
      .beat_line_i        (beat_line_i),
      .written_valid_i    (written_valid_i),
      .written_line_i     (written_line_i),
      .done_o             (done),
      .dirty_o            (dirty),
      .owned_o            (owned),
      .gone_o             (gone),
      .poison_o           (poison),
      .stray_o            (stray),
      .poison_valid_o     (poison_valid_o),
      .poison_peer_o      (poison_peer_o),
      .poison_addr_o      (poison_addr_o)
  );

  // gather jobs of the home tracker
  for (genvar slot = 0; slot < HT_ENTRIES; slot++) begin : g_job
    assign start[slot]             = job_valid_i && (job_index_i == HT_INDEX_W'(slot));
    assign start_peers[slot]       = job_peers_i;
    assign start_opcode[slot]      = job_opcode_i;
    assign start_owner_valid[slot] = job_owner_valid_i;
    assign start_owner[slot]       = job_owner_i;
  end

  assign hn_wait[EVICT_BASE-1:0] = '0;

  assign gather_done_o = done[HT_ENTRIES-1:0];
  assign gather_dirty_o = dirty[HT_ENTRIES-1:0];
  assign gather_owned_o = owned[HT_ENTRIES-1:0];
  assign gather_gone_o = gone[HT_ENTRIES-1:0];
  assign gather_poison_o = poison[HT_ENTRIES-1:0] | stray[HT_ENTRIES-1:0];

  acb_snp_die #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_ENTRIES (HT_ENTRIES),
      .DIE_ENTRIES(DIE_ENTRIES),
      .VB_DEPTH   (VB_DEPTH),
      .LINE_W     (LINE_W)
  ) u_die (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .socket_id_i             (socket_id_i),
      .recovery_done_i         (recovery_done_i),
      .fence_i                 (fence_i),
      .fence_hold_i            (fence_hold_i),
      .die_snp_valid_i         (die_snp_valid_i),
      .die_snp_msg_i           (die_snp_msg_i),
      .die_snp_ready_o         (die_snp_ready_o),
      .store_pop_valid_i       (store_pop_valid),
      .store_pop_ready_o       (store_pop_ready),
      .store_pop_opcode_i      (store_pop_opcode),
      .store_pop_txn_i         (store_pop_txn),
      .store_pop_agent_i       (store_pop_agent),
      .store_pop_addr_i        (store_pop_addr),
      .store_pop_hold_set_i    (store_pop_hold_set),
      .store_room_i            (store_room),
      .store_push_o            (store_push),
      .store_push_opcode_o     (store_push_opcode),
      .store_push_txn_o        (store_push_txn),
      .store_push_agent_o      (store_push_agent),
      .store_push_addr_o       (store_push_addr),
      .store_push_hold_set_o   (store_push_hold_set),
      .store_push_wait_peers_o (store_push_wait_peers),
      .store_push_ht_match_o   (store_push_ht_match),
      .store_push_evict_match_o(store_push_evict_match),
      .store_ht_line_held_i    (store_ht_line_held),
      .ht_addr_i               (ht_addr_i),
      .ht_hold_i               (ht_hold_i),
      .ht_held_i               (ht_held_i),
      .ht_release_hold_o       (ht_release_hold_o),
      .ht_hold_set_i           (ht_hold_set_i),
      .ht_wb_i                 (ht_wb_i),
      .ht_wb_data_i            (ht_wb_data_i),
      .ht_peer_i               (ht_peer_i),
      .ht_pin_o                (ht_pin_o),
      .ht_snoop_held_o         (ht_snoop_held_o),
      .ht_writeback_i          (ht_writeback_i),
      .ht_rmw_i                (ht_rmw_i),
      .ht_alloc_valid_i        (ht_alloc_valid_i),
      .ht_alloc_index_i        (ht_alloc_index_i),
      .ht_alloc_addr_i         (ht_alloc_addr_i),
      .ht_free_valid_i         (ht_free_valid_i),
      .ht_free_index_i         (ht_free_index_i),
      .evict_addr_i            (evict_addr),
      .evict_live_i            (evict_live),
      .evict_running_i         (evict_running),
      .evict_held_i            (evict_held),
      .evict_hold_set_i        (evict_hold_set),
      .evict_release_hold_o    (evict_release_hold),
      .evict_answer_i          (evict_answer),
      .evict_peers_i           (evict_peers),
      .evict_dirty_i           (evict_dirty),
      .evict_poison_i          (evict_poison),
      .die_addr_o              (die_addr),
      .die_snooping_o          (die_snooping),
      .die_held_o              (die_held),
      .die_keep_i              (die_keep),
      .start_o                 (start[DIE_BASE+:DIE_ENTRIES]),
      .start_peers_o           (start_peers[DIE_BASE+:DIE_ENTRIES]),
      .start_opcode_o          (start_opcode[DIE_BASE+:DIE_ENTRIES]),
      .start_owner_valid_o     (start_owner_valid[DIE_BASE+:DIE_ENTRIES]),
      .start_owner_o           (start_owner[DIE_BASE+:DIE_ENTRIES]),
      .done_i                  (done[DIE_BASE+:DIE_ENTRIES]),
      .dirty_i                 (dirty[DIE_BASE+:DIE_ENTRIES]),
      .owned_i                 (owned[DIE_BASE+:DIE_ENTRIES]),
      .gone_i                  (gone[DIE_BASE+:DIE_ENTRIES]),
      .poison_i                (poison[DIE_BASE+:DIE_ENTRIES]),
      .stray_i                 (stray[DIE_BASE+:DIE_ENTRIES]),
      .sf_rsp_valid_i          (sf_rsp_valid_i),
      .sf_rsp_index_i          (sf_rsp_index_i),
      .sf_rsp_hit_i            (sf_rsp_hit_i),
      .sf_rsp_retry_i          (sf_rsp_retry_i),
      .sf_rsp_rec_i            (sf_rsp_rec_i),
      .want_sf_o               (want_sf[DIE_ENTRIES-1:0]),
      .want_resp_o             (want_resp[DIE_ENTRIES-1:0]),
      .lookup_o                (lookup[DIE_ENTRIES-1:0]),
      .take_sf_i               (take_sf),
      .pick_sf_i               (pick_sf),
      .take_resp_i             (take_resp),
      .pick_resp_i             (pick_resp),
      .record_o                (die_record),
      .resp_msg_o              (resp_msg),
      .resp_data_o             (resp_data),
      .resp_line_o             (resp_line),
      .resp_poison_o           (resp_poison)
  );

  assign want_hn_req[DIE_ENTRIES-1:0]  = '0;
  assign want_hn_data[DIE_ENTRIES-1:0] = '0;
  assign want_resp[OWN-1:DIE_ENTRIES]  = '0;

  acb_snp_evict #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_ENTRIES (HT_ENTRIES),
      .DIE_ENTRIES(DIE_ENTRIES),
      .VB_DEPTH   (VB_DEPTH),
      .SEQ_ID_W   (SEQ_ID_W)
  ) u_evict (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .fence_i                (fence_i),
      .fence_hold_i           (fence_hold_i),
      .sf_evict_valid_i       (sf_evict_valid_i),
      .sf_evict_addr_i        (sf_evict_addr_i),
      .sf_evict_vb_index_i    (sf_evict_vb_index_i),
      .sf_evict_peer_i        (sf_evict_peer_i),
      .sf_evict_hold_set_i    (created_hold_set),
      .release_hold_i         (evict_release_hold),
      .hold_keep_i            (evict_keep),
      .seq_lookup_valid_o     (seq_lookup_valid_o),
      .seq_lookup_id_o        (seq_lookup_id_o),
      .seq_lookup_addr_o      (seq_lookup_addr_o),
      .seq_result_valid_i     (seq_result_valid_i),
      .seq_result_id_i        (seq_result_id_i),
      .seq_result_owner_i     (seq_result_owner_i),
      .seq_wake_valid_i       (seq_wake_valid_i),
      .seq_wake_id_i          (seq_wake_id_i),
      .seq_round_started_o    (seq_round_started_o),
      .sf_rsp_valid_i         (sf_rsp_valid_i),
      .sf_rsp_index_i         (sf_rsp_index_i),
      .sf_rsp_hit_i           (sf_rsp_hit_i),
      .sf_rsp_retry_i         (sf_rsp_retry_i),
      .sf_rsp_rec_i           (sf_rsp_rec_i),
      .die_rsp_valid_i        (die_rsp_valid_i),
      .die_rsp_msg_i          (die_rsp_msg_i),
      .die_addr_i             (die_addr),
      .die_snooping_i         (die_snooping),
      .die_held_i             (die_held),
      .store_evict_line_held_i(store_evict_line_held),
      .start_o                (start[EVICT_BASE+:VB_DEPTH]),
      .start_peers_o          (start_peers[EVICT_BASE+:VB_DEPTH]),
      .start_opcode_o         (start_opcode[EVICT_BASE+:VB_DEPTH]),
      .start_owner_valid_o    (start_owner_valid[EVICT_BASE+:VB_DEPTH]),
      .start_owner_o          (start_owner[EVICT_BASE+:VB_DEPTH]),
      .done_i                 (done[EVICT_BASE+:VB_DEPTH]),
      .dirty_i                (dirty[EVICT_BASE+:VB_DEPTH]),
      .poison_i               (poison[EVICT_BASE+:VB_DEPTH] | stray[EVICT_BASE+:VB_DEPTH]),
      .hn_wait_o              (hn_wait[EVICT_BASE+:VB_DEPTH]),
      .hn_expire_i            (hn_expire[EVICT_BASE+:VB_DEPTH]),
      .want_sf_o              (want_sf[OWN-1:DIE_ENTRIES]),
      .want_hn_req_o          (want_hn_req[OWN-1:DIE_ENTRIES]),
      .want_hn_data_o         (want_hn_data[OWN-1:DIE_ENTRIES]),
      .lookup_o               (lookup[OWN-1:DIE_ENTRIES]),
      .take_sf_i              (take_sf),
      .pick_sf_i              (pick_sf),
      .sf_release_i           (sf_release),
      .sf_index_i             (sf_index),
      .take_hn_req_i          (take_hn_req),
      .pick_hn_req_i          (pick_hn_req),
      .take_hn_data_i         (take_hn_data),
      .pick_hn_data_i         (pick_hn_data),
      .evict_addr_o           (evict_addr),
      .evict_live_o           (evict_live),
      .evict_running_o        (evict_running),
      .evict_held_o           (evict_held),
      .evict_hold_set_o       (evict_hold_set),
      .evict_answer_o         (evict_answer),
      .evict_peers_o          (evict_peers),
      .evict_dirty_o          (evict_dirty),
      .evict_peer_o           (evict_peer),
      .evict_poison_o         (evict_poison),
      .evict_hn_agent_o       (evict_hn_agent),
      .evict_hn_txn_o         (evict_hn_txn)
  );

  acb_snp_sched #(
      .HT_ENTRIES (HT_ENTRIES),
      .SLICE      (SLICE),
      .DIE_ENTRIES(DIE_ENTRIES),
      .VB_DEPTH   (VB_DEPTH),
      .SEQ_ID_W   (SEQ_ID_W),
      .LINE_W     (LINE_W)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .socket_id_i        (socket_id_i),
      .want_sf_i          (want_sf),
      .want_resp_i        (want_resp),
      .want_hn_req_i      (want_hn_req),
      .want_hn_data_i     (want_hn_data),
      .lookup_i           (lookup),
      .own_addr_i         ({evict_addr, die_addr}),
      .take_sf_o          (take_sf),
      .pick_sf_o          (pick_sf),
      .take_resp_o        (take_resp),
      .pick_resp_o        (pick_resp),
      .take_hn_req_o      (take_hn_req),
      .pick_hn_req_o      (pick_hn_req),
      .take_hn_data_o     (take_hn_data),
      .pick_hn_data_o     (pick_hn_data),
      .sf_release_o       (sf_release),
      .sf_index_o         (sf_index),
      .record_i           (die_record),
      .resp_msg_i         (resp_msg),
      .resp_data_i        (resp_data),
      .resp_line_i        (resp_line),
      .resp_poison_i      (resp_poison),
      .evict_dirty_i      (evict_dirty),
      .evict_poison_i     (evict_poison),
      .evict_addr_i       (evict_addr),
      .evict_hn_agent_i   (evict_hn_agent),
      .evict_hn_txn_i     (evict_hn_txn),
      .evict_peer_i       (evict_peer),
      .sf_req_valid_o     (sf_req_valid_o),
      .sf_req_ready_i     (sf_req_ready_i),
      .sf_req_op_o        (sf_req_op_o),
      .sf_req_addr_o      (sf_req_addr_o),
      .sf_req_rec_o       (sf_req_rec_o),
      .sf_req_index_o     (sf_req_index_o),
      .seq_release_valid_o(seq_release_valid_o),
      .seq_release_id_o   (seq_release_id_o),
      .die_req_valid_o    (die_req_valid_o),
      .die_req_msg_o      (die_req_msg_o),
      .die_req_peer_o     (die_req_peer_o),
      .die_req_ready_i    (die_req_ready_i),
      .die_rsp_valid_o    (die_rsp_valid_o),
      .die_rsp_msg_o      (die_rsp_msg_o),
      .die_rsp_ready_i    (die_rsp_ready_i),
      .lb_read_valid_o    (lb_read_valid_o),
      .lb_read_ready_i    (lb_read_ready_i),
      .lb_read_line_o     (lb_read_line_o),
      .lb_read_agent_o    (lb_read_agent_o),
      .lb_read_txn_o      (lb_read_txn_o),
      .lb_read_poison_o   (lb_read_poison_o)
  );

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
      .push_opcode_i     (store_push_opcode),
      .push_txn_i        (store_push_txn),
      .push_agent_i      (store_push_agent),
      .push_addr_i       (store_push_addr),
      .push_hold_set_i   (store_push_hold_set),
      .push_wait_peers_i (store_push_wait_peers),
      .push_ht_match_i   (store_push_ht_match),
      .push_evict_match_i(store_push_evict_match),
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
      .new_alloc_valid_i (new_alloc_valid),
      .new_alloc_addr_i  (new_alloc_addr),
      .new_alloc_set_i   (new_alloc_set),
      .new_evict_valid_i (new_evict_valid),
      .new_evict_addr_i  (new_evict_addr),
      .new_evict_set_i   (new_evict_set),
      .ht_line_held_o    (store_ht_line_held),
      .evict_line_held_o (store_evict_line_held)
  );

endmodule
