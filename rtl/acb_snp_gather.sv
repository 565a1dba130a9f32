module acb_snp_gather
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned SLOTS = 204,
    parameter int unsigned SHARED = 192,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    parameter int unsigned LINE_W = 8,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned BANKS = 3
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [SOCKET_W-1:0] socket_id_i,
    input logic [      NP-1:0] fence_i,
    input logic [WAIT_CLASSES-1:0]                   step_i,
    input logic [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps_i,

    // expired waits on snooped peers
    output logic                   expire_valid_o,
    output logic [         NP-1:0] expire_peers_o,
    output logic [LINE_ADDR_W-1:0] expire_addr_o,
    output logic [      TXN_W-1:0] expire_txn_o,

    // a slot starts with the peers to snoop
    input logic        [SLOTS-1:0]                  start_i,
    input logic        [SLOTS-1:0][         NP-1:0] start_peers_i,
    input acb_opcode_e [SLOTS-1:0]                  start_opcode_i,
    input logic        [SLOTS-1:0][LINE_ADDR_W-1:0] slot_addr_i,
    input logic        [SLOTS-1:0]                  start_owner_valid_i,
    input logic        [SLOTS-1:0][     PEER_W-1:0] start_owner_i,

    // waits of the slot owners on the home node, timed here beside the snoops
    input  logic [SLOTS-1:0] hn_wait_i,
    output logic [SLOTS-1:0] hn_expire_o,

    // snoops out, answers and beats back
    output logic     [   NP-1:0]             link_snp_valid_o,
    output acb_msg_t [   NP-1:0]             link_snp_msg_o,
    input  logic     [   NP-1:0]             link_snp_ready_i,
    input  logic     [   NP-1:0]             link_rsp_valid_i,
    input  acb_msg_t [   NP-1:0]             link_rsp_msg_i,
    // an answer that names no slot waiting for it, or whose state its snoop does not allow, a
    // cycle later, and the slots that take beats
    output logic     [   NP-1:0]             link_idle_o,
    output logic     [   NP-1:0]             link_state_err_o,
    output logic     [SLOTS-1:0][    NP-1:0] data_wait_o,
    input  logic     [   NP-1:0]             beat_valid_i,
    input  logic     [   NP-1:0][LINE_W-1:0] beat_line_i,
    input  logic     [BANKS-1:0]             written_valid_i,
    input  logic     [BANKS-1:0][LINE_W-1:0] written_line_i,

    // one-cycle done pulse, results held until the next start
    output logic [SLOTS-1:0]         done_o,
    output logic [SLOTS-1:0]         dirty_o,
    output logic [SLOTS-1:0]         owned_o,
    output logic [SLOTS-1:0][NP-1:0] gone_o,
    output logic [SLOTS-1:0]         poison_o,
    output logic [SLOTS-1:0]         stray_o,

    // lines poisoned for a fenced owner, one per cycle
    output logic                   poison_valid_o,
    output logic [     PEER_W-1:0] poison_peer_o,
    output logic [LINE_ADDR_W-1:0] poison_addr_o
);

  `include "acb_assert.svh"

  localparam int unsigned INDEX_W = $clog2(SLOTS);
  localparam int unsigned PICK_SIZE = (SLOTS < 64) ? SLOTS : 64;
  localparam int unsigned PICK_GROUPS = (SLOTS + PICK_SIZE - 1) / PICK_SIZE;

  logic        [SLOTS-1:0]              active_q;
  logic        [SLOTS-1:0][     NP-1:0] send_q;
  logic        [SLOTS-1:0][     NP-1:0] pending_q;
  acb_opcode_e [SLOTS-1:0]              opcode_q;
  logic        [SLOTS-1:0][        2:0] expect_q;
  logic        [SLOTS-1:0][        2:0] got_q;
  logic        [SLOTS-1:0]              dirty_q;
  logic        [SLOTS-1:0]              owned_q;
  logic        [SLOTS-1:0][     NP-1:0] gone_q;
  logic        [SLOTS-1:0]              done_q;
  logic        [SLOTS-1:0]              data_valid_q;
  logic        [SLOTS-1:0][     NP-1:0] data_link_q;
  logic        [SLOTS-1:0]              cut_q;
  logic        [SLOTS-1:0]              lost_q;
  logic        [SLOTS-1:0]              owner_valid_q;
  logic        [SLOTS-1:0][ PEER_W-1:0] owner_q;
  logic        [SLOTS-1:0]              poison_q;
  logic        [SLOTS-1:0]              report_q;
  logic        [SLOTS-1:0]              report_take;
  logic        [SLOTS-1:0][     NP-1:0] backed_q;
  logic        [SLOTS-1:0][NP-1:0][1:0] early_q;


  // snoop issue, per link
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] addr;
    acb_opcode_e            opcode;
  } send_view_t;

  send_view_t  [SLOTS-1:0]              send_view;
  logic        [   NP-1:0][  SLOTS-1:0] want_send;
  logic        [   NP-1:0]              pick_send_valid;
  logic        [   NP-1:0][INDEX_W-1:0] pick_send;
  logic        [   NP-1:0][  SLOTS-1:0] pick_send_onehot;
  logic        [   NP-1:0][  SLOTS-1:0] pick_send_held;
  logic        [   NP-1:0][PICK_GROUPS-1:0] pick_send_group;
  logic        [   NP-1:0]              take_send;
  logic        [   NP-1:0]              snoop_valid_q;
  acb_msg_t    [   NP-1:0]              snoop_msg_q;

  // answers and beats a peer may send
  logic [          NP-1:0]         answer_named;
  logic [          NP-1:0]         answer_state_ok;
  logic [          NP-1:0]         answer_ok;
  logic [          NP-1:0]         link_idle_q;
  logic [          NP-1:0]         link_state_err_q;
  logic [(1<<INDEX_W)-1:0][NP-1:0] pending_pad;
  logic [(1<<INDEX_W)-1:0]         shared_pad;

  // padded to the index range, so an answer naming no slot reads zeros
  always_comb begin
    pending_pad            = '0;
    pending_pad[SLOTS-1:0] = pending_q;
    shared_pad             = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      shared_pad[slot] = (opcode_q[slot] == OP_SNP_SHARED);
    end
  end

  // SNP_SHARED may leave O, S or I, and SNP_UNIQUE and SNP_INV only I
  always_comb begin
    for (int unsigned link = 0; link < NP; link++) begin
      logic [INDEX_W-1:0] index;
      acb_state_e         state;
      index = INDEX_W'(link_rsp_msg_i[link].txn[TXN_INDEX_W-1:0]);
      state = link_rsp_msg_i[link].state;
      answer_named[link] = (32'(link_rsp_msg_i[link].txn[TXN_INDEX_W-1:0]) < SLOTS)
                           && pending_pad[index][link];
      answer_state_ok[link] = (state == ST_I)
                              || (shared_pad[index] && ((state == ST_S) || (state == ST_O)));
      answer_ok[link] = answer_named[link] && answer_state_ok[link];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_idle_q      <= '0;
      link_state_err_q <= '0;
    end else begin
      link_idle_q      <= link_rsp_valid_i & ~answer_named;
      link_state_err_q <= link_rsp_valid_i & answer_named & ~answer_state_ok;
    end
  end

  assign link_idle_o      = link_idle_q;
  assign link_state_err_o = link_state_err_q;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      send_view[slot] = '{addr: slot_addr_i[slot], opcode: opcode_q[slot]};
    end
  end

  for (genvar link = 0; link < NP; link++) begin : g_link
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_want
      assign want_send[link][slot] = send_q[slot][link];
    end

    acb_rr_pick_staged #(
        .N(SLOTS)
    ) u_send_pick (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .want_i  (want_send[link]),
        .take_i  (take_send[link]),
        .valid_o (pick_send_valid[link]),
        .index_o (pick_send[link]),
        .onehot_o(pick_send_onehot[link]),
        .held_o  (pick_send_held[link]),
        .group_o (pick_send_group[link])
    );

    assign take_send[link] = pick_send_valid[link]
                             && (!snoop_valid_q[link] || link_snp_ready_i[link]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snoop_valid_q[link] <= 1'b0;
      end else if (take_send[link]) begin
        snoop_valid_q[link] <= 1'b1;
      end else if (link_snp_ready_i[link]) begin
        snoop_valid_q[link] <= 1'b0;
      end
    end

    send_view_t send;

    acb_staged_mux #(
        .T(send_view_t),
        .N(SLOTS)
    ) u_send_read (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .held_i (pick_send_held[link]),
        .group_i(pick_send_group[link]),
        .data_i (send_view),
        .data_o (send)
    );

    always_ff @(posedge clk_i) begin
      if (take_send[link]) begin
        snoop_msg_q[link]            <= '0;
        snoop_msg_q[link].opcode     <= send.opcode;
        snoop_msg_q[link].txn        <= {UNIT_SNP, SLICE, TXN_INDEX_W'(pick_send[link])};
        snoop_msg_q[link].addr       <= send.addr;
        snoop_msg_q[link].src_socket <= socket_id_i;
        snoop_msg_q[link].dst_socket <= socket_of(socket_id_i, PEER_W'(link), 3'(NUM_SOCKETS));
      end
    end

    assign link_snp_valid_o[link] = snoop_valid_q[link];
    assign link_snp_msg_o[link]   = snoop_msg_q[link];
  end

  // beats are counted a cycle after they are written
  logic [BANKS-1:0]             written_valid_q;
  logic [BANKS-1:0][LINE_W-1:0] written_line_q;
  logic [   NP-1:0]             beat_valid_q;
  logic [   NP-1:0][LINE_W-1:0] beat_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= '0;
      written_line_q  <= '0;
      beat_valid_q    <= '0;
      beat_line_q     <= '0;
    end else begin
      written_valid_q <= written_valid_i;
      written_line_q  <= written_line_i;
      beat_valid_q    <= beat_valid_i;
      beat_line_q     <= beat_line_i;
    end
  end

  // snoops handed to the packer and not answered in full
  logic [SLOTS-1:0]                            timer_wait;
  logic [SLOTS-1:0][$clog2(WAIT_CLASSES)-1:0]  timer_class;
  logic [SLOTS-1:0][NP-1:0]                    timer_peers;
  logic [SLOTS-1:0]                            snoop_wait;
  logic [SLOTS-1:0][NP-1:0]                    expire_peers;
  logic [SLOTS-1:0]                            timer_expire;

  acb_cnt_timer #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .N          (SLOTS),
      .UNIT       (UNIT_SNP),
      .SLICE      (SLICE)
  ) u_timer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (step_i),
      .steps_i       (steps_i),
      .wait_i        (timer_wait),
      .class_i       (timer_class),
      .restart_i     (start_i),
      .peers_i       (expire_peers),
      .addr_i        (slot_addr_i),
      .expire_valid_o(expire_valid_o),
      .expire_peers_o(expire_peers_o),
      .expire_addr_o (expire_addr_o),
      .expire_txn_o  (expire_txn_o),
      .expire_entry_o(timer_expire)
  );

  assign hn_expire_o = timer_expire & ~snoop_wait & hn_wait_i;

  // gather
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_gather
    logic [NP-1:0] answered;
    logic [NP-1:0] answered_data;
    logic [NP-1:0] answered_gone;
    logic [NP-1:0] early_beat;
    logic [   2:0] early_count;
    logic [   1:0] data_count;
    logic [   1:0] beat_count;
    logic          answered_dirty;
    logic          answered_owned;
    logic [NP-1:0] sent;
    logic          complete;
    logic          data_live;
    logic          beats_done;
    logic          data_fenced;
    logic [NP-1:0] fenced_pending;
    logic          data_answer;
    logic [NP-1:0] data_link;
    logic [NP-1:0] owner_bit;
    logic          poison_new;

    always_comb begin
      answered       = '0;
      answered_data  = '0;
      answered_gone  = '0;
      data_count     = '0;
      answered_dirty = 1'b0;
      answered_owned = 1'b0;
      data_answer    = 1'b0;
      data_link      = '0;
      for (int unsigned link = 0; link < NP; link++) begin
        if (link_rsp_valid_i[link] && answer_ok[link]
            && (link_rsp_msg_i[link].txn[TXN_INDEX_W-1:0] == TXN_INDEX_W'(slot))) begin
          answered[link] = 1'b1;
          if (link_rsp_msg_i[link].data_follows) begin
            data_count          = data_count + 1'b1;
            data_answer         = 1'b1;
            data_link           = NP'(1) << link;
            answered_data[link] = 1'b1;
          end
          if (link_rsp_msg_i[link].data_follows && link_rsp_msg_i[link].dirty) begin
            answered_dirty = 1'b1;
          end
          if (link_rsp_msg_i[link].state == ST_O) begin
            answered_owned = 1'b1;
          end
          if (link_rsp_msg_i[link].state == ST_I) begin
            answered_gone[link] = 1'b1;
          end
        end
      end
      beat_count = '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (written_valid_q[bank] && (written_line_q[bank] == LINE_W'(slot))) begin
          beat_count = beat_count + 1'b1;
        end
      end
      sent = '0;
      for (int unsigned link = 0; link < NP; link++) begin
        sent[link] = take_send[link] && pick_send_onehot[link][slot];
      end
      early_beat  = '0;
      early_count = '0;
      for (int unsigned link = 0; link < NP; link++) begin
        early_beat[link] = beat_valid_q[link] && (beat_line_q[link] == LINE_W'(slot))
                           && !backed_q[slot][link];
        early_count      = early_count + 3'(early_q[slot][link]);
      end
    end

    // A fenced peer answers nothing more. Once its answer or beats are cut off, the beat count
    // only waits for data from a live peer.
    assign fenced_pending = pending_q[slot] & fence_i;
    assign data_fenced = data_valid_q[slot] && ((data_link_q[slot] & fence_i) != '0);
    assign data_live = data_valid_q[slot] && ((data_link_q[slot] & fence_i) == '0);
    // Beats of a peer written before its answer count once the answer announces data. Until
    // then they are held apart in early_q, so a refused or dataless answer cannot complete the
    // line with them.
    assign beats_done = (got_q[slot] == (expect_q[slot] + early_count))
                        || (cut_q[slot] && !data_live);

    // A fenced owner that still owes its answer or its beats is taken as a dirty answer of state
    // I with poisoned data. The slot completes only once the line has been reported.
    assign owner_bit = owner_valid_q[slot] ? (NP'(1) << owner_q[slot]) : '0;
    assign poison_new = active_q[slot] && !poison_q[slot]
                        && (((owner_bit & fenced_pending) != '0)
                            || (data_fenced && (got_q[slot] != expect_q[slot])
                                && ((data_link_q[slot] & owner_bit) != '0)));
    assign complete = active_q[slot] && (send_q[slot] == '0) && (pending_q[slot] == '0)
                      && beats_done && !poison_new && !report_q[slot];

    // at most two beats of a peer ahead of its answer, counting the one still in flight
    always_comb begin
      data_wait_o[slot] = '0;
      if (active_q[slot]) begin
        for (int unsigned link = 0; link < NP; link++) begin
          data_wait_o[slot][link] = pending_q[slot][link]
                                    && ((early_q[slot][link] + 2'(early_beat[link])) < 2'd2);
        end
        data_wait_o[slot] = data_wait_o[slot] | (data_valid_q[slot] ? data_link_q[slot] : '0);
      end
    end

    assign timer_peers[slot] = ((pending_q[slot] & ~send_q[slot])
                                | ((data_live && (got_q[slot] != expect_q[slot])) ? data_link_q[slot] : '0))
                               & ~fence_i;
    assign snoop_wait[slot] = active_q[slot] && (timer_peers[slot] != '0);
    assign timer_wait[slot] = snoop_wait[slot] || hn_wait_i[slot];
    assign timer_class[slot] = snoop_wait[slot] ? $clog2(WAIT_CLASSES)'(WAIT_SNOOP)
                                                : $clog2(WAIT_CLASSES)'(WAIT_HN);
    assign expire_peers[slot] = snoop_wait[slot] ? timer_peers[slot] : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[slot]  <= 1'b0;
        data_valid_q[slot] <= 1'b0;
        data_link_q[slot]  <= '0;
        cut_q[slot]        <= 1'b0;
        lost_q[slot]       <= 1'b0;
        send_q[slot]    <= '0;
        pending_q[slot] <= '0;
        done_q[slot]    <= 1'b0;
        expect_q[slot]  <= '0;
        got_q[slot]     <= '0;
        poison_q[slot]  <= 1'b0;
        report_q[slot]  <= 1'b0;
        backed_q[slot]  <= '0;
        early_q[slot]   <= '0;
      end else begin
        done_q[slot] <= complete;
        if (poison_new) begin
          poison_q[slot] <= 1'b1;
          report_q[slot] <= 1'b1;
        end else if (report_take[slot]) begin
          report_q[slot] <= 1'b0;
        end
        if (start_i[slot]) begin
          data_valid_q[slot] <= 1'b0;
          cut_q[slot]        <= 1'b0;
          lost_q[slot]       <= 1'b0;
          poison_q[slot]     <= 1'b0;
          active_q[slot]  <= 1'b1;
          send_q[slot]    <= start_peers_i[slot] & ~fence_i;
          pending_q[slot] <= start_peers_i[slot];
          expect_q[slot]  <= '0;
          got_q[slot]     <= '0;
          backed_q[slot]  <= '0;
          early_q[slot]   <= '0;
        end else begin
          if (complete) begin
            active_q[slot] <= 1'b0;
          end
          send_q[slot]    <= send_q[slot] & ~sent & ~fence_i;
          pending_q[slot] <= pending_q[slot] & ~answered & ~fence_i;
          if (data_answer) begin
            data_valid_q[slot] <= 1'b1;
            data_link_q[slot]  <= data_link;
          end
          if (active_q[slot] && ((fenced_pending != '0) || data_fenced)) begin
            cut_q[slot] <= 1'b1;
          end
          if (active_q[slot] && data_fenced && (got_q[slot] != expect_q[slot])) begin
            lost_q[slot] <= 1'b1;
          end
          expect_q[slot]  <= expect_q[slot] + {data_count, 1'b0};
          backed_q[slot]  <= backed_q[slot] | answered_data;
          for (int unsigned link = 0; link < NP; link++) begin
            if (answered_data[link]) begin
              early_q[slot][link] <= '0;
            end else if (early_beat[link]) begin
              early_q[slot][link] <= early_q[slot][link] + 2'd1;
            end
          end
          if (active_q[slot]) begin
            got_q[slot] <= got_q[slot] + 3'(beat_count);
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (start_i[slot]) begin
        opcode_q[slot]      <= start_opcode_i[slot];
        dirty_q[slot]       <= 1'b0;
        owned_q[slot]       <= 1'b0;
        gone_q[slot]        <= '0;
        owner_valid_q[slot] <= start_owner_valid_i[slot]
                               && ((start_peers_i[slot] & (NP'(1) << start_owner_i[slot])) != '0);
        owner_q[slot]       <= start_owner_i[slot];
      end else begin
        dirty_q[slot] <= dirty_q[slot] || answered_dirty;
        owned_q[slot] <= owned_q[slot] || answered_owned;
        gone_q[slot]  <= gone_q[slot] | answered_gone | (pending_q[slot] & fence_i)
                         | (poison_new ? owner_bit : '0);
      end
    end

`ifndef SYNTHESIS
    `ACB_ASSERT(response_matches_snoop, (answered & ~pending_q[slot]) == '0)
    `ACB_ASSERT(kept_copy_only_after_shared,
                ((answered & ~answered_gone) != '0) |-> (opcode_q[slot] == OP_SNP_SHARED))
    `ACB_ASSERT(no_start_while_active, start_i[slot] |-> !active_q[slot])
    // tracker slots share their line with the tracker, which checks its own beats
    if (slot >= SHARED) begin : g_own_beats
      `ACB_ASSERT(no_beat_for_idle_slot, (beat_count != '0) |-> active_q[slot])
    end
    `ACB_ASSERT(beats_bounded, got_q[slot] <= 3'd6)
    for (genvar link = 0; link < NP; link++) begin : g_early
      `ACB_ASSERT(early_bounded, early_q[slot][link] != 2'd3)
    end
    `ACB_ASSERT(report_while_active, report_q[slot] |-> active_q[slot])
`endif
  end

  // a poisoned owner gave up the line
  assign done_o   = done_q;
  assign dirty_o  = (dirty_q & ~lost_q) | poison_q;
  assign owned_o  = owned_q & ~poison_q;
  assign gone_o   = gone_q;
  assign poison_o = poison_q;

  // beats of a peer that never announced them
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_stray
    assign stray_o[slot] = (early_q[slot] != '0);
  end

  // poison reports
  logic                   report_valid;
  logic [      SLOTS-1:0] report_onehot;
  logic [      SLOTS-1:0] report_held;
  logic [PICK_GROUPS-1:0] report_group;
  logic [     PEER_W-1:0] report_peer_d;
  logic [LINE_ADDR_W-1:0] report_addr_d;
  logic                   report_valid_q;
  logic [     PEER_W-1:0] report_peer_q;
  logic [LINE_ADDR_W-1:0] report_addr_q;

  // the fields are read through the two stages of the pick
  // verilator lint_off PINCONNECTEMPTY
  acb_rr_pick_staged #(
      .N(SLOTS)
  ) u_report_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (report_q),
      .take_i  (report_valid),
      .valid_o (report_valid),
      .index_o (),
      .onehot_o(report_onehot),
      .held_o  (report_held),
      .group_o (report_group)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign report_take = report_onehot & {SLOTS{report_valid}};

  acb_staged_mux #(
      .T(logic [LINE_ADDR_W-1:0]),
      .N(SLOTS)
  ) u_report_addr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (report_held),
      .group_i(report_group),
      .data_i (slot_addr_i),
      .data_o (report_addr_d)
  );

  acb_staged_mux #(
      .T(logic [PEER_W-1:0]),
      .N(SLOTS)
  ) u_report_peer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (report_held),
      .group_i(report_group),
      .data_i (owner_q),
      .data_o (report_peer_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= report_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_valid) begin
      report_peer_q <= report_peer_d;
      report_addr_q <= report_addr_d;
    end
  end

  assign poison_valid_o = report_valid_q;
  assign poison_peer_o  = report_peer_q;
  assign poison_addr_o  = report_addr_q;

`ifndef SYNTHESIS
  for (genvar link = 0; link < NP; link++) begin : g_check_link
    `ACB_ASSERT(snoop_held,
                link_snp_valid_o[link] && !link_snp_ready_i[link]
                |=> link_snp_valid_o[link] && $stable(
                    link_snp_msg_o[link]
                ))
    `ACB_ASSERT(snoop_answer_kind,
                link_rsp_valid_i[link] |-> (link_rsp_msg_i[link].opcode == OP_SNP_RESP))
  end
`endif

endmodule
