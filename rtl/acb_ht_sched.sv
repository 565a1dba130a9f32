module acb_ht_sched
  import acb_pkg::*;
  import acb_ht_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned ENTRIES = 24,
    parameter int unsigned SEQ_ID_W = 8,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned GROUPS = (ENTRIES + 63) / 64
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
  logic [ENTRIES-1:0] job_held;
  logic [ GROUPS-1:0] job_group;

  acb_rr_pick_staged #(
      .N(ENTRIES)
  ) u_job_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_job),
      .take_i  (pick_job_valid),
      .valid_o (pick_job_valid),
      .index_o (pick_job),
      .onehot_o(pick_job_onehot),
      .held_o  (job_held),
      .group_o (job_group)
  );

  // a job is always taken by the gather slot of the same index
  typedef struct packed {
    logic [NP-1:0]     peers;
    logic              shared;
    logic              owner_valid;
    logic [PEER_W-1:0] owner;
  } job_view_t;

  job_view_t [ENTRIES-1:0] job_view;
  job_view_t               job;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      job_view[entry] = '{
          peers: snoop_peers_i[entry],
          shared: opcode_i[entry] == OP_RD_SHARED,
          owner_valid: rec_i[entry].owner_valid,
          owner: rec_i[entry].owner
      };
    end
  end

  acb_staged_mux #(
      .T(job_view_t),
      .N(ENTRIES)
  ) u_job_mux (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (job_held),
      .group_i(job_group),
      .data_i (job_view),
      .data_o (job)
  );

  assign job_peers_o       = job.peers;
  assign job_opcode_o      = job.shared ? OP_SNP_SHARED : OP_SNP_UNIQUE;
  assign job_owner_valid_o = job.owner_valid;
  assign job_owner_o       = job.owner;
  assign job_valid_o       = pick_job_valid;
  assign job_index_o       = pick_job;
  assign job_take_o        = pick_job_onehot & {ENTRIES{pick_job_valid}};

  // One ordered write at a time is shown to the commit buffer. The pick moves on while the
  // shown write is not in turn, and stays until it goes once it is.
  logic               pick_ord_valid;
  logic [INDEX_W-1:0] pick_ord;
  logic [ENTRIES-1:0] pick_ord_onehot;
  logic [ENTRIES-1:0] ord_held;
  logic [ GROUPS-1:0] ord_group;
  logic               ord_issue;
  logic               issue_q;

  acb_rr_pick_staged #(
      .N(ENTRIES)
  ) u_ord_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_ord),
      .take_i  (pick_ord_valid && !issue_q && (!ord_check_turn_i || ord_issue)),
      .valid_o (pick_ord_valid),
      .index_o (pick_ord),
      .onehot_o(pick_ord_onehot),
      .held_o  (ord_held),
      .group_o (ord_group)
  );

  typedef struct packed {
    logic [PEER_W-1:0]    peer;
    logic [ORD_SRC_W-1:0] src;
    logic [ORD_SEQ_W-1:0] seq;
  } ord_view_t;

  ord_view_t [ENTRIES-1:0] ord_view;
  ord_view_t               ord_check;
  ord_view_t               issued_q;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      ord_view[entry] = '{peer: peer_i[entry], src: ord_src_i[entry], seq: ord_seq_i[entry]};
    end
  end

  acb_staged_mux #(
      .T(ord_view_t),
      .N(ENTRIES)
  ) u_ord_mux (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (ord_held),
      .group_i(ord_group),
      .data_i (ord_view),
      .data_o (ord_check)
  );

  // The turn is registered with the entry it was given to, so the check never reaches the
  // issue in one cycle. A pick that moved or dropped its want meanwhile finds no turn.
  logic [ENTRIES-1:0] turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else begin
      turn_q <= pick_ord_onehot
                & {ENTRIES{pick_ord_valid && !issue_q && ord_check_turn_i && !ord_issue}};
    end
  end

  // The issue is registered, and in its cycle the check shows the issued write again, so the
  // commit buffer advances the number that it has just given the turn to. The pick waits
  // through that cycle because the turn it reads then is the issued write's.
  assign ord_issue = pick_ord_valid && ((hn_req_take_i & pick_ord_onehot) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= ord_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ord_issue) begin
      issued_q <= ord_check;
    end
  end

  assign ord_check_valid_o = pick_ord_valid || issue_q;
  assign ord_check_peer_o  = issue_q ? issued_q.peer : ord_check.peer;
  assign ord_check_src_o   = issue_q ? issued_q.src : ord_check.src;
  assign ord_check_seq_o   = issue_q ? issued_q.seq : ord_check.seq;
  assign ord_go_o          = pick_ord_onehot & turn_q & {ENTRIES{pick_ord_valid}};
  assign ord_issue_o       = issue_q;

  // release and free, after any pending engine release
  logic               pick_release_valid;
  logic [INDEX_W-1:0] pick_release;
  logic [ENTRIES-1:0] pick_release_onehot;
  logic [ENTRIES-1:0] release_held;
  logic [ GROUPS-1:0] release_group;
  logic               take_release;

  acb_rr_pick_staged #(
      .N(ENTRIES)
  ) u_release_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_release),
      .take_i  (take_release),
      .valid_o (pick_release_valid),
      .index_o (pick_release),
      .onehot_o(pick_release_onehot),
      .held_o  (release_held),
      .group_o (release_group)
  );

  typedef struct packed {
    logic [PEER_W-1:0] peer;
    logic              round;
    logic              free;
  } release_view_t;

  release_view_t [ENTRIES-1:0] release_view;
  release_view_t               released;

  // An entry whose HN wait timed out ends its round first and is freed once the HN has answered.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      release_view[entry] = '{
          peer: peer_i[entry],
          round: !late_i[entry] || late_round_i[entry],
          free: state_i[entry] == HT_RELEASE
      };
    end
  end

  acb_staged_mux #(
      .T(release_view_t),
      .N(ENTRIES)
  ) u_release_mux (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (release_held),
      .group_i(release_group),
      .data_i (release_view),
      .data_o (released)
  );

  assign take_release        = pick_release_valid && seq_release_ready_i;
  assign release_take_o      = pick_release_onehot & {ENTRIES{take_release}};
  assign seq_release_valid_o = take_release && released.round;
  assign seq_release_id_o    = seq_id(pick_release);
  assign free_valid_o        = take_release && released.free;
  assign free_index_o        = pick_release;
  assign free_peer_o         = released.peer;

`ifndef SYNTHESIS
  `ACB_ASSERT(ord_pick_wanted, pick_ord_valid |-> want_ord[pick_ord])
  `ACB_ASSERT(ord_issue_in_turn, (hn_req_take_i & want_ord & ~ord_go_o) == '0)
  `ACB_ASSERT(ord_go_in_turn, (ord_go_o != '0) |-> ord_check_turn_i)
  `ACB_ASSERT(ord_issue_in_turn_again, ord_issue_o |-> ord_check_turn_i)
`endif

endmodule
