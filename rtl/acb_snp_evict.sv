module acb_snp_evict
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_ENTRIES = DEF_HT_DEPTH / NUM_SLICES,
    parameter int unsigned DIE_ENTRIES = 4,
    parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
    parameter int unsigned SEQ_ID_W = 8,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned OWN = DIE_ENTRIES + VB_DEPTH,
    localparam int unsigned OWN_W = $clog2(OWN),
    localparam int unsigned VB_W = $clog2(VB_DEPTH)
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic [NP-1:0] fence_i,
    input logic [NP-1:0] fence_hold_i,

    // evictions created by the snoop filter
    input logic                           sf_evict_valid_i,
    input logic [LINE_ADDR_W-1:0]         sf_evict_addr_i,
    input logic [       VB_W-1:0]         sf_evict_vb_index_i,
    // peer of the allocation that displaced the record, charged with its writeback
    input logic [     PEER_W-1:0]         sf_evict_peer_i,
    // held peers the victim lists if it takes a place of the held share, else none
    input logic [         NP-1:0]         sf_evict_hold_set_i,
    // held evictions that an on-die snoop of their line found the store full for
    input logic [   VB_DEPTH-1:0]         release_hold_i,
    // peers each eviction keeps, narrowed by later transactions of its line
    input logic [   VB_DEPTH-1:0][NP-1:0] hold_keep_i,

    // sequencer
    output logic                   seq_lookup_valid_o,
    output logic [   SEQ_ID_W-1:0] seq_lookup_id_o,
    output logic [LINE_ADDR_W-1:0] seq_lookup_addr_o,
    input  logic                   seq_result_valid_i,
    input  logic [   SEQ_ID_W-1:0] seq_result_id_i,
    input  logic                   seq_result_owner_i,
    input  logic                   seq_wake_valid_i,
    input  logic [   SEQ_ID_W-1:0] seq_wake_id_i,
    output logic [   VB_DEPTH-1:0] seq_round_started_o,

    // snoop filter answers
    input logic                    sf_rsp_valid_i,
    input logic        [OWN_W-1:0] sf_rsp_index_i,
    input logic                    sf_rsp_hit_i,
    input logic                    sf_rsp_retry_i,
    input acb_sf_rec_t             sf_rsp_rec_i,

    // HN answers to the writebacks
    input logic     [NP-1:0] die_rsp_valid_i,
    input acb_msg_t [NP-1:0] die_rsp_msg_i,

    // on-die snoops of the same line
    input logic [DIE_ENTRIES-1:0][LINE_ADDR_W-1:0] die_addr_i,
    input logic [DIE_ENTRIES-1:0]                  die_snooping_i,
    input logic [DIE_ENTRIES-1:0]                  die_held_i,
    input logic [   VB_DEPTH-1:0]                  store_evict_line_held_i,

    // gather slots of the evictions
    output logic        [VB_DEPTH-1:0]             start_o,
    output logic        [VB_DEPTH-1:0][    NP-1:0] start_peers_o,
    output acb_opcode_e [VB_DEPTH-1:0]             start_opcode_o,
    output logic        [VB_DEPTH-1:0]             start_owner_valid_o,
    output logic        [VB_DEPTH-1:0][PEER_W-1:0] start_owner_o,
    input  logic        [VB_DEPTH-1:0]             done_i,
    input  logic        [VB_DEPTH-1:0]             dirty_i,
    input  logic        [VB_DEPTH-1:0]             poison_i,
    output logic        [VB_DEPTH-1:0]             hn_wait_o,
    input  logic        [VB_DEPTH-1:0]             hn_expire_i,

    // schedulers
    output logic [VB_DEPTH-1:0] want_sf_o,
    output logic [VB_DEPTH-1:0] want_hn_req_o,
    output logic [VB_DEPTH-1:0] want_hn_data_o,
    output logic [VB_DEPTH-1:0] lookup_o,
    input  logic                take_sf_i,
    input  logic [   OWN_W-1:0] pick_sf_i,
    input  logic                sf_release_i,
    input  logic [   OWN_W-1:0] sf_index_i,
    input  logic                take_hn_req_i,
    input  logic [   OWN_W-1:0] pick_hn_req_i,
    input  logic                take_hn_data_i,
    input  logic [   OWN_W-1:0] pick_hn_data_i,

    // eviction state and the fields its writeback and answers read
    output logic [VB_DEPTH-1:0][LINE_ADDR_W-1:0] evict_addr_o,
    output logic [VB_DEPTH-1:0]                  evict_live_o,
    output logic [VB_DEPTH-1:0]                  evict_running_o,
    output logic [VB_DEPTH-1:0]                  evict_held_o,
    output logic [VB_DEPTH-1:0][         NP-1:0] evict_hold_set_o,
    output logic [VB_DEPTH-1:0]                  evict_answer_o,
    output logic [VB_DEPTH-1:0][         NP-1:0] evict_peers_o,
    output logic [VB_DEPTH-1:0]                  evict_dirty_o,
    output logic [VB_DEPTH-1:0][     PEER_W-1:0] evict_peer_o,
    output logic [VB_DEPTH-1:0]                  evict_poison_o,
    output logic [VB_DEPTH-1:0][    AGENT_W-1:0] evict_hn_agent_o,
    output logic [VB_DEPTH-1:0][      TXN_W-1:0] evict_hn_txn_o
);

  `include "acb_assert.svh"

  typedef enum logic [3:0] {
    OWN_IDLE,
    EVICT_LOOKUP,
    EVICT_PARKED,
    EVICT_READY,
    EVICT_SF_REQ,
    EVICT_SF_WAIT,
    EVICT_HOLD,
    OWN_GATHER,
    EVICT_HN_REQ,
    EVICT_HN_WAIT,
    EVICT_HN_DATA,
    EVICT_HN_COMP,
    OWN_REC_REQ,
    OWN_REC_WAIT
  } evict_state_e;

  evict_state_e [VB_DEPTH-1:0]                  state_q;
  logic         [VB_DEPTH-1:0][LINE_ADDR_W-1:0] addr_q;
  logic         [VB_DEPTH-1:0]                  dirty_q;
  logic         [VB_DEPTH-1:0][     PEER_W-1:0] peer_q;
  logic         [VB_DEPTH-1:0]                  poison_q;
  acb_sf_rec_t  [VB_DEPTH-1:0]                  rec_q;
  logic         [VB_DEPTH-1:0][         NP-1:0] hold_set_q;
  logic         [VB_DEPTH-1:0][    AGENT_W-1:0] hn_agent_q;
  logic         [VB_DEPTH-1:0][      TXN_W-1:0] hn_txn_q;
  logic         [VB_DEPTH-1:0]                  late_q;
  logic         [VB_DEPTH-1:0]                  late_data_q;

  assign evict_addr_o     = addr_q;
  assign evict_dirty_o    = dirty_q;
  assign evict_peer_o     = peer_q;
  assign evict_poison_o   = poison_q;
  assign evict_hn_agent_o = hn_agent_q;
  assign evict_hn_txn_o   = hn_txn_q;
  assign evict_hold_set_o = hold_set_q;

  // evictions are created by the snoop filter and stamped in the sequencer at once
  logic                                  lookup_valid_q;
  logic [     VB_W-1:0]                  lookup_index_q;
  logic [(1<<VB_W)-1:0][LINE_ADDR_W-1:0] lookup_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_index_q <= '0;
    end else begin
      lookup_valid_q <= sf_evict_valid_i;
      lookup_index_q <= sf_evict_vb_index_i;
    end
  end

  assign seq_lookup_valid_o = lookup_valid_q;
  assign seq_lookup_id_o    = SEQ_ID_W'(HT_ENTRIES) + SEQ_ID_W'(lookup_index_q);
  assign seq_lookup_addr_o  = lookup_addr[lookup_index_q];

  // the index range is padded, so the read never passes the last eviction
  always_comb begin
    lookup_addr               = '0;
    lookup_addr[VB_DEPTH-1:0] = addr_q;
  end

  for (genvar evict = 0; evict < VB_DEPTH; evict++) begin : g_evict
    localparam int unsigned SLOT = HT_ENTRIES + DIE_ENTRIES + evict;
    localparam logic [OWN_W-1:0] ME = OWN_W'(DIE_ENTRIES + evict);
    localparam logic [VB_W-1:0] EVICT = VB_W'(evict);
    localparam logic [SEQ_ID_W-1:0] SEQ_ID = SEQ_ID_W'(HT_ENTRIES + evict);

    evict_state_e          state_d;
    logic         [NP-1:0] peers;
    logic                  created;
    logic                  go;
    logic                  snoop_active;
    logic                  snoop_held;
    logic                  held_now;
    logic                  hold_over;
    logic                  sf_event;
    logic                  hn_event;
    logic                  gather_go;
    // verilator lint_off UNUSEDSIGNAL
    // only the opcode and the write-data ids are read
    acb_msg_t              hn_msg;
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
    assign go      = ((state_q[evict] == EVICT_LOOKUP) && seq_result_valid_i
                      && (seq_result_id_i == SEQ_ID) && seq_result_owner_i)
                     || ((state_q[evict] == EVICT_PARKED) && seq_wake_valid_i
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
      snoop_held   = store_evict_line_held_i[evict];
      for (int unsigned die = 0; die < DIE_ENTRIES; die++) begin
        if ((die_addr_i[die] == addr_q[evict]) && die_snooping_i[die]) begin
          snoop_active = 1'b1;
        end
        if ((die_addr_i[die] == addr_q[evict]) && die_held_i[die]) begin
          snoop_held = 1'b1;
        end
      end
    end

    assign held_now = (sf_rsp_rec_i.present[NP-1:0] & fence_hold_i & hold_set_q[evict]) != '0;
    assign hold_over = release_hold_i[evict]
                       || ((rec_q[evict].present[NP-1:0] & hold_set_q[evict] & fence_hold_i) == '0);

    always_comb begin
      state_d = state_q[evict];
      case (state_q[evict])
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
          if (!snoop_active && !late_q[evict]) begin
            state_d = EVICT_SF_REQ;
          end
        end
        EVICT_SF_REQ: begin
          if (take_sf_i && (pick_sf_i == ME)) begin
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
            state_d = (rec_q[evict].present[NP-1:0] != '0) ? OWN_GATHER : EVICT_HN_REQ;
          end
        end
        OWN_GATHER: begin
          if (done_i[evict]) begin
            state_d = EVICT_HN_REQ;
          end
        end
        EVICT_HN_REQ: begin
          if (take_hn_req_i && (pick_hn_req_i == ME)) begin
            state_d = EVICT_HN_WAIT;
          end
        end
        EVICT_HN_WAIT: begin
          if (hn_expire_i[evict]) begin
            state_d = OWN_REC_REQ;
          end else if (hn_event && (hn_msg.opcode == OP_WR_GO)) begin
            state_d = EVICT_HN_DATA;
          end else if (hn_event && (hn_msg.opcode == OP_COMP)) begin
            state_d = OWN_REC_REQ;
          end
        end
        EVICT_HN_DATA: begin
          if (take_hn_data_i && (pick_hn_data_i == ME)) begin
            state_d = EVICT_HN_COMP;
          end
        end
        EVICT_HN_COMP: begin
          if (hn_expire_i[evict] || (hn_event && (hn_msg.opcode == OP_COMP))) begin
            state_d = OWN_REC_REQ;
          end
        end
        OWN_REC_REQ: begin
          if (take_sf_i && (pick_sf_i == ME)) begin
            state_d = OWN_REC_WAIT;
          end
        end
        OWN_REC_WAIT: begin
          if (sf_release_i && (sf_index_i == ME)) begin
            state_d = OWN_IDLE;
          end
        end
        default: begin
          state_d = OWN_IDLE;
        end
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[evict] <= OWN_IDLE;
      end else begin
        state_q[evict] <= state_d;
      end
    end

    always_ff @(posedge clk_i) begin
      hold_set_q[evict] <= hold_set_q[evict] & hold_keep_i[evict];
      if (created) begin
        addr_q[evict]     <= sf_evict_addr_i;
        peer_q[evict]     <= sf_evict_peer_i;
        dirty_q[evict]    <= 1'b0;
        poison_q[evict]   <= 1'b0;
        hold_set_q[evict] <= sf_evict_hold_set_i;
      end
      if ((state_q[evict] == EVICT_SF_WAIT) && sf_event) begin
        rec_q[evict] <= sf_rsp_hit_i ? sf_rsp_rec_i : '0;
      end
      if (release_hold_i[evict] && (state_q[evict] == EVICT_HOLD)) begin
        hold_set_q[evict] <= '0;
      end
      if ((state_q[evict] == OWN_GATHER) && done_i[evict]) begin
        dirty_q[evict]  <= dirty_i[evict];
        poison_q[evict] <= poison_i[evict];
      end
      if (hn_event && (hn_msg.opcode == OP_WR_GO)) begin
        hn_agent_q[evict] <= hn_msg.agent;
        hn_txn_q[evict]   <= hn_msg.rtxn;
      end
    end

    // The start is decoded apart from the next state, which also follows the HN timer, and the
    // timer in turn follows the start. Taking it from the next state closes a loop.
    assign gather_go = ((state_q[evict] == EVICT_SF_WAIT) && sf_event
                        && !held_now && (peers != '0))
                       || ((state_q[evict] == EVICT_HOLD) && hold_over
                           && (rec_q[evict].present[NP-1:0] != '0));
    assign start_o[evict] = gather_go;
    assign start_peers_o[evict] = (state_q[evict] == EVICT_HOLD) ? rec_q[evict].present[NP-1:0]
                                                                 : peers;
    assign start_owner_valid_o[evict] = (state_q[evict] == EVICT_HOLD) ? rec_q[evict].owner_valid
                                        : (sf_rsp_hit_i && sf_rsp_rec_i.owner_valid);
    assign start_owner_o[evict] = (state_q[evict] == EVICT_HOLD) ? rec_q[evict].owner
                                                                 : sf_rsp_rec_i.owner;
    assign start_opcode_o[evict] = OP_SNP_INV;
    assign want_sf_o[evict] = (state_q[evict] == EVICT_SF_REQ) || (state_q[evict] == OWN_REC_REQ);
    assign lookup_o[evict] = (state_q[evict] == EVICT_SF_REQ);
    assign want_hn_req_o[evict] = (state_q[evict] == EVICT_HN_REQ);
    assign want_hn_data_o[evict] = (state_q[evict] == EVICT_HN_DATA) || late_data_q[evict];
    // The HN may order the writeback behind a held snoop of the line, so the wait is not timed
    // until that snoop goes on and is then timed afresh.
    assign hn_wait_o[evict] = ((state_q[evict] == EVICT_HN_WAIT)
                               || (state_q[evict] == EVICT_HN_COMP)) && !hn_event && !snoop_held;

    // State seen by on-die snoops of the line. An eviction that waits for a late COMP of its slot
    // is passed as a parked one, because that wait depends on the HN. It cannot leave for its
    // lookup in the cycle a snoop passes it, and afterwards it waits for that snoop.
    assign evict_live_o[evict] = (state_q[evict] != OWN_IDLE);
    assign evict_running_o[evict] = ((state_q[evict] == EVICT_READY) && !late_q[evict])
                                    || (state_q[evict] == EVICT_SF_REQ)
                                    || (state_q[evict] == EVICT_SF_WAIT)
                                    || (state_q[evict] == OWN_GATHER)
                                    || (state_q[evict] == EVICT_HOLD);
    assign evict_held_o[evict] = (state_q[evict] == EVICT_HOLD);
    assign evict_answer_o[evict] = (state_q[evict] == EVICT_HN_REQ)
                                   || (state_q[evict] == EVICT_HN_WAIT)
                                   || (state_q[evict] == EVICT_HN_DATA)
                                   || (state_q[evict] == EVICT_HN_COMP)
                                   || (state_q[evict] == OWN_REC_REQ)
                                   || (state_q[evict] == OWN_REC_WAIT);
    assign evict_peers_o[evict] = rec_q[evict].present[NP-1:0];

    // The round begins with the back-invalidations, or with the writeback when no peer holds
    // the line. Only checks read it.
`ifndef SYNTHESIS
    assign seq_round_started_o[evict] = (state_q[evict] == OWN_GATHER)
        || ((state_q[evict] == EVICT_HN_REQ) && (rec_q[evict].present[NP-1:0] != '0))
        || (state_q[evict] == EVICT_HN_WAIT) || (state_q[evict] == EVICT_HN_DATA)
        || (state_q[evict] == EVICT_HN_COMP) || (state_q[evict] == OWN_REC_REQ)
        || (state_q[evict] == OWN_REC_WAIT);
`else
    assign seq_round_started_o[evict] = 1'b0;
`endif

    // after a timed-out wait, a late WR_GO still gets its beats and the COMP is dropped
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        late_q[evict]      <= 1'b0;
        late_data_q[evict] <= 1'b0;
      end else begin
        if (hn_expire_i[evict]) begin
          late_q[evict] <= 1'b1;
        end else if (late_q[evict] && hn_event && (hn_msg.opcode == OP_COMP)) begin
          late_q[evict] <= 1'b0;
        end
        if (late_q[evict] && hn_event && (hn_msg.opcode == OP_WR_GO)) begin
          late_data_q[evict] <= 1'b1;
        end else if (late_data_q[evict] && take_hn_data_i && (pick_hn_data_i == ME)) begin
          late_data_q[evict] <= 1'b0;
        end
      end
    end

`ifndef SYNTHESIS
    `ACB_ASSERT(evict_into_idle, created |-> (state_q[evict] == OWN_IDLE))
    `ACB_ASSERT(evict_start_matches_state,
                gather_go == (((state_q[evict] == EVICT_SF_WAIT)
                               || (state_q[evict] == EVICT_HOLD))
                              && (state_d == OWN_GATHER)))
    `ACB_ASSERT(evict_hold_for_fenced,
                (state_q[evict] == EVICT_HOLD) |-> ((rec_q[evict].present[NP-1:0] & fence_i) != '0))
    `ACB_ASSERT(evict_hn_expected,
                hn_event |-> ((state_q[evict] == EVICT_HN_WAIT) || (state_q[evict] == EVICT_HN_COMP)
                      || late_q[evict]))
    `ACB_ASSERT(late_expire_in_wait, hn_expire_i[evict] |-> !late_q[evict])
`endif
  end

endmodule
