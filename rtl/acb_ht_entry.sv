module acb_ht_entry
  import acb_pkg::*;
  import acb_ht_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned ENTRIES = 24,
    parameter int unsigned SEQ_ID_W = 8,
    parameter int unsigned LINE_W = 8,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned BANKS = 3
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic [NP-1:0] fence_i,
    input logic [NP-1:0] fence_hold_i,

    // allocation
    input logic                   alloc_i,
    input logic     [INDEX_W-1:0] alloc_index_i,
    input logic     [ PEER_W-1:0] alloc_peer_i,
    // only the fields an entry keeps are read
    // verilator lint_off UNUSEDSIGNAL
    input acb_msg_t               alloc_msg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [     NP-1:0] alloc_hold_set_i,

    // sequencer answers
    input logic                seq_result_valid_i,
    input logic [SEQ_ID_W-1:0] seq_result_id_i,
    input logic                seq_result_owner_i,
    input logic                seq_wake_valid_i,
    input logic [SEQ_ID_W-1:0] seq_wake_id_i,

    // acks from the links, home-node answers from the lanes
    input  logic     [     NP-1:0]         link_rsp_valid_i,
    input  acb_msg_t [     NP-1:0]         link_rsp_msg_i,
    output logic     [     NP-1:0]         link_idle_o,
    output logic     [ENTRIES-1:0][NP-1:0] write_wait_o,
    input  logic     [     NP-1:0]         die_rsp_valid_i,
    input  acb_msg_t [     NP-1:0]         die_rsp_msg_i,

    // beats written into the line buffer
    input logic [BANKS-1:0]             written_valid_i,
    input logic [BANKS-1:0][LINE_W-1:0] written_line_i,
    input logic [BANKS-1:0]             written_beat_i,

    // snoop-filter answers
    input logic                      sf_rsp_valid_i,
    input logic        [INDEX_W-1:0] sf_rsp_index_i,
    input logic                      sf_rsp_hit_i,
    input logic                      sf_rsp_retry_i,
    input acb_sf_rec_t               sf_rsp_rec_i,

    // gathered snoop answers
    input logic [ENTRIES-1:0]         gather_done_i,
    input logic [ENTRIES-1:0]         gather_dirty_i,
    input logic [ENTRIES-1:0]         gather_owned_i,
    input logic [ENTRIES-1:0][NP-1:0] gather_gone_i,
    input logic [ENTRIES-1:0]         gather_poison_i,

    // taken by the schedulers
    input logic       [ENTRIES-1:0]              hn_req_take_i,
    input logic       [ENTRIES-1:0]              hn_data_take_i,
    input logic       [ENTRIES-1:0]              ack_take_i,
    input logic       [ENTRIES-1:0]              sf_take_i,
    input logic       [ENTRIES-1:0]              job_take_i,
    input logic       [ENTRIES-1:0]              release_take_i,
    input logic       [     NP-1:0][ENTRIES-1:0] reply_take_i,
    input acb_state_e [     NP-1:0]              reply_state_i,

    // wait timers
    output logic [ENTRIES-1:0]                           timer_wait_o,
    output logic [ENTRIES-1:0][$clog2(WAIT_CLASSES)-1:0] timer_class_o,
    output logic [ENTRIES-1:0]                           timer_restart_o,
    output logic [ENTRIES-1:0][                  NP-1:0] timer_peers_o,
    input  logic [ENTRIES-1:0]                           timer_expire_i,

    // entry fields
    output ht_state_e   [ENTRIES-1:0]                  state_o,
    output acb_opcode_e [ENTRIES-1:0]                  opcode_o,
    output logic        [ENTRIES-1:0][LINE_ADDR_W-1:0] addr_o,
    output logic        [ENTRIES-1:0][     PEER_W-1:0] peer_o,
    output logic        [ENTRIES-1:0][   SOCKET_W-1:0] req_socket_o,
    output logic        [ENTRIES-1:0][    AGENT_W-1:0] req_agent_o,
    output logic        [ENTRIES-1:0][      TXN_W-1:0] req_txn_o,
    output logic        [ENTRIES-1:0][    AGENT_W-1:0] hn_agent_o,
    output logic        [ENTRIES-1:0][      TXN_W-1:0] hn_txn_o,
    output acb_state_e  [ENTRIES-1:0]                  hn_state_o,
    output logic        [ENTRIES-1:0]                  error_o,
    output logic        [ENTRIES-1:0]                  ack_owed_o,
    output logic        [ENTRIES-1:0]                  late_o,
    output logic        [ENTRIES-1:0]                  late_reply_o,
    output logic        [ENTRIES-1:0]                  late_round_o,
    output logic        [ENTRIES-1:0]                  hit_o,
    output acb_sf_rec_t [ENTRIES-1:0]                  rec_o,
    output logic        [ENTRIES-1:0][         NP-1:0] snoop_peers_o,
    output logic        [ENTRIES-1:0]                  wb_send_o,
    output logic        [ENTRIES-1:0]                  dirty_o,
    output logic        [ENTRIES-1:0]                  owned_o,
    output logic        [ENTRIES-1:0][         NP-1:0] gone_o,
    output logic        [ENTRIES-1:0]                  poison_o,
    output acb_state_e  [ENTRIES-1:0]                  grant_state_o,
    output logic        [ENTRIES-1:0]                  ordered_o,
    output logic        [ENTRIES-1:0][  ORD_SRC_W-1:0] ord_src_o,
    output logic        [ENTRIES-1:0][  ORD_SEQ_W-1:0] ord_seq_o,

    // entry status for home-node snoops
    output logic [ENTRIES-1:0][LINE_ADDR_W-1:0] entry_addr_o,
    output logic [ENTRIES-1:0]                  entry_hold_o,
    output logic [ENTRIES-1:0]                  entry_held_o,
    // held entries that an on-die snoop of their line found the hold store full for
    input  logic [ENTRIES-1:0]                  release_hold_i,
    // peers each entry keeps, narrowed by later transactions of its line
    input  logic [ENTRIES-1:0][         NP-1:0] hold_keep_i,
    output logic [ENTRIES-1:0][         NP-1:0] entry_hold_set_o,
    output logic [ENTRIES-1:0]                  entry_wb_o,
    output logic [ENTRIES-1:0]                  entry_wb_data_o,
    output logic [ENTRIES-1:0][     PEER_W-1:0] entry_peer_o,
    input  logic [ENTRIES-1:0]                  entry_pin_i,
    input  logic [ENTRIES-1:0]                  snoop_held_i,
    output logic [ENTRIES-1:0]                  entry_writeback_o,
    output logic [ENTRIES-1:0]                  entry_rmw_o
);

  `include "acb_assert.svh"

  function automatic logic [NP-1:0] peer_bit(logic [PEER_W-1:0] peer);
    return NP'(1) << peer;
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
  logic        [ENTRIES-1:0][         NP-1:0] hold_set_q;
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


  assign state_o = state_q;
  assign opcode_o = opcode_q;
  assign addr_o = addr_q;
  assign peer_o = peer_q;
  assign req_socket_o = req_socket_q;
  assign req_agent_o = req_agent_q;
  assign req_txn_o = req_txn_q;
  assign hn_agent_o = hn_agent_q;
  assign hn_txn_o = hn_txn_q;
  assign hn_state_o = hn_state_q;
  assign error_o = error_q;
  assign ack_owed_o = ack_owed_q;
  assign late_o = late_q;
  assign late_reply_o = late_reply_q;
  assign late_round_o = late_round_q;
  assign hit_o = hit_q;
  assign rec_o = rec_q;
  assign snoop_peers_o = snoop_peers_q;
  assign wb_send_o = wb_send_q;
  assign dirty_o = dirty_q;
  assign owned_o = owned_q;
  assign gone_o = gone_q;
  assign poison_o = poison_q;
  assign grant_state_o = grant_state_q;
  assign ordered_o = ordered_q;
  assign ord_src_o = ord_src_q;
  assign ord_seq_o = ord_seq_q;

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

  // acks and write data a peer may send
  localparam int unsigned SLOTS = 1 << INDEX_W;

  logic [NP-1:0][SLOTS-1:0] ack_wait;
  logic [NP-1:0]            ack_ok;
  logic [NP-1:0]            link_idle_q;

  // the wait vector is padded to a power of two, so the ack's index never reads past its end
  always_comb begin
    ack_wait = '0;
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

    logic                hn_event;
    // verilator lint_off UNUSEDSIGNAL
    // only the fields an entry keeps are read
    acb_msg_t            hn_msg;
    // verilator lint_on UNUSEDSIGNAL
    logic                ack_event;
    logic       [   1:0] written;
    logic                sf_event;
    logic                take_me_reply;
    acb_state_e          reply_state_me;
    logic                alloc_me;
    logic       [NP-1:0] snoop_peers;
    ht_state_e           state_d;
    logic                hn_wait;
    logic                hn_expire;
    logic                peer_fenced;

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
        if (reply_take_i[link][entry]) begin
          take_me_reply = 1'b1;
        end
        if (peer_q[entry] == PEER_W'(link)) begin
          reply_state_me = reply_state_i[link];
        end
      end
      alloc_me = alloc_i && (alloc_index_i == ME);

      if (opcode_q[entry] == OP_RD_SHARED) begin
        snoop_peers = (sf_rsp_rec_i.owner_valid && (sf_rsp_rec_i.owner != peer_q[entry])
                       && sf_rsp_hit_i) ? peer_bit(sf_rsp_rec_i.owner) : '0;
      end else begin
        snoop_peers = sf_rsp_hit_i ? (sf_rsp_rec_i.present[NP-1:0] & ~peer_bit(peer_q[entry])) : '0;
      end
    end

    assign hn_wait     = (state_q[entry] == HT_HN_WAIT) || (state_q[entry] == HT_HN_COMP);
    assign hn_expire   = timer_expire_i[entry] && hn_wait && !late_q[entry];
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
          if (hn_req_take_i[entry]) begin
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
            state_d = late_q[entry] ? HT_RELEASE :
                is_cacheable_read(opcode_q[entry]) ? HT_SF_REQ : HT_REPLY;
          end
        end
        HT_HN_DATA: begin
          if (hn_data_take_i[entry]) begin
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
          if (sf_take_i[entry]) begin
            state_d = HT_SF_WAIT;
          end
        end
        HT_SF_WAIT: begin
          if (sf_event && sf_rsp_retry_i) begin
            state_d = HT_SF_REQ;
          end else if (sf_event && sf_rsp_hit_i && (opcode_q[entry] != OP_WB_DIRTY)
                       && ((sf_rsp_rec_i.present[NP-1:0] & fence_hold_i & hold_set_q[entry]
                            & hold_keep_i[entry]) != '0))
              begin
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
        // Only peers already held at the allocation keep the entry here, so every hold that
        // delays a request ends within the slack of its requester's remote-home limit.
        HT_HOLD: begin
          if (release_hold_i[entry]
              || ((rec_q[entry].present[NP-1:0] & hold_set_q[entry] & hold_keep_i[entry]
                   & fence_hold_i) == '0)) begin
            if (is_cacheable_read(opcode_q[entry])) begin
              state_d = (snoop_peers_q[entry] != '0) ? HT_SNOOP : HT_REPLY;
            end else begin
              state_d = HT_WB_HOLD;
            end
          end
        end
        HT_SNOOP: begin
          if (job_take_i[entry]) begin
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
          if (sf_take_i[entry]) begin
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
          if (sf_take_i[entry]) begin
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
          if (release_take_i[entry]) begin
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
        if (late_round_q[entry] && release_take_i[entry]) begin
          late_round_q[entry] <= 1'b0;
        end
        if ((state_q[entry] == HT_HN_WAIT) && hn_event && (hn_msg.opcode == OP_GRANT)) begin
          granted_q[entry]  <= 1'b1;
          ack_owed_q[entry] <= is_cacheable_read(opcode_q[entry]);
        end
        if (ack_take_i[entry]) begin
          ack_owed_q[entry] <= 1'b0;
        end
        if ((hn_req_take_i[entry]) || (take_me_reply && (state_q[entry] == HT_WRGO))) begin
          beats_q[entry] <= '0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      hold_set_q[entry] <= hold_set_q[entry] & hold_keep_i[entry];
      if (alloc_me) begin
        opcode_q[entry]      <= alloc_msg_i.opcode;
        hold_set_q[entry]    <= alloc_hold_set_i;
        addr_q[entry]        <= alloc_msg_i.addr;
        peer_q[entry]        <= alloc_peer_i;
        req_socket_q[entry]  <= alloc_msg_i.src_socket;
        req_agent_q[entry]   <= alloc_msg_i.agent;
        req_txn_q[entry]     <= alloc_msg_i.txn;
        error_q[entry]       <= (first_step(alloc_msg_i.opcode) == HT_REPLY);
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
        ordered_q[entry]     <= alloc_msg_i.ordered && (alloc_msg_i.opcode == OP_WR_DEVICE);
        ord_src_q[entry]     <= alloc_msg_i.ord_src;
        ord_seq_q[entry]     <= alloc_msg_i.ord_seq;
      end
      if (release_hold_i[entry] && (state_q[entry] == HT_HOLD)) begin
        hold_set_q[entry] <= '0;
      end
      if (hn_event) begin
        hn_txn_q[entry]   <= hn_msg.rtxn;
        hn_agent_q[entry] <= hn_msg.agent;
        hn_state_q[entry] <= hn_msg.state;
        // only a COMP carries an error, so a granted read always reaches its ACK wait
        if ((hn_msg.opcode == OP_COMP) && (hn_msg.resp == RESP_ERR)) begin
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
        hit_q[entry] <= sf_rsp_hit_i;
        rec_q[entry] <= sf_rsp_hit_i ? sf_rsp_rec_i : '0;
        snoop_peers_q[entry] <= snoop_peers;
        wb_send_q[entry]     <= (opcode_q[entry] == OP_WB_DIRTY) && sf_rsp_hit_i
                                && sf_rsp_rec_i.owner_valid && (sf_rsp_rec_i.owner == peer_q[entry]);
      end
      if (sf_event && (state_q[entry] == HT_WB_READ_WAIT) && !sf_rsp_retry_i && sf_rsp_hit_i) begin
        rec_q[entry] <= sf_rsp_rec_i;
      end
      if ((state_q[entry] == HT_GATHER) && gather_done_i[entry]) begin
        dirty_q[entry]  <= gather_dirty_i[entry];
        owned_q[entry]  <= gather_owned_i[entry];
        gone_q[entry]   <= gather_gone_i[entry];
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
    assign timer_wait_o[entry] = peer_wait || (hn_wait && !late_q[entry] && !snoop_held_i[entry]);
    assign timer_class_o[entry] = peer_wait ? $clog2(
        WAIT_CLASSES
    )'(WAIT_SNOOP) : $clog2(
        WAIT_CLASSES
    )'(WAIT_HN);
    assign timer_restart_o[entry] = (state_d != state_q[entry]);
    assign timer_peers_o[entry] = peer_wait ? peer_bit(peer_q[entry]) : '0;

    // status for home-node snoops
    assign entry_addr_o[entry] = addr_q[entry];
    assign entry_peer_o[entry] = peer_q[entry];
    assign entry_hold_o[entry] = (state_q[entry] != HT_IDLE) && ((is_cacheable_read(
        opcode_q[entry]
    ) && granted_q[entry]) || ((opcode_q[entry] == OP_WB_CLEAN) && (state_q[entry] != HT_LOOKUP) &&
                               (state_q[entry] != HT_PARKED)));
    assign entry_held_o[entry] = (state_q[entry] == HT_HOLD);
    assign entry_hold_set_o[entry] = (state_q[entry] == HT_IDLE) ? '1 : hold_set_q[entry];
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
    // a read owes the filter its update from its allocation on
    logic rec_owed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_owed_q <= 1'b0;
      end else if (sf_event && !sf_rsp_retry_i && (state_q[entry] == HT_SF_WAIT)) begin
        rec_owed_q <= is_cacheable_read(opcode_q[entry]);
      end else if (sf_event && !sf_rsp_retry_i && (state_q[entry] == HT_REC_WAIT)) begin
        rec_owed_q <= 1'b0;
      end
    end

    `ACB_ASSERT(hn_event_expected,
                hn_event |-> ((state_q[entry] == HT_HN_WAIT) || (state_q[entry] == HT_HN_COMP)))
    `ACB_ASSERT(ack_expected, ack_event |-> (state_q[entry] == HT_ACK_WAIT))
    `ACB_ASSERT(sf_rsp_expected,
                sf_event |-> ((state_q[entry] == HT_SF_WAIT) || (state_q[entry] == HT_WB_READ_WAIT)
                              || (state_q[entry] == HT_REC_WAIT)))
    `ACB_ASSERT(gather_expected, gather_done_i[entry] |-> (state_q[entry] == HT_GATHER))
    `ACB_ASSERT(read_updates_record,
                ((state_q[entry] == HT_RELEASE) || (state_q[entry] == HT_IDLE)) |-> !rec_owed_q)
    `ACB_ASSERT(allocated_read_without_error, rec_owed_q |-> !error_q[entry])
    `ACB_ASSERT(hold_for_fenced,
                (state_q[entry] == HT_HOLD) |-> ((rec_q[entry].present[NP-1:0] & fence_i) != '0))
    `ACB_ASSERT(held_by_own_set,
                (state_q[entry] == HT_HOLD)
                |-> ((rec_q[entry].present[NP-1:0] & hold_set_q[entry] & fence_i) != '0))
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
  `ACB_ASSERT(result_for_lookup,
              seq_result_valid_i |-> (state_q[seq_result_id_i[INDEX_W-1:0]] == HT_LOOKUP))
  `ACB_ASSERT(wake_for_parked,
              seq_wake_valid_i |-> (state_q[seq_wake_id_i[INDEX_W-1:0]] == HT_PARKED))
`endif

endmodule
