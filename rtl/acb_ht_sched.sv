module acb_ht_sched
  import acb_pkg::*;
  import acb_ht_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned ENTRIES = 24,
    parameter int unsigned SEQ_ID_W = 8,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // entry fields
    input ht_state_e   [ENTRIES-1:0]                state_i,
    input acb_opcode_e [ENTRIES-1:0]                opcode_i,
    input logic        [ENTRIES-1:0][   PEER_W-1:0] peer_i,
    input acb_sf_rec_t [ENTRIES-1:0]                rec_i,
    input logic        [ENTRIES-1:0][       NP-1:0] snoop_peers_i,
    input logic        [ENTRIES-1:0]                ack_owed_i,
    input logic        [ENTRIES-1:0]                late_i,
    input logic        [ENTRIES-1:0]                late_reply_i,
    input logic        [ENTRIES-1:0]                late_round_i,
    input logic        [ENTRIES-1:0]                ordered_i,
    input logic        [ENTRIES-1:0][ORD_SRC_W-1:0] ord_src_i,
    input logic        [ENTRIES-1:0][ORD_SEQ_W-1:0] ord_seq_i,
    input logic        [ENTRIES-1:0]                entry_pin_i,

    // snoop jobs
    output logic                      job_valid_o,
    output logic        [INDEX_W-1:0] job_index_o,
    output logic        [     NP-1:0] job_peers_o,
    output acb_opcode_e               job_opcode_o,
    output logic                      job_owner_valid_o,
    output logic        [ PEER_W-1:0] job_owner_o,
    output logic        [ENTRIES-1:0] job_take_o,

    // ordered writes
    output logic                 ord_check_valid_o,
    output logic [   PEER_W-1:0] ord_check_peer_o,
    output logic [ORD_SRC_W-1:0] ord_check_src_o,
    output logic [ORD_SEQ_W-1:0] ord_check_seq_o,
    input  logic                 ord_check_turn_i,
    output logic                 ord_issue_o,
    output logic [  ENTRIES-1:0] ord_go_o,
    input  logic [  ENTRIES-1:0] hn_req_take_i,

    // release to the sequencer, and freed entries
    output logic                seq_release_valid_o,
    output logic [SEQ_ID_W-1:0] seq_release_id_o,
    input  logic                seq_release_ready_i,
    output logic [ ENTRIES-1:0] release_take_o,
    output logic                free_valid_o,
    output logic [ INDEX_W-1:0] free_index_o,
    output logic [  PEER_W-1:0] free_peer_o
);

  `include "acb_assert.svh"

  // zero-extending copy, widths differ only in some builds
  function automatic logic [SEQ_ID_W-1:0] seq_id(logic [INDEX_W-1:0] index);
    seq_id              = '0;
    seq_id[INDEX_W-1:0] = index;
  endfunction

  logic [ENTRIES-1:0] want_job;
  logic [ENTRIES-1:0] want_ord;
  logic [ENTRIES-1:0] want_release;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      want_job[entry] = (state_i[entry] == HT_SNOOP);
      want_ord[entry] = (state_i[entry] == HT_HN_REQ) && ordered_i[entry];
      want_release[entry] = ((state_i[entry] == HT_RELEASE) && !ack_owed_i[entry]
          && !entry_pin_i[entry] && !late_reply_i[entry])
          || (late_round_i[entry] && !late_reply_i[entry]);
    end
  end

  // snoop jobs
  logic               pick_job_valid;
  logic [INDEX_W-1:0] pick_job;
  logic [ENTRIES-1:0] pick_job_onehot;

  acb_rr_pick #(
      .N(ENTRIES)
  ) u_job_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_job),
      .take_i  (pick_job_valid),
      .valid_o (pick_job_valid),
      .index_o (pick_job),
      .onehot_o(pick_job_onehot)
  );

  // a job is always taken by the gather slot of the same index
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
      peers       = peers | (snoop_peers_i[entry] & {NP{pick_job_onehot[entry]}});
      shared      = shared | (pick_job_onehot[entry] && (opcode_i[entry] == OP_RD_SHARED));
      owner_valid = owner_valid | (pick_job_onehot[entry] && rec_i[entry].owner_valid);
      owner       = owner | (rec_i[entry].owner & {PEER_W{pick_job_onehot[entry]}});
    end
    job_peers_o       = peers;
    job_opcode_o      = shared ? OP_SNP_SHARED : OP_SNP_UNIQUE;
    job_owner_valid_o = owner_valid;
    job_owner_o       = owner;
  end

  assign job_valid_o = pick_job_valid;
  assign job_index_o = pick_job;
  assign job_take_o  = pick_job_onehot & {ENTRIES{pick_job_valid}};

  // One ordered write at a time is shown to the commit buffer. The pick moves on while the
  // shown write is not in turn, and stays until it goes once it is.
  logic               pick_ord_valid;
  logic [INDEX_W-1:0] pick_ord;
  logic [ENTRIES-1:0] pick_ord_onehot;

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
  assign ord_check_peer_o  = peer_i[pick_ord];
  assign ord_check_src_o   = ord_src_i[pick_ord];
  assign ord_check_seq_o   = ord_seq_i[pick_ord];
  assign ord_go_o          = pick_ord_onehot & {ENTRIES{pick_ord_valid && ord_check_turn_i}};
  assign ord_issue_o       = pick_ord_valid && ((hn_req_take_i & pick_ord_onehot) != '0);

  // release and free, after any pending engine release
  logic               pick_release_valid;
  logic [INDEX_W-1:0] pick_release;
  logic [ENTRIES-1:0] pick_release_onehot;
  logic               take_release;
  logic               release_round;
  logic               release_free;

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

  // An entry whose HN wait timed out ends its round first and is freed once the HN has answered.
  always_comb begin
    free_peer_o   = '0;
    release_round = 1'b0;
    release_free  = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      free_peer_o = free_peer_o | (peer_i[entry] & {PEER_W{pick_release_onehot[entry]}});
      release_round = release_round
                      || (pick_release_onehot[entry] && (!late_i[entry] || late_round_i[entry]));
      release_free = release_free || (pick_release_onehot[entry] && (state_i[entry] == HT_RELEASE));
    end
  end

  assign take_release        = pick_release_valid && seq_release_ready_i;
  assign release_take_o      = pick_release_onehot & {ENTRIES{take_release}};
  assign seq_release_valid_o = take_release && release_round;
  assign seq_release_id_o    = seq_id(pick_release);
  assign free_valid_o        = take_release && release_free;
  assign free_index_o        = pick_release;

`ifndef SYNTHESIS
  `ACB_ASSERT(ord_pick_wanted, pick_ord_valid |-> want_ord[pick_ord])
  `ACB_ASSERT(ord_issue_in_turn, (hn_req_take_i & want_ord & ~ord_go_o) == '0)
`endif

endmodule
