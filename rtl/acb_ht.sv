module acb_ht
  import acb_pkg::*;
  import acb_ht_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_DEPTH = DEF_HT_DEPTH,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    parameter int unsigned SEQ_ID_W = 8,
    parameter int unsigned LINE_W = 8,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned ENTRIES = HT_DEPTH / NUM_SLICES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned BANKS = 3,
    localparam int unsigned GROUPS = (ENTRIES + 63) / 64
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic       [    SOCKET_W-1:0]                   socket_id_i,
    input acb_quota_t [          NP-1:0]                   ht_quota_i,
    input logic       [          NP-1:0][QOS_WEIGHT_W-1:0] weight_i,
    input logic       [          NP-1:0]                   fence_i,
    input logic       [          NP-1:0]                   fence_hold_i,
    input logic       [WAIT_CLASSES-1:0]                   step_i,
    input logic       [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps_i,

    // expired waits on a peer or the home node
    output logic                   expire_valid_o,
    output logic [         NP-1:0] expire_peers_o,
    output logic [LINE_ADDR_W-1:0] expire_addr_o,
    output logic [      TXN_W-1:0] expire_txn_o,

    // peer requests
    input  logic     [NP-1:0]         link_req_valid_i,
    input  acb_msg_t [NP-1:0]         link_req_msg_i,
    input  logic     [NP-1:0][NP-1:0] link_req_hold_set_i,
    output logic     [NP-1:0]         link_req_ready_o,

    // responses addressed to UNIT_HT: acks from the links, home-node answers from the lanes
    input  logic     [     NP-1:0]         link_rsp_valid_i,
    input  acb_msg_t [     NP-1:0]         link_rsp_msg_i,
    // an ACK that names no entry waiting for it, a cycle later, and the entries that take write data
    output logic     [     NP-1:0]         link_idle_o,
    output logic     [ENTRIES-1:0][NP-1:0] write_wait_o,
    input  logic     [     NP-1:0]         die_rsp_valid_i,
    input  acb_msg_t [     NP-1:0]         die_rsp_msg_i,

    // line buffer
    input  logic           [BANKS-1:0]              written_valid_i,
    input  logic           [BANKS-1:0][ LINE_W-1:0] written_line_i,
    input  logic           [BANKS-1:0]              written_beat_i,
    output logic           [     NP:0]              lb_read_valid_o,
    input  logic           [     NP:0]              lb_read_ready_i,
    output logic           [     NP:0][ LINE_W-1:0] lb_read_line_o,
    output logic           [     NP:0][AGENT_W-1:0] lb_read_agent_o,
    output logic           [     NP:0][  TXN_W-1:0] lb_read_txn_o,
    output logic           [     NP:0]              lb_read_poison_o,
    output logic           [     NP:0]              lb_read_keep_mask_o,
    // GRANT tags of the reads whose beats leave to the requesters
    output acb_grant_tag_t [     NP:0]              lb_read_grant_tag_o,

    // to the requesters
    output logic     [NP-1:0] link_rsp_valid_o,
    output acb_msg_t [NP-1:0] link_rsp_msg_o,
    input  logic     [NP-1:0] link_rsp_ready_i,

    // to the home node, with the snoop engine's eviction writebacks
    output logic                  die_req_valid_o,
    output acb_msg_t              die_req_msg_o,
    input  logic                  die_req_ready_i,
    input  logic                  evict_valid_i,
    input  acb_msg_t              evict_msg_i,
    input  logic     [PEER_W-1:0] evict_peer_i,
    output logic                  evict_ready_o,
    output logic     die_rsp_valid_o,
    output acb_msg_t die_rsp_msg_o,
    input  logic     die_rsp_ready_i,

    // ordered writes waiting for their turn toward the home node
    output logic                 ord_check_valid_o,
    output logic [   PEER_W-1:0] ord_check_peer_o,
    output logic [ORD_SRC_W-1:0] ord_check_src_o,
    output logic [ORD_SEQ_W-1:0] ord_check_seq_o,
    input  logic                 ord_check_turn_i,
    output logic                 ord_issue_o,

    // sequencer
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
    input  logic                   seq_release_ready_i,
    output logic [    ENTRIES-1:0] seq_round_started_o,

    // snoop filter
    output logic                          sf_req_valid_o,
    input  logic                          sf_req_ready_i,
    output acb_sf_op_e                    sf_req_op_o,
    output logic        [LINE_ADDR_W-1:0] sf_req_addr_o,
    output acb_sf_rec_t                   sf_req_rec_o,
    output logic        [    INDEX_W-1:0] sf_req_index_o,
    input  logic                          sf_rsp_valid_i,
    input  logic        [    INDEX_W-1:0] sf_rsp_index_i,
    input  logic                          sf_rsp_hit_i,
    input  logic                          sf_rsp_retry_i,
    input  acb_sf_rec_t                   sf_rsp_rec_i,

    // snoop engine
    output logic                              job_valid_o,
    output logic        [INDEX_W-1:0]         job_index_o,
    output logic        [     NP-1:0]         job_peers_o,
    output acb_opcode_e                       job_opcode_o,
    output logic                              job_owner_valid_o,
    output logic        [ PEER_W-1:0]         job_owner_o,
    input  logic        [ENTRIES-1:0]         gather_done_i,
    input  logic        [ENTRIES-1:0]         gather_dirty_i,
    input  logic        [ENTRIES-1:0]         gather_owned_i,
    input  logic        [ENTRIES-1:0][NP-1:0] gather_gone_i,
    input  logic        [ENTRIES-1:0]         gather_poison_i,

    // entry status for home-node snoops
    output logic [    ENTRIES-1:0][LINE_ADDR_W-1:0] entry_addr_o,
    output logic [    ENTRIES-1:0]                  entry_hold_o,
    output logic [    ENTRIES-1:0]                  entry_held_o,
    output logic [    ENTRIES-1:0][         NP-1:0] entry_hold_set_o,
    output logic [    ENTRIES-1:0]                  entry_wb_o,
    output logic [    ENTRIES-1:0]                  entry_wb_data_o,
    output logic [    ENTRIES-1:0][     PEER_W-1:0] entry_peer_o,
    input  logic [    ENTRIES-1:0]                  entry_pin_i,
    input  logic [    ENTRIES-1:0]                  snoop_held_i,
    input  logic [    ENTRIES-1:0]                  release_hold_i,
    input  logic [    ENTRIES-1:0][         NP-1:0] hold_keep_i,
    output logic [    ENTRIES-1:0]                  entry_writeback_o,
    output logic [    ENTRIES-1:0]                  entry_rmw_o,
    output logic                                    alloc_valid_o,
    output logic [    INDEX_W-1:0]                  alloc_index_o,
    output logic [LINE_ADDR_W-1:0]                  alloc_addr_o,
    output logic                                    free_valid_o,
    output logic [    INDEX_W-1:0]                  free_index_o
);

  `include "acb_assert.svh"

  function automatic logic [NP-1:0] peer_bit(logic [PEER_W-1:0] peer);
    return NP'(1) << peer;
  endfunction

  // zero-extending copies, widths differ only in some builds
  function automatic logic [SEQ_ID_W-1:0] seq_id(logic [INDEX_W-1:0] index);
    seq_id              = '0;
    seq_id[INDEX_W-1:0] = index;
  endfunction

  function automatic logic [PEERS_MAX-1:0] present_vector(logic [NP-1:0] peers);
    present_vector         = '0;
    present_vector[NP-1:0] = peers;
  endfunction


  // entry fields
  ht_state_e   [ENTRIES-1:0]                  state_q;
  acb_opcode_e [ENTRIES-1:0]                  opcode_q;
  logic        [ENTRIES-1:0][LINE_ADDR_W-1:0] addr_q;
  logic        [ENTRIES-1:0][     PEER_W-1:0] peer_q;
  logic        [ENTRIES-1:0][   SOCKET_W-1:0] req_socket_q;
  logic        [ENTRIES-1:0][    AGENT_W-1:0] req_agent_q;
  logic        [ENTRIES-1:0][      TXN_W-1:0] req_txn_q;
  logic        [ENTRIES-1:0][    AGENT_W-1:0] hn_agent_q;
  logic        [ENTRIES-1:0][      TXN_W-1:0] hn_txn_q;
  acb_state_e  [ENTRIES-1:0]                  hn_state_q;
  logic        [ENTRIES-1:0]                  error_q;
  logic        [ENTRIES-1:0]                  ack_owed_q;
  logic        [ENTRIES-1:0]                  late_q;
  logic        [ENTRIES-1:0]                  late_reply_q;
  logic        [ENTRIES-1:0]                  late_round_q;
  logic        [ENTRIES-1:0]                  hit_q;
  acb_sf_rec_t [ENTRIES-1:0]                  rec_q;
  logic        [ENTRIES-1:0][         NP-1:0] snoop_peers_q;
  logic        [ENTRIES-1:0]                  wb_send_q;
  logic        [ENTRIES-1:0]                  dirty_q;
  logic        [ENTRIES-1:0]                  owned_q;
  logic        [ENTRIES-1:0][         NP-1:0] gone_q;
  logic        [ENTRIES-1:0]                  poison_q;
  acb_state_e  [ENTRIES-1:0]                  grant_state_q;
  logic        [ENTRIES-1:0]                  ordered_q;
  logic        [ENTRIES-1:0][  ORD_SRC_W-1:0] ord_src_q;
  logic        [ENTRIES-1:0][  ORD_SEQ_W-1:0] ord_seq_q;

  // schedulers
  logic        [ENTRIES-1:0]                  want_ack;
  logic        [ENTRIES-1:0]                  want_hn_data;
  logic        [ENTRIES-1:0]                  want_sf;
  logic        [     NP-1:0][    ENTRIES-1:0] want_hn_req;
  logic        [     NP-1:0]                  within_floor;
  logic        [     NP-1:0][    ENTRIES-1:0] want_reply;
  logic                                       pick_sf_valid;
  logic        [INDEX_W-1:0]                  pick_sf;
  logic        [ENTRIES-1:0]                  pick_sf_onehot;
  logic        [        1:0][    ENTRIES-1:0] pick_sf_held;
  logic        [        1:0][     GROUPS-1:0] pick_sf_group;
  logic                                       take_sf;
  logic        [ENTRIES-1:0]                  hn_req_take;
  logic        [ENTRIES-1:0]                  ack_take;
  logic        [ENTRIES-1:0]                  hn_data_take;
  logic        [     NP-1:0][    ENTRIES-1:0] reply_take;
  acb_state_e  [     NP-1:0]                  reply_state;
  logic        [ENTRIES-1:0]                  ord_go;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      want_ack[entry] = ack_owed_q[entry];
      want_hn_data[entry] = (state_q[entry] == HT_HN_DATA);
      want_sf[entry] = (state_q[entry] == HT_SF_REQ) || (state_q[entry] == HT_WB_READ)
          || (state_q[entry] == HT_REC_REQ);
      for (int unsigned link = 0; link < NP; link++) begin
        want_hn_req[link][entry] = (state_q[entry] == HT_HN_REQ) && !snoop_held_i[entry]
                                   && (!ordered_q[entry] || ord_go[entry])
                                   && (peer_q[entry] == PEER_W'(link));
        want_reply[link][entry] = ((state_q[entry] == HT_WRGO) || (state_q[entry] == HT_REPLY)
                                   || late_reply_q[entry])
                                  && (peer_q[entry] == PEER_W'(link));
      end
    end
  end

  // Snoop-filter requests of peers within their floor go first, so that a flooding peer's
  // backlog at the request port does not hold back the other peers' grants.
  logic [ENTRIES-1:0] sf_first;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      sf_first[entry] = (peer_bit(peer_q[entry]) & within_floor) != '0;
    end
  end

  acb_group_pick #(
      .N(ENTRIES)
  ) u_sf_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_sf),
      .first_i (sf_first),
      .take_i  (take_sf),
      .valid_o (pick_sf_valid),
      .index_o (pick_sf),
      .onehot_o(pick_sf_onehot),
      .held_o  (pick_sf_held),
      .group_o (pick_sf_group)
  );

  // requests, acknowledgements and write data to the home node
  acb_ht_hn #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .ENTRIES    (ENTRIES),
      .SLICE      (SLICE),
      .LINE_W     (LINE_W)
  ) u_hn (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .socket_id_i    (socket_id_i),
      .weight_i       (weight_i),
      .within_floor_i (within_floor),
      .req_want_i     (want_hn_req),
      .ack_want_i     (want_ack),
      .data_want_i    (want_hn_data),
      .opcode_i       (opcode_q),
      .addr_i         (addr_q),
      .rec_i          (rec_q),
      .peer_i         (peer_q),
      .hn_agent_i     (hn_agent_q),
      .hn_txn_i       (hn_txn_q),
      .req_take_o     (hn_req_take),
      .ack_take_o     (ack_take),
      .data_take_o    (hn_data_take),
      .die_req_valid_o(die_req_valid_o),
      .die_req_msg_o  (die_req_msg_o),
      .die_req_ready_i(die_req_ready_i),
      .evict_valid_i  (evict_valid_i),
      .evict_msg_i    (evict_msg_i),
      .evict_peer_i   (evict_peer_i),
      .evict_ready_o  (evict_ready_o),
      .die_rsp_valid_o(die_rsp_valid_o),
      .die_rsp_msg_o  (die_rsp_msg_o),
      .die_rsp_ready_i(die_rsp_ready_i),
      .lb_read_valid_o(lb_read_valid_o[NP]),
      .lb_read_ready_i(lb_read_ready_i[NP]),
      .lb_read_line_o (lb_read_line_o[NP]),
      .lb_read_agent_o(lb_read_agent_o[NP]),
      .lb_read_txn_o  (lb_read_txn_o[NP])
  );

  assign lb_read_keep_mask_o[NP] = 1'b1;
  assign lb_read_poison_o[NP]    = 1'b0;
  assign lb_read_grant_tag_o[NP] = '0;

  // snoop filter: allocation or lookup first, the record update after the requester is done
  logic                          sf_valid_q;
  acb_sf_op_e                    sf_op_q;
  logic        [LINE_ADDR_W-1:0] sf_addr_q;
  acb_sf_rec_t                   sf_rec_q;
  logic        [    INDEX_W-1:0] sf_index_q;
  acb_sf_op_e                    sf_op;
  acb_sf_rec_t                   sf_rec;

  typedef struct packed {
    ht_state_e              state;
    acb_opcode_e            opcode;
    acb_sf_rec_t            rec;
    logic [PEER_W-1:0]      peer;
    logic                   owned;
    acb_state_e             grant_state;
    logic [NP-1:0]          gone;
    logic                   dirty;
    acb_state_e             hn_state;
    logic                   wb_send;
    logic [LINE_ADDR_W-1:0] addr;
  } sf_view_t;

  sf_view_t [ENTRIES-1:0] sf_view;
  sf_view_t               sf_entry;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      sf_view[entry] = '{
          state: state_q[entry],
          opcode: opcode_q[entry],
          rec: rec_q[entry],
          peer: peer_q[entry],
          owned: owned_q[entry],
          grant_state: grant_state_q[entry],
          gone: gone_q[entry],
          dirty: dirty_q[entry],
          hn_state: hn_state_q[entry],
          wb_send: wb_send_q[entry],
          addr: addr_q[entry]
      };
    end
  end

  acb_staged_mux #(
      .T   (sf_view_t),
      .N   (ENTRIES),
      .SETS(2)
  ) u_sf_mux (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (pick_sf_held),
      .group_i(pick_sf_group),
      .data_i (sf_view),
      .data_o (sf_entry)
  );

  always_comb begin
    acb_sf_rec_t    old_rec;
    logic [NP-1:0]  requester;
    logic [NP-1:0]  present;
    logic [NP-1:0]  dropped;
    old_rec   = sf_entry.rec;
    requester = peer_bit(sf_entry.peer);
    present   = old_rec.present[NP-1:0];
    dropped   = fence_i & ~fence_hold_i;
    sf_rec    = old_rec;
    sf_op     = SF_OP_UPDATE;
    if (sf_entry.state == HT_SF_REQ) begin
      sf_op = is_cacheable_read(sf_entry.opcode) ? SF_OP_ALLOC : SF_OP_LOOKUP;
    end else if (sf_entry.state == HT_WB_READ) begin
      sf_op = SF_OP_LOOKUP;
    end else begin
      case (sf_entry.opcode)
        // a fenced owner stays in the record until a transaction takes its answer as poison
        OP_RD_SHARED: begin
          if (sf_entry.owned) begin
            sf_rec.owner_valid = 1'b1;
          end else if ((sf_entry.grant_state == ST_E) || (sf_entry.grant_state == ST_O)
                       || (sf_entry.grant_state == ST_M)) begin
            sf_rec.owner_valid = 1'b1;
            sf_rec.owner       = sf_entry.peer;
          end else begin
            sf_rec.owner_valid = 1'b0;
          end
          if (sf_rec.owner_valid) begin
            dropped = dropped & ~peer_bit(sf_rec.owner);
          end
          sf_rec.present = present_vector(((present & ~sf_entry.gone) | requester) & ~dropped);
          sf_rec.bridge_state = (sf_entry.dirty && (sf_entry.hn_state == ST_E))
                                ? ST_M : sf_entry.hn_state;
        end
        OP_RD_UNIQUE, OP_CLEAN_UNIQUE: begin
          sf_rec.present = present_vector(requester);
          sf_rec.owner_valid = 1'b1;
          sf_rec.owner = sf_entry.peer;
          sf_rec.bridge_state = (sf_entry.dirty && (sf_entry.hn_state == ST_E))
                                ? ST_M : sf_entry.hn_state;
        end
        default: begin
          if (old_rec.owner_valid) begin
            dropped = dropped & ~peer_bit(old_rec.owner);
          end
          sf_rec.present = present_vector(present & ~requester & ~dropped);
          if (old_rec.owner_valid && (old_rec.owner == sf_entry.peer)) begin
            sf_rec.owner_valid = 1'b0;
            if (sf_entry.wb_send) begin
              sf_rec.bridge_state = ((present & ~requester) != '0) ? ST_S : ST_I;
            end
          end
        end
      endcase
    end
  end

  assign take_sf = pick_sf_valid && (!sf_valid_q || sf_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sf_valid_q <= 1'b0;
    end else if (take_sf) begin
      sf_valid_q <= 1'b1;
    end else if (sf_req_ready_i) begin
      sf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_sf) begin
      sf_op_q    <= sf_op;
      sf_addr_q  <= sf_entry.addr;
      sf_rec_q   <= sf_rec;
      sf_index_q <= pick_sf;
    end
  end

  assign sf_req_valid_o = sf_valid_q;
  assign sf_req_op_o    = sf_op_q;
  assign sf_req_addr_o  = sf_addr_q;
  assign sf_req_rec_o   = sf_rec_q;
  assign sf_req_index_o = sf_index_q;

  // snoop jobs, ordered writes and release
  logic [ENTRIES-1:0] job_take;
  logic [ENTRIES-1:0] release_take;
  logic [ PEER_W-1:0] release_peer;
  logic               take_free;

  acb_ht_sched #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .ENTRIES    (ENTRIES),
      .SEQ_ID_W   (SEQ_ID_W)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .state_i            (state_q),
      .opcode_i           (opcode_q),
      .peer_i             (peer_q),
      .rec_i              (rec_q),
      .snoop_peers_i      (snoop_peers_q),
      .ack_owed_i         (ack_owed_q),
      .late_i             (late_q),
      .late_reply_i       (late_reply_q),
      .late_round_i       (late_round_q),
      .ordered_i          (ordered_q),
      .ord_src_i          (ord_src_q),
      .ord_seq_i          (ord_seq_q),
      .entry_pin_i        (entry_pin_i),
      .job_valid_o        (job_valid_o),
      .job_index_o        (job_index_o),
      .job_peers_o        (job_peers_o),
      .job_opcode_o       (job_opcode_o),
      .job_owner_valid_o  (job_owner_valid_o),
      .job_owner_o        (job_owner_o),
      .job_take_o         (job_take),
      .ord_check_valid_o  (ord_check_valid_o),
      .ord_check_peer_o   (ord_check_peer_o),
      .ord_check_src_o    (ord_check_src_o),
      .ord_check_seq_o    (ord_check_seq_o),
      .ord_check_turn_i   (ord_check_turn_i),
      .ord_issue_o        (ord_issue_o),
      .ord_go_o           (ord_go),
      .hn_req_take_i      (hn_req_take),
      .seq_release_valid_o(seq_release_valid_o),
      .seq_release_id_o   (seq_release_id_o),
      .seq_release_ready_i(seq_release_ready_i),
      .release_take_o     (release_take),
      .free_valid_o       (take_free),
      .free_index_o       (free_index_o),
      .free_peer_o        (release_peer)
  );

  assign free_valid_o = take_free;

  // allocation
  logic     [ENTRIES-1:0] idle;
  logic                   alloc;
  logic     [INDEX_W-1:0] free_index;
  logic     [ PEER_W-1:0] alloc_link;
  // verilator lint_off UNUSEDSIGNAL
  // only the fields an entry keeps are read
  acb_msg_t               alloc_msg;
  // verilator lint_on UNUSEDSIGNAL
  logic     [     NP-1:0] alloc_hold_set;
  logic     [INDEX_W-1:0] lookup_index;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_idle
    assign idle[entry] = (state_q[entry] == HT_IDLE);
  end

  acb_ht_alloc #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .ENTRIES    (ENTRIES)
  ) u_alloc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ht_quota_i         (ht_quota_i),
      .weight_i           (weight_i),
      .link_req_valid_i   (link_req_valid_i),
      .link_req_msg_i     (link_req_msg_i),
      .link_req_hold_set_i(link_req_hold_set_i),
      .link_req_ready_o   (link_req_ready_o),
      .idle_i             (idle),
      .free_valid_i       (take_free),
      .free_peer_i        (release_peer),
      .alloc_o            (alloc),
      .alloc_index_o      (free_index),
      .alloc_peer_o       (alloc_link),
      .alloc_msg_o        (alloc_msg),
      .alloc_hold_set_o   (alloc_hold_set),
      .within_floor_o     (within_floor),
      .lookup_valid_o     (seq_lookup_valid_o),
      .lookup_index_o     (lookup_index),
      .lookup_addr_o      (seq_lookup_addr_o)
  );

  assign seq_lookup_id_o = seq_id(lookup_index);
  assign alloc_valid_o   = alloc;
  assign alloc_index_o   = free_index;
  assign alloc_addr_o    = alloc_msg.addr;

  // replies to the requesters, with the line when it carries data
  logic [ENTRIES-1:0]         reply_wr_go;
  logic [ENTRIES-1:0][NP-1:0] reply_gone;

  // a fenced peer's copy counts as gone
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_wr_go
    assign reply_wr_go[entry] = (state_q[entry] == HT_WRGO);
    assign reply_gone[entry]  = gone_q[entry] | fence_i;
  end

  acb_ht_reply #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .ENTRIES    (ENTRIES),
      .SLICE      (SLICE),
      .LINE_W     (LINE_W)
  ) u_reply (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .socket_id_i        (socket_id_i),
      .want_i             (want_reply),
      .wr_go_i            (reply_wr_go),
      .error_i            (error_q),
      .opcode_i           (opcode_q),
      .hn_state_i         (hn_state_q),
      .dirty_i            (dirty_q),
      .owned_i            (owned_q),
      .rec_i              (rec_q),
      .peer_i             (peer_q),
      .gone_i             (reply_gone),
      .poison_i           (poison_q),
      .hit_i              (hit_q),
      .req_socket_i       (req_socket_q),
      .req_agent_i        (req_agent_q),
      .req_txn_i          (req_txn_q),
      .addr_i             (addr_q),
      .take_o             (reply_take),
      .state_o            (reply_state),
      .link_rsp_valid_o   (link_rsp_valid_o),
      .link_rsp_msg_o     (link_rsp_msg_o),
      .link_rsp_ready_i   (link_rsp_ready_i),
      .lb_read_valid_o    (lb_read_valid_o[NP-1:0]),
      .lb_read_ready_i    (lb_read_ready_i[NP-1:0]),
      .lb_read_line_o     (lb_read_line_o[NP-1:0]),
      .lb_read_agent_o    (lb_read_agent_o[NP-1:0]),
      .lb_read_txn_o      (lb_read_txn_o[NP-1:0]),
      .lb_read_poison_o   (lb_read_poison_o[NP-1:0]),
      .lb_read_grant_tag_o(lb_read_grant_tag_o[NP-1:0])
  );

  assign lb_read_keep_mask_o[NP-1:0] = '0;

  // waits on one party, timed by containment
  logic [ENTRIES-1:0]                           timer_wait;
  logic [ENTRIES-1:0][$clog2(WAIT_CLASSES)-1:0] timer_class;
  logic [ENTRIES-1:0]                           timer_restart;
  logic [ENTRIES-1:0][                  NP-1:0] timer_peers;
  logic [ENTRIES-1:0]                           timer_expire;

  acb_cnt_timer #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .N          (ENTRIES),
      .UNIT       (UNIT_HT),
      .SLICE      (SLICE)
  ) u_timer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (step_i),
      .steps_i       (steps_i),
      .wait_i        (timer_wait),
      .class_i       (timer_class),
      .restart_i     (timer_restart),
      .peers_i       (timer_peers),
      .addr_i        (addr_q),
      .expire_valid_o(expire_valid_o),
      .expire_peers_o(expire_peers_o),
      .expire_addr_o (expire_addr_o),
      .expire_txn_o  (expire_txn_o),
      .expire_entry_o(timer_expire)
  );

  // entry table
  logic [ENTRIES-1:0] sf_take;

  assign sf_take = pick_sf_onehot & {ENTRIES{take_sf}};

  acb_ht_entry #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .ENTRIES    (ENTRIES),
      .SEQ_ID_W   (SEQ_ID_W),
      .LINE_W     (LINE_W)
  ) u_entry (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fence_i           (fence_i),
      .fence_hold_i      (fence_hold_i),
      .alloc_i           (alloc),
      .alloc_index_i     (free_index),
      .alloc_peer_i      (alloc_link),
      .alloc_msg_i       (alloc_msg),
      .alloc_hold_set_i  (alloc_hold_set),
      .seq_result_valid_i(seq_result_valid_i),
      .seq_result_id_i   (seq_result_id_i),
      .seq_result_owner_i(seq_result_owner_i),
      .seq_wake_valid_i  (seq_wake_valid_i),
      .seq_wake_id_i     (seq_wake_id_i),
      .link_rsp_valid_i  (link_rsp_valid_i),
      .link_rsp_msg_i    (link_rsp_msg_i),
      .link_idle_o       (link_idle_o),
      .write_wait_o      (write_wait_o),
      .die_rsp_valid_i   (die_rsp_valid_i),
      .die_rsp_msg_i     (die_rsp_msg_i),
      .written_valid_i   (written_valid_i),
      .written_line_i    (written_line_i),
      .written_beat_i    (written_beat_i),
      .sf_rsp_valid_i    (sf_rsp_valid_i),
      .sf_rsp_index_i    (sf_rsp_index_i),
      .sf_rsp_hit_i      (sf_rsp_hit_i),
      .sf_rsp_retry_i    (sf_rsp_retry_i),
      .sf_rsp_rec_i      (sf_rsp_rec_i),
      .gather_done_i     (gather_done_i),
      .gather_dirty_i    (gather_dirty_i),
      .gather_owned_i    (gather_owned_i),
      .gather_gone_i     (gather_gone_i),
      .gather_poison_i   (gather_poison_i),
      .hn_req_take_i     (hn_req_take),
      .hn_data_take_i    (hn_data_take),
      .ack_take_i        (ack_take),
      .sf_take_i         (sf_take),
      .job_take_i        (job_take),
      .release_take_i    (release_take),
      .reply_take_i      (reply_take),
      .reply_state_i     (reply_state),
      .timer_wait_o      (timer_wait),
      .timer_class_o     (timer_class),
      .timer_restart_o   (timer_restart),
      .timer_peers_o     (timer_peers),
      .timer_expire_i    (timer_expire),
      .state_o           (state_q),
      .opcode_o          (opcode_q),
      .addr_o            (addr_q),
      .peer_o            (peer_q),
      .req_socket_o      (req_socket_q),
      .req_agent_o       (req_agent_q),
      .req_txn_o         (req_txn_q),
      .hn_agent_o        (hn_agent_q),
      .hn_txn_o          (hn_txn_q),
      .hn_state_o        (hn_state_q),
      .error_o           (error_q),
      .ack_owed_o        (ack_owed_q),
      .late_o            (late_q),
      .late_reply_o      (late_reply_q),
      .late_round_o      (late_round_q),
      .hit_o             (hit_q),
      .rec_o             (rec_q),
      .snoop_peers_o     (snoop_peers_q),
      .wb_send_o         (wb_send_q),
      .dirty_o           (dirty_q),
      .owned_o           (owned_q),
      .gone_o            (gone_q),
      .poison_o          (poison_q),
      .grant_state_o     (grant_state_q),
      .ordered_o         (ordered_q),
      .ord_src_o         (ord_src_q),
      .ord_seq_o         (ord_seq_q),
      .entry_addr_o      (entry_addr_o),
      .entry_hold_o      (entry_hold_o),
      .entry_held_o      (entry_held_o),
      .release_hold_i    (release_hold_i),
      .hold_keep_i       (hold_keep_i),
      .entry_hold_set_o  (entry_hold_set_o),
      .entry_wb_o        (entry_wb_o),
      .entry_wb_data_o   (entry_wb_data_o),
      .entry_peer_o      (entry_peer_o),
      .entry_pin_i       (entry_pin_i),
      .snoop_held_i      (snoop_held_i),
      .entry_writeback_o (entry_writeback_o),
      .entry_rmw_o       (entry_rmw_o)
  );

  // A round begins once its first message has left the entry: the HN request of a read or
  // RD_DEVICE, the WR_GO of a write, and the COMP of anything else. A timed-out entry stays in its
  // round until the sequencer release. Only the sequencer's checks read this, so synthesis sees a
  // constant.
`ifndef SYNTHESIS
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (late_q[entry]) begin
        seq_round_started_o[entry] = late_round_q[entry];
      end else begin
        case (state_q[entry])
          HT_IDLE, HT_LOOKUP, HT_PARKED: seq_round_started_o[entry] = 1'b0;
          default: begin
            case (first_step(opcode_q[entry]))
              HT_HN_REQ: seq_round_started_o[entry] = (state_q[entry] != HT_HN_REQ);
              HT_WRGO:   seq_round_started_o[entry] = (state_q[entry] != HT_WRGO);
              default:   seq_round_started_o[entry] = (state_q[entry] == HT_RELEASE);
            endcase
          end
        endcase
      end
    end
  end
`else
  assign seq_round_started_o = '0;
`endif

`ifndef SYNTHESIS
  for (genvar link = 0; link < NP; link++) begin : g_check_link
    // the unpacker drops a waiting request in the cycle its peer is fenced
    `ACB_ASSERT(req_held,
                link_req_valid_i[link] && !link_req_ready_o[link]
                |=> fence_i[link] || (link_req_valid_i[link] && $stable(link_req_msg_i[link])))
    `ACB_ASSERT(req_none_fenced, fence_i[link] |-> !link_req_valid_i[link])
    `ACB_ASSERT(reply_held,
                link_rsp_valid_o[link] && !link_rsp_ready_i[link]
                |=> link_rsp_valid_o[link] && $stable(
                    link_rsp_msg_o[link]
                ))
    `ACB_ASSERT(ack_for_ht, link_rsp_valid_i[link] |-> (link_rsp_msg_i[link].opcode == OP_ACK))
  end
  `ACB_ASSERT(hn_req_held, die_req_valid_o && !die_req_ready_i |=> die_req_valid_o)
  `ACB_ASSERT(hn_ack_held, die_rsp_valid_o && !die_rsp_ready_i |=> die_rsp_valid_o)
  `ACB_ASSERT(sf_req_held, sf_req_valid_o && !sf_req_ready_i |=> sf_req_valid_o)
`endif

endmodule
