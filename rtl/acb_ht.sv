module acb_ht
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_DEPTH = DEF_HT_DEPTH,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    parameter int unsigned SEQ_ID_W = 8,
    parameter int unsigned LINE_W = 8,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned ENTRIES = HT_DEPTH / NUM_SLICES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned BANKS = 3
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic       [SOCKET_W-1:0] socket_id_i,
    input acb_quota_t [      NP-1:0] ht_quota_i,
    input logic       [      NP-1:0][QOS_WEIGHT_W-1:0] weight_i,
    input logic       [      NP-1:0]                   fence_i,
    input logic       [      NP-1:0]                   fence_hold_i,
    input logic       [WAIT_CLASSES-1:0]               step_i,
    input logic       [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps_i,

    // expired waits on a peer or the home node
    output logic                   expire_valid_o,
    output logic [         NP-1:0] expire_peers_o,
    output logic [LINE_ADDR_W-1:0] expire_addr_o,
    output logic [      TXN_W-1:0] expire_txn_o,

    // peer requests
    input  logic     [NP-1:0] link_req_valid_i,
    input  acb_msg_t [NP-1:0] link_req_msg_i,
    output logic     [NP-1:0] link_req_ready_o,

    // responses addressed to UNIT_HT: acks from the links, home-node answers from the lanes
    input logic     [NP-1:0] link_rsp_valid_i,
    input acb_msg_t [NP-1:0] link_rsp_msg_i,
    // an ACK that names no entry waiting for it, a cycle later, and the entries that take write data
    output logic    [NP-1:0] link_idle_o,
    output logic    [ENTRIES-1:0][NP-1:0] write_wait_o,
    input logic     [NP-1:0] die_rsp_valid_i,
    input acb_msg_t [NP-1:0] die_rsp_msg_i,

    // line buffer
    input  logic [BANKS-1:0]              written_valid_i,
    input  logic [BANKS-1:0][ LINE_W-1:0] written_line_i,
    input  logic [BANKS-1:0]              written_beat_i,
    output logic [     NP:0]              lb_read_valid_o,
    input  logic [     NP:0]              lb_read_ready_i,
    output logic [     NP:0][ LINE_W-1:0] lb_read_line_o,
    output logic [     NP:0][AGENT_W-1:0] lb_read_agent_o,
    output logic [     NP:0][  TXN_W-1:0] lb_read_txn_o,
    output logic [     NP:0]              lb_read_poison_o,
    output logic [     NP:0]              lb_read_keep_mask_o,
    // GRANT tags of the reads whose beats leave to the requesters
    output acb_grant_tag_t [NP:0]         lb_read_grant_tag_o,

    // to the requesters
    output logic     [NP-1:0] link_rsp_valid_o,
    output acb_msg_t [NP-1:0] link_rsp_msg_o,
    input  logic     [NP-1:0] link_rsp_ready_i,

    // to the home node
    output logic     die_req_valid_o,
    output acb_msg_t die_req_msg_o,
    input  logic     die_req_ready_i,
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
    output logic [    ENTRIES-1:0]                  entry_wb_o,
    output logic [    ENTRIES-1:0]                  entry_wb_data_o,
    output logic [    ENTRIES-1:0][     PEER_W-1:0] entry_peer_o,
    input  logic [    ENTRIES-1:0]                  entry_pin_i,
    input  logic [    ENTRIES-1:0]                  snoop_held_i,
    output logic [    ENTRIES-1:0]                  entry_writeback_o,
    output logic [    ENTRIES-1:0]                  entry_rmw_o,
    output logic                                    alloc_valid_o,
    output logic [    INDEX_W-1:0]                  alloc_index_o,
    output logic [LINE_ADDR_W-1:0]                  alloc_addr_o,
    output logic                                    free_valid_o,
    output logic [    INDEX_W-1:0]                  free_index_o
);

  `include "acb_assert.svh"

  typedef enum logic [4:0] {
    HT_IDLE,
    HT_LOOKUP,
    HT_PARKED,
    HT_WRGO,
    HT_DATA_WAIT,
    HT_HN_REQ,
    HT_HN_WAIT,
    HT_HN_DATA,
    HT_HN_COMP,
    HT_SF_REQ,
    HT_SF_WAIT,
    HT_SNOOP,
    HT_GATHER,
    HT_REPLY,
    HT_ACK_WAIT,
    HT_WB_HOLD,
    HT_WB_READ,
    HT_WB_READ_WAIT,
    HT_REC_REQ,
    HT_REC_WAIT,
    HT_RELEASE,
    HT_HOLD
  } ht_state_e;


  function automatic logic is_cacheable_read(acb_opcode_e opcode);
    return (opcode == OP_RD_SHARED) || (opcode == OP_RD_UNIQUE) || (opcode == OP_CLEAN_UNIQUE);
  endfunction

  function automatic ht_state_e first_step(acb_opcode_e opcode);
    case (opcode)
      OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE, OP_RD_DEVICE: return HT_HN_REQ;
      OP_WR_DEVICE, OP_WB_DIRTY: return HT_WRGO;
      OP_WB_CLEAN: return HT_SF_REQ;
      default: return HT_REPLY;
    endcase
  endfunction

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
  logic        [ENTRIES-1:0]                  lost_q;
  logic        [ENTRIES-1:0]                  granted_q;
  logic        [ENTRIES-1:0]                  ack_owed_q;
  logic        [ENTRIES-1:0]                  late_q;
  logic        [ENTRIES-1:0]                  late_reply_q;
  logic        [ENTRIES-1:0]                  late_round_q;
  logic        [ENTRIES-1:0][            1:0] beats_q;
  logic        [ENTRIES-1:0]                  hit_q;
  acb_sf_rec_t [ENTRIES-1:0]                  rec_q;
  logic        [ENTRIES-1:0][         NP-1:0] held_by_q;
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
  logic        [ENTRIES-1:0]              want_ack;
  logic        [ENTRIES-1:0]              want_hn_data;
  logic        [ENTRIES-1:0]              want_sf;
  logic        [ENTRIES-1:0]              want_job;
  logic        [ENTRIES-1:0]              want_release;
  logic        [     NP-1:0][ENTRIES-1:0] want_hn_req;
  logic        [     NP-1:0]              within_floor;
  logic        [     NP-1:0][ENTRIES-1:0] want_reply;
  logic                                   pick_sf_valid;
  logic        [INDEX_W-1:0]              pick_sf;
  logic        [ENTRIES-1:0]              pick_sf_onehot;
  logic                                   pick_job_valid;
  logic        [INDEX_W-1:0]              pick_job;
  logic        [ENTRIES-1:0]              pick_job_onehot;
  logic                                   pick_release_valid;
  logic        [INDEX_W-1:0]              pick_release;
  logic        [ENTRIES-1:0]              pick_release_onehot;
  logic                                   take_sf;
  logic                                   take_job;
  logic                                   take_release;
  logic        [ENTRIES-1:0]              hn_req_take;
  logic        [ENTRIES-1:0]              ack_take;
  logic        [ENTRIES-1:0]              hn_data_take;
  logic        [     NP-1:0][ENTRIES-1:0] reply_take;
  acb_state_e  [     NP-1:0]              reply_state;
  logic        [ENTRIES-1:0]              want_ord;
  logic                                   pick_ord_valid;
  logic        [INDEX_W-1:0]              pick_ord;
  logic        [ENTRIES-1:0]              pick_ord_onehot;
  logic        [ENTRIES-1:0]              ord_go;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      want_ack[entry] = ack_owed_q[entry];
      want_hn_data[entry] = (state_q[entry] == HT_HN_DATA);
      want_sf[entry] = (state_q[entry] == HT_SF_REQ) || (state_q[entry] == HT_WB_READ)
          || (state_q[entry] == HT_REC_REQ);
      want_job[entry] = (state_q[entry] == HT_SNOOP);
      want_release[entry] = ((state_q[entry] == HT_RELEASE) && !ack_owed_q[entry]
          && !entry_pin_i[entry] && !late_reply_q[entry])
          || (late_round_q[entry] && !late_reply_q[entry]);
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

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      want_ord[entry] = (state_q[entry] == HT_HN_REQ) && ordered_q[entry];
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
      .onehot_o(pick_sf_onehot)
  );

  acb_rr_pick #(
      .N(ENTRIES)
  ) u_job_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_job),
      .take_i  (take_job),
      .valid_o (pick_job_valid),
      .index_o (pick_job),
      .onehot_o(pick_job_onehot)
  );

  // One ordered write at a time is shown to the commit buffer. The pick moves on while the
  // shown write is not in turn, and stays until it goes once it is.
  acb_rr_pick #(
      .N(ENTRIES)
  ) u_ord_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_ord),
      .take_i  (pick_ord_valid && (!ord_check_turn_i || ord_issue_o)),
      .valid_o (pick_ord_valid),
      .index_o (pick_ord),
      .onehot_o(pick_ord_onehot)
  );

  assign ord_check_valid_o = pick_ord_valid;
  assign ord_check_peer_o  = peer_q[pick_ord];
  assign ord_check_src_o   = ord_src_q[pick_ord];
  assign ord_check_seq_o   = ord_seq_q[pick_ord];
  assign ord_go            = pick_ord_onehot & {ENTRIES{pick_ord_valid && ord_check_turn_i}};
  assign ord_issue_o       = pick_ord_valid && ((hn_req_take & pick_ord_onehot) != '0);

  acb_rr_pick #(
      .N(ENTRIES)
  ) u_release_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_release),
      .take_i  (take_release),
      .valid_o (pick_release_valid),
      .index_o (pick_release),
      .onehot_o(pick_release_onehot)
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

  always_comb begin
    acb_sf_rec_t    old_rec;
    logic [NP-1:0]  requester;
    logic [NP-1:0]  present;
    logic [NP-1:0]  dropped;
    old_rec   = rec_q[pick_sf];
    requester = peer_bit(peer_q[pick_sf]);
    present   = old_rec.present[NP-1:0];
    dropped   = fence_i & ~fence_hold_i;
    sf_rec    = old_rec;
    sf_op     = SF_OP_UPDATE;
    if (state_q[pick_sf] == HT_SF_REQ) begin
      sf_op = is_cacheable_read(opcode_q[pick_sf]) ? SF_OP_ALLOC : SF_OP_LOOKUP;
    end else if (state_q[pick_sf] == HT_WB_READ) begin
      sf_op = SF_OP_LOOKUP;
    end else begin
      case (opcode_q[pick_sf])
        // a fenced owner stays in the record until a transaction takes its answer as poison
        OP_RD_SHARED: begin
          if (owned_q[pick_sf]) begin
            sf_rec.owner_valid = 1'b1;
          end else if ((grant_state_q[pick_sf] == ST_E) || (grant_state_q[pick_sf] == ST_O)
                       || (grant_state_q[pick_sf] == ST_M)) begin
            sf_rec.owner_valid = 1'b1;
            sf_rec.owner       = peer_q[pick_sf];
          end else begin
            sf_rec.owner_valid = 1'b0;
          end
          if (sf_rec.owner_valid) begin
            dropped = dropped & ~peer_bit(sf_rec.owner);
          end
          sf_rec.present = present_vector(((present & ~gone_q[pick_sf]) | requester) & ~dropped);
          sf_rec.bridge_state = (dirty_q[pick_sf] && (hn_state_q[pick_sf] == ST_E))
                                ? ST_M : hn_state_q[pick_sf];
        end
        OP_RD_UNIQUE, OP_CLEAN_UNIQUE: begin
          sf_rec.present = present_vector(requester);
          sf_rec.owner_valid = 1'b1;
          sf_rec.owner = peer_q[pick_sf];
          sf_rec.bridge_state = (dirty_q[pick_sf] && (hn_state_q[pick_sf] == ST_E))
                                ? ST_M : hn_state_q[pick_sf];
        end
        default: begin
          if (old_rec.owner_valid) begin
            dropped = dropped & ~peer_bit(old_rec.owner);
          end
          sf_rec.present = present_vector(present & ~requester & ~dropped);
          if (old_rec.owner_valid && (old_rec.owner == peer_q[pick_sf])) begin
            sf_rec.owner_valid = 1'b0;
            if (wb_send_q[pick_sf]) begin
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
      sf_addr_q  <= addr_q[pick_sf];
      sf_rec_q   <= sf_rec;
      sf_index_q <= pick_sf;
    end
  end

  assign sf_req_valid_o      = sf_valid_q;
  assign sf_req_op_o         = sf_op_q;
  assign sf_req_addr_o       = sf_addr_q;
  assign sf_req_rec_o        = sf_rec_q;
  assign sf_req_index_o      = sf_index_q;

  // snoop jobs are always taken by the gather slot of the same index
  always_comb begin
    logic [    NP-1:0] peers;
    logic              shared;
    logic              owner_valid;
    logic [PEER_W-1:0] owner;
    peers       = '0;
    shared      = 1'b0;
    owner_valid = 1'b0;
    owner       = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      peers       = peers | (snoop_peers_q[entry] & {NP{pick_job_onehot[entry]}});
      shared      = shared | (pick_job_onehot[entry] && (opcode_q[entry] == OP_RD_SHARED));
      owner_valid = owner_valid | (pick_job_onehot[entry] && rec_q[entry].owner_valid);
      owner       = owner | (rec_q[entry].owner & {PEER_W{pick_job_onehot[entry]}});
    end
    job_peers_o       = peers;
    job_opcode_o      = shared ? OP_SNP_SHARED : OP_SNP_UNIQUE;
    job_owner_valid_o = owner_valid;
    job_owner_o       = owner;
  end

  assign take_job    = pick_job_valid;
  assign job_valid_o = pick_job_valid;
  assign job_index_o = pick_job;

  // release and free, after any pending engine release
  logic [PEER_W-1:0] release_peer;
  logic              release_round;
  logic              release_free;
  logic              take_free;

  // An entry whose HN wait timed out ends its round first and is freed once the HN has answered.
  always_comb begin
    release_peer  = '0;
    release_round = 1'b0;
    release_free  = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      release_peer = release_peer | (peer_q[entry] & {PEER_W{pick_release_onehot[entry]}});
      release_round = release_round
                      || (pick_release_onehot[entry] && (!late_q[entry] || late_round_q[entry]));
      release_free = release_free
                     || (pick_release_onehot[entry] && (state_q[entry] == HT_RELEASE));
    end
  end

  assign take_release        = pick_release_valid && seq_release_ready_i;
  assign take_free           = take_release && release_free;
  assign seq_release_valid_o = take_release && release_round;
  assign seq_release_id_o    = seq_id(pick_release);
  assign free_valid_o        = take_free;
  assign free_index_o        = pick_release;

  // allocation
  logic     [ENTRIES-1:0] idle;
  logic                   alloc;
  logic     [INDEX_W-1:0] free_index;
  logic     [ PEER_W-1:0] alloc_link;
  // verilator lint_off UNUSEDSIGNAL
  // only the fields an entry keeps are read
  acb_msg_t               alloc_msg;
  // verilator lint_on UNUSEDSIGNAL
  logic     [INDEX_W-1:0] lookup_index;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_idle
    assign idle[entry] = (state_q[entry] == HT_IDLE);
  end

  acb_ht_alloc #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .ENTRIES    (ENTRIES)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ht_quota_i      (ht_quota_i),
      .weight_i        (weight_i),
      .link_req_valid_i(link_req_valid_i),
      .link_req_msg_i  (link_req_msg_i),
      .link_req_ready_o(link_req_ready_o),
      .idle_i          (idle),
      .free_valid_i    (take_free),
      .free_peer_i     (release_peer),
      .alloc_o         (alloc),
      .alloc_index_o   (free_index),
      .alloc_peer_o    (alloc_link),
      .alloc_msg_o     (alloc_msg),
      .within_floor_o  (within_floor),
      .lookup_valid_o  (seq_lookup_valid_o),
      .lookup_index_o  (lookup_index),
      .lookup_addr_o   (seq_lookup_addr_o)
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
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .socket_id_i     (socket_id_i),
      .want_i          (want_reply),
      .wr_go_i         (reply_wr_go),
      .error_i         (error_q),
      .opcode_i        (opcode_q),
      .hn_state_i      (hn_state_q),
      .dirty_i         (dirty_q),
      .owned_i         (owned_q),
      .rec_i           (rec_q),
      .peer_i          (peer_q),
      .gone_i          (reply_gone),
      .poison_i        (poison_q),
      .hit_i           (hit_q),
      .req_socket_i    (req_socket_q),
      .req_agent_i     (req_agent_q),
      .req_txn_i       (req_txn_q),
      .addr_i          (addr_q),
      .take_o          (reply_take),
      .state_o         (reply_state),
      .link_rsp_valid_o(link_rsp_valid_o),
      .link_rsp_msg_o  (link_rsp_msg_o),
      .link_rsp_ready_i(link_rsp_ready_i),
      .lb_read_valid_o (lb_read_valid_o[NP-1:0]),
      .lb_read_ready_i (lb_read_ready_i[NP-1:0]),
      .lb_read_line_o  (lb_read_line_o[NP-1:0]),
      .lb_read_agent_o (lb_read_agent_o[NP-1:0]),
      .lb_read_txn_o   (lb_read_txn_o[NP-1:0]),
      .lb_read_poison_o(lb_read_poison_o[NP-1:0]),
      .lb_read_grant_tag_o(lb_read_grant_tag_o[NP-1:0])
  );

  assign lb_read_keep_mask_o[NP-1:0] = '0;

  // beats are seen a cycle after they are written
  logic [BANKS-1:0]             written_valid_q;
  logic [BANKS-1:0][LINE_W-1:0] written_line_q;
  logic [BANKS-1:0]             written_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= '0;
      written_line_q  <= '0;
      written_beat_q  <= '0;
    end else begin
      written_valid_q <= written_valid_i;
      written_line_q  <= written_line_i;
      written_beat_q  <= written_beat_i;
    end
  end

  // inbound event decode
  logic [ENTRIES-1:0] seq_result_hit;
  logic [ENTRIES-1:0] seq_wake_hit;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      seq_result_hit[entry] = seq_result_valid_i && (seq_result_id_i == SEQ_ID_W'(entry));
      seq_wake_hit[entry]   = seq_wake_valid_i && (seq_wake_id_i == SEQ_ID_W'(entry));
    end
  end

  // waits on one party, timed by containment
  logic [ENTRIES-1:0]                            timer_wait;
  logic [ENTRIES-1:0][$clog2(WAIT_CLASSES)-1:0]  timer_class;
  logic [ENTRIES-1:0]                            timer_restart;
  logic [ENTRIES-1:0][NP-1:0]                    timer_peers;
  logic [ENTRIES-1:0]                            timer_expire;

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

  // acks and write data a peer may send
  logic [NP-1:0][ENTRIES-1:0] ack_wait;
  logic [NP-1:0]              ack_ok;
  logic [NP-1:0]              link_idle_q;

  always_comb begin
    for (int unsigned link = 0; link < NP; link++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        ack_wait[link][entry] = (state_q[entry] == HT_ACK_WAIT) && (peer_q[entry] == PEER_W'(link));
        write_wait_o[entry][link] = (state_q[entry] == HT_DATA_WAIT)
                                    && (peer_q[entry] == PEER_W'(link));
      end
      ack_ok[link] = (32'(link_rsp_msg_i[link].txn[TXN_INDEX_W-1:0]) < ENTRIES)
                     && ack_wait[link][INDEX_W'(link_rsp_msg_i[link].txn[TXN_INDEX_W-1:0])];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_idle_q <= '0;
    end else begin
      link_idle_q <= link_rsp_valid_i & ~ack_ok;
    end
  end

  assign link_idle_o = link_idle_q;

  // per-entry state
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    localparam logic [INDEX_W-1:0] ME = INDEX_W'(entry);

    logic               hn_event;
    // verilator lint_off UNUSEDSIGNAL
    // only the fields an entry keeps are read
    acb_msg_t           hn_msg;
    // verilator lint_on UNUSEDSIGNAL
    logic               ack_event;
    logic      [   1:0] written;
    logic               sf_event;
    logic               take_me_reply;
    acb_state_e         reply_state_me;
    logic               alloc_me;
    logic      [NP-1:0] snoop_peers;
    ht_state_e          state_d;
    logic               hn_wait;
    logic               hn_expire;
    logic               peer_fenced;

    always_comb begin
      hn_event  = 1'b0;
      hn_msg    = die_rsp_msg_i[0];
      ack_event = 1'b0;
      for (int unsigned lane = 0; lane < NP; lane++) begin
        if (die_rsp_valid_i[lane]
            && (die_rsp_msg_i[lane].txn[TXN_INDEX_W-1:0] == TXN_INDEX_W'(entry))) begin
          hn_event = 1'b1;
          hn_msg   = die_rsp_msg_i[lane];
        end
        if (link_rsp_valid_i[lane] && ack_ok[lane] && (link_rsp_msg_i[lane].opcode == OP_ACK)
            && (link_rsp_msg_i[lane].txn[TXN_INDEX_W-1:0] == TXN_INDEX_W'(entry))) begin
          ack_event = 1'b1;
        end
      end
      written = beats_q[entry];
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (written_valid_q[bank] && (written_line_q[bank] == LINE_W'(entry))) begin
          written[written_beat_q[bank]] = 1'b1;
        end
      end
      sf_event = sf_rsp_valid_i && (sf_rsp_index_i == ME);
      take_me_reply = 1'b0;
      reply_state_me = ST_I;
      for (int unsigned link = 0; link < NP; link++) begin
        if (reply_take[link][entry]) begin
          take_me_reply = 1'b1;
        end
        if (peer_q[entry] == PEER_W'(link)) begin
          reply_state_me = reply_state[link];
        end
      end
      alloc_me = alloc && (free_index == ME);

      if (opcode_q[entry] == OP_RD_SHARED) begin
        snoop_peers = (sf_rsp_rec_i.owner_valid && (sf_rsp_rec_i.owner != peer_q[entry])
                       && sf_rsp_hit_i) ? peer_bit(sf_rsp_rec_i.owner) : '0;
      end else begin
        snoop_peers = sf_rsp_hit_i ? (sf_rsp_rec_i.present[NP-1:0] & ~peer_bit(peer_q[entry])) : '0;
      end
    end

    assign hn_wait     = (state_q[entry] == HT_HN_WAIT) || (state_q[entry] == HT_HN_COMP);
    assign hn_expire   = timer_expire[entry] && hn_wait && !late_q[entry];
    assign peer_fenced = (fence_i & peer_bit(peer_q[entry])) != '0;

    // next step
    always_comb begin
      state_d = state_q[entry];
      case (state_q[entry])
        HT_IDLE: begin
          if (alloc_me) begin
            state_d = HT_LOOKUP;
          end
        end
        HT_LOOKUP: begin
          if (seq_result_hit[entry]) begin
            state_d = seq_result_owner_i ? first_step(opcode_q[entry]) : HT_PARKED;
          end
        end
        HT_PARKED: begin
          if (seq_wake_hit[entry]) begin
            state_d = first_step(opcode_q[entry]);
          end
        end
        HT_WRGO: begin
          if (take_me_reply) begin
            state_d = HT_DATA_WAIT;
          end
        end
        HT_DATA_WAIT: begin
          if (written == 2'b11) begin
            state_d = (opcode_q[entry] == OP_WR_DEVICE) ? HT_HN_REQ : HT_SF_REQ;
          end else if (peer_fenced) begin
            state_d = HT_REPLY;
          end
        end
        // A fenced peer's ordered write that has not gone ends like a lost write, because the
        // earlier writes of its source may never come to advance its number.
        HT_HN_REQ: begin
          if (hn_req_take[entry]) begin
            state_d = HT_HN_WAIT;
          end else if (ordered_q[entry] && peer_fenced) begin
            state_d = HT_REPLY;
          end
        end
        HT_HN_WAIT: begin
          if (hn_event && (hn_msg.opcode == OP_WR_GO)) begin
            state_d = HT_HN_DATA;
          end else if (hn_event && (hn_msg.opcode == OP_COMP)) begin
            state_d = late_q[entry] ? HT_RELEASE : HT_REPLY;
          end else if (granted_q[entry] && (written == 2'b11)) begin
            state_d = late_q[entry] ? HT_RELEASE
                : is_cacheable_read(opcode_q[entry]) ? HT_SF_REQ : HT_REPLY;
          end
        end
        HT_HN_DATA: begin
          if (hn_data_take[entry]) begin
            state_d = HT_HN_COMP;
          end
        end
        HT_HN_COMP: begin
          if (hn_event && (hn_msg.opcode == OP_COMP)) begin
            state_d = late_q[entry] ? HT_RELEASE
                : (opcode_q[entry] == OP_WB_DIRTY) ? HT_WB_HOLD : HT_REPLY;
          end
        end
        HT_SF_REQ: begin
          if (take_sf && pick_sf_onehot[entry]) begin
            state_d = HT_SF_WAIT;
          end
        end
        HT_SF_WAIT: begin
          if (sf_event && sf_rsp_retry_i) begin
            state_d = HT_SF_REQ;
          end else if (sf_event && sf_rsp_hit_i && (opcode_q[entry] != OP_WB_DIRTY)
                       && ((sf_rsp_rec_i.present[NP-1:0] & fence_hold_i) != '0)) begin
            state_d = HT_HOLD;
          end else if (sf_event && is_cacheable_read(opcode_q[entry])) begin
            state_d = (snoop_peers != '0) ? HT_SNOOP : HT_REPLY;
          end else if (sf_event && (opcode_q[entry] == OP_WB_DIRTY) && sf_rsp_hit_i
                       && sf_rsp_rec_i.owner_valid && (sf_rsp_rec_i.owner == peer_q[entry])) begin
            state_d = HT_HN_REQ;
          end else if (sf_event) begin
            state_d = sf_rsp_hit_i ? HT_WB_HOLD : HT_REPLY;
          end
        end
        // Only the peers held at the lookup keep the entry here. A peer fenced during the hold
        // would otherwise prolong it past the requester's remote-home limit.
        HT_HOLD: begin
          if ((held_by_q[entry] & fence_hold_i) == '0) begin
            if (is_cacheable_read(opcode_q[entry])) begin
              state_d = (snoop_peers_q[entry] != '0) ? HT_SNOOP : HT_REPLY;
            end else begin
              state_d = HT_WB_HOLD;
            end
          end
        end
        HT_SNOOP: begin
          if (take_job && pick_job_onehot[entry]) begin
            state_d = HT_GATHER;
          end
        end
        HT_GATHER: begin
          if (gather_done_i[entry]) begin
            state_d = HT_REPLY;
          end
        end
        HT_REPLY: begin
          if (take_me_reply) begin
            state_d = (is_cacheable_read(opcode_q[entry]) && !error_q[entry]) ? HT_ACK_WAIT :
                HT_RELEASE;
          end
        end
        HT_ACK_WAIT: begin
          if (ack_event || peer_fenced) begin
            state_d = HT_REC_REQ;
          end
        end
        // A home-node snoop may have rewritten the record since the first read, so a writeback
        // reads it again once no snoop of the line is running and updates that copy.
        HT_WB_HOLD: begin
          if (!entry_pin_i[entry]) begin
            state_d = HT_WB_READ;
          end
        end
        HT_WB_READ: begin
          if (take_sf && pick_sf_onehot[entry]) begin
            state_d = HT_WB_READ_WAIT;
          end
        end
        HT_WB_READ_WAIT: begin
          if (sf_event && sf_rsp_retry_i) begin
            state_d = HT_WB_READ;
          end else if (sf_event) begin
            state_d = sf_rsp_hit_i ? HT_REC_REQ : HT_REPLY;
          end
        end
        HT_REC_REQ: begin
          if (take_sf && pick_sf_onehot[entry]) begin
            state_d = HT_REC_WAIT;
          end
        end
        HT_REC_WAIT: begin
          if (sf_event && sf_rsp_retry_i) begin
            state_d = HT_REC_REQ;
          end else if (sf_event) begin
            state_d = is_cacheable_read(opcode_q[entry]) ? HT_RELEASE : HT_REPLY;
          end
        end
        HT_RELEASE: begin
          if (take_release && pick_release_onehot[entry]) begin
            state_d = HT_IDLE;
          end
        end
        default: begin
          state_d = HT_IDLE;
        end
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[entry]      <= HT_IDLE;
        granted_q[entry]    <= 1'b0;
        ack_owed_q[entry]   <= 1'b0;
        late_q[entry]       <= 1'b0;
        late_reply_q[entry] <= 1'b0;
        late_round_q[entry] <= 1'b0;
        beats_q[entry]      <= '0;
      end else begin
        state_q[entry] <= state_d;
        beats_q[entry] <= written;
        if (alloc_me) begin
          granted_q[entry] <= 1'b0;
          late_q[entry]    <= 1'b0;
        end

        // timed-out HN wait: error COMP to the peer, then the end of the round
        if (hn_expire) begin
          late_q[entry]       <= 1'b1;
          late_reply_q[entry] <= 1'b1;
          late_round_q[entry] <= 1'b1;
        end
        if (late_reply_q[entry] && take_me_reply) begin
          late_reply_q[entry] <= 1'b0;
        end
        if (late_round_q[entry] && take_release && pick_release_onehot[entry]) begin
          late_round_q[entry] <= 1'b0;
        end
        if ((state_q[entry] == HT_HN_WAIT) && hn_event && (hn_msg.opcode == OP_GRANT)) begin
          granted_q[entry]  <= 1'b1;
          ack_owed_q[entry] <= is_cacheable_read(opcode_q[entry]);
        end
        if (ack_take[entry]) begin
          ack_owed_q[entry] <= 1'b0;
        end
        if ((hn_req_take[entry]) || (take_me_reply && (state_q[entry] == HT_WRGO))) begin
          beats_q[entry] <= '0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_me) begin
        opcode_q[entry]      <= alloc_msg.opcode;
        addr_q[entry]        <= alloc_msg.addr;
        peer_q[entry]        <= alloc_link;
        req_socket_q[entry]  <= alloc_msg.src_socket;
        req_agent_q[entry]   <= alloc_msg.agent;
        req_txn_q[entry]     <= alloc_msg.txn;
        error_q[entry]       <= (first_step(alloc_msg.opcode) == HT_REPLY);
        lost_q[entry]        <= 1'b0;
        hit_q[entry]         <= 1'b0;
        rec_q[entry]         <= '0;
        wb_send_q[entry]     <= 1'b0;
        dirty_q[entry]       <= 1'b0;
        owned_q[entry]       <= 1'b0;
        gone_q[entry]        <= '0;
        poison_q[entry]      <= 1'b0;
        snoop_peers_q[entry] <= '0;
        hn_state_q[entry]    <= ST_I;
        ordered_q[entry]     <= alloc_msg.ordered && (alloc_msg.opcode == OP_WR_DEVICE);
        ord_src_q[entry]     <= alloc_msg.ord_src;
        ord_seq_q[entry]     <= alloc_msg.ord_seq;
      end
      if (hn_event) begin
        hn_txn_q[entry]   <= hn_msg.rtxn;
        hn_agent_q[entry] <= hn_msg.agent;
        hn_state_q[entry] <= hn_msg.state;
        if (hn_msg.resp == RESP_ERR) begin
          error_q[entry] <= 1'b1;
        end
        if ((hn_msg.opcode == OP_COMP) && (state_q[entry] == HT_HN_WAIT)) begin
          error_q[entry] <= 1'b1;
        end
      end
      if (hn_expire) begin
        error_q[entry] <= 1'b1;
      end
      // write ended by a fence
      if (((state_q[entry] == HT_DATA_WAIT) || (state_q[entry] == HT_HN_REQ))
          && (state_d == HT_REPLY)) begin
        error_q[entry] <= 1'b1;
        lost_q[entry]  <= 1'b1;
      end
      if (sf_event && (state_q[entry] == HT_SF_WAIT) && !sf_rsp_retry_i) begin
        hit_q[entry]         <= sf_rsp_hit_i;
        rec_q[entry]         <= sf_rsp_hit_i ? sf_rsp_rec_i : '0;
        held_by_q[entry]     <= sf_rsp_hit_i ? (sf_rsp_rec_i.present[NP-1:0] & fence_hold_i) : '0;
        snoop_peers_q[entry] <= snoop_peers;
        wb_send_q[entry]     <= (opcode_q[entry] == OP_WB_DIRTY) && sf_rsp_hit_i
                                && sf_rsp_rec_i.owner_valid && (sf_rsp_rec_i.owner == peer_q[entry]);
      end
      if (sf_event && (state_q[entry] == HT_WB_READ_WAIT) && !sf_rsp_retry_i && sf_rsp_hit_i) begin
        rec_q[entry] <= sf_rsp_rec_i;
      end
      if ((state_q[entry] == HT_GATHER) && gather_done_i[entry]) begin
        dirty_q[entry] <= gather_dirty_i[entry];
        owned_q[entry] <= gather_owned_i[entry];
        gone_q[entry]  <= gather_gone_i[entry];
        poison_q[entry] <= gather_poison_i[entry];
      end
      if (take_me_reply && (state_q[entry] == HT_REPLY)) begin
        grant_state_q[entry] <= reply_state_me;
      end
    end

    // a peer's ACK or write data, or the home node's answer
    logic peer_wait;

    assign peer_wait = ((state_q[entry] == HT_ACK_WAIT) || (state_q[entry] == HT_DATA_WAIT))
                       && !peer_fenced;
    // The HN may have ordered this request behind a held on-die snoop, so the HN wait is not
    // timed until that snoop goes on and is then timed afresh.
    assign timer_wait[entry] = peer_wait || (hn_wait && !late_q[entry] && !snoop_held_i[entry]);
    assign timer_class[entry] = peer_wait ? $clog2(WAIT_CLASSES)'(WAIT_SNOOP)
                                          : $clog2(WAIT_CLASSES)'(WAIT_HN);
    assign timer_restart[entry] = (state_d != state_q[entry]);
    assign timer_peers[entry] = peer_wait ? peer_bit(peer_q[entry]) : '0;

    // status for home-node snoops
    assign entry_addr_o[entry] = addr_q[entry];
    assign entry_peer_o[entry] = peer_q[entry];
    assign entry_hold_o[entry] = (state_q[entry] != HT_IDLE) && ((is_cacheable_read(
        opcode_q[entry]
    ) && granted_q[entry]) || ((opcode_q[entry] == OP_WB_CLEAN) && (state_q[entry] != HT_LOOKUP) &&
                               (state_q[entry] != HT_PARKED)));
    assign entry_writeback_o[entry] = (state_q[entry] != HT_IDLE)
        && ((opcode_q[entry] == OP_WB_DIRTY) || (opcode_q[entry] == OP_WB_CLEAN));
    assign entry_rmw_o[entry] = entry_writeback_o[entry]
        && ((state_q[entry] == HT_WB_HOLD) || (state_q[entry] == HT_WB_READ)
            || (state_q[entry] == HT_WB_READ_WAIT) || (state_q[entry] == HT_REC_REQ)
            || (state_q[entry] == HT_REC_WAIT) || (state_q[entry] == HT_REPLY)
            || (state_q[entry] == HT_RELEASE));
    assign entry_wb_o[entry] = (opcode_q[entry] == OP_WB_DIRTY) && (state_q[entry] != HT_IDLE)
                               && (state_q[entry] != HT_LOOKUP) && (state_q[entry] != HT_PARKED)
                               && !lost_q[entry];
    assign entry_wb_data_o[entry] = entry_wb_o[entry] && (state_q[entry] != HT_WRGO)
                                    && (state_q[entry] != HT_DATA_WAIT);

`ifndef SYNTHESIS
    `ACB_ASSERT(hn_event_expected,
                hn_event |-> ((state_q[entry] == HT_HN_WAIT) || (state_q[entry] == HT_HN_COMP)))
    `ACB_ASSERT(ack_expected, ack_event |-> (state_q[entry] == HT_ACK_WAIT))
    `ACB_ASSERT(sf_rsp_expected,
                sf_event |-> ((state_q[entry] == HT_SF_WAIT) || (state_q[entry] == HT_WB_READ_WAIT)
                              || (state_q[entry] == HT_REC_WAIT)))
    `ACB_ASSERT(gather_expected, gather_done_i[entry] |-> (state_q[entry] == HT_GATHER))
    `ACB_ASSERT(hold_for_fenced,
                (state_q[entry] == HT_HOLD) |-> ((rec_q[entry].present[NP-1:0] & fence_i) != '0))
    `ACB_ASSERT(held_by_present,
                (state_q[entry] == HT_HOLD) |-> ((held_by_q[entry] & ~rec_q[entry].present[NP-1:0]) == '0))
    `ACB_ASSERT(fenced_order_ends,
                ((state_q[entry] == HT_HN_REQ) && ordered_q[entry] && peer_fenced)
                |=> (state_q[entry] != HT_HN_REQ))
    `ACB_ASSERT(no_beat_for_idle_entry,
                (written != beats_q[entry])
                |-> ((state_q[entry] == HT_HN_WAIT) || (state_q[entry] == HT_DATA_WAIT)
                     || (state_q[entry] == HT_GATHER) || (state_q[entry] == HT_SNOOP)))
`endif
  end

`ifndef SYNTHESIS
  for (genvar link = 0; link < NP; link++) begin : g_check_link
    `ACB_ASSERT(req_held,
                link_req_valid_i[link] && !link_req_ready_o[link] |=> link_req_valid_i[link])
    `ACB_ASSERT(reply_held,
                link_rsp_valid_o[link] && !link_rsp_ready_i[link]
                |=> link_rsp_valid_o[link] && $stable(
                    link_rsp_msg_o[link]
                ))
    `ACB_ASSERT(ack_for_ht, link_rsp_valid_i[link] |-> (link_rsp_msg_i[link].opcode == OP_ACK))
  end
  `ACB_ASSERT(hn_req_held, die_req_valid_o && !die_req_ready_i |=> die_req_valid_o)
  `ACB_ASSERT(ord_pick_wanted, pick_ord_valid |-> want_ord[pick_ord])
  `ACB_ASSERT(ord_issue_in_turn, (hn_req_take & want_ord & ~ord_go) == '0)
  `ACB_ASSERT(hn_ack_held, die_rsp_valid_o && !die_rsp_ready_i |=> die_rsp_valid_o)
  `ACB_ASSERT(sf_req_held, sf_req_valid_o && !sf_req_ready_i |=> sf_req_valid_o)
  `ACB_ASSERT(result_for_lookup,
              seq_result_valid_i |-> (state_q[seq_result_id_i[INDEX_W-1:0]] == HT_LOOKUP))
  `ACB_ASSERT(wake_for_parked,
              seq_wake_valid_i |-> (state_q[seq_wake_id_i[INDEX_W-1:0]] == HT_PARKED))
`endif

endmodule
