module acb_icb
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned SENT_PORTS = (NUM_SOCKETS - 1) * FLIT_SLOTS,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned SLOT_W = $clog2(DEPTH),
    localparam int unsigned SOURCES = 1 << ORD_SRC_W
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // one ordered request at admission, answered in the same cycle
    input  logic                 req_valid_i,
    input  logic                 req_fence_i,
    input  logic                 req_error_i,
    input  logic [   PEER_W-1:0] req_peer_i,
    input  logic [  SLICE_W-1:0] req_slice_i,
    input  logic [  AGENT_W-1:0] req_agent_i,
    input  logic [ORD_SRC_W-1:0] req_src_i,
    input  logic [ORD_SEQ_W-1:0] req_seq_i,
    input  logic [    TXN_W-1:0] req_txn_i,
    input  logic                 req_granted_i,
    input  logic                 req_entry_ok_i,
    output logic                 req_accept_o,
    output logic                 req_order_retry_o,
    output logic                 req_entry_retry_o,
    output logic                 req_stale_o,
    output logic                 req_hold_o,
    output logic [   SLOT_W-1:0] req_slot_o,
    output logic [ORD_SEQ_W-1:0] req_number_o,

    // writes at every admission check, retried once their predecessor is late without being shown
    input  logic [NP-1:0]                wait_valid_i,
    input  logic [NP-1:0][ORD_SRC_W-1:0] wait_src_i,
    input  logic [NP-1:0][ORD_SEQ_W-1:0] wait_seq_i,
    input  logic [NP-1:0][   PEER_W-1:0] wait_peer_i,
    input  logic [NP-1:0][  SLICE_W-1:0] wait_slice_i,
    output logic [NP-1:0]                wait_retry_o,

    // order grants, and the sources whose reservation holds a slot only
    input  logic [NUM_SLICES-1:0][NP-1:0] can_alloc_i,
    input  logic                          grant_room_i,
    output logic                          grant_valid_o,
    output logic                          grant_write_o,
    output logic [   AGENT_W-1:0]         grant_agent_o,
    output logic [ ORD_SRC_W-1:0]         grant_src_o,
    output logic [ ORD_SEQ_W-1:0]         grant_seq_o,
    output logic [    PEER_W-1:0]         grant_peer_o,
    output logic [   SLICE_W-1:0]         grant_slice_o,
    output logic                          grant_entry_o,
    output logic [   SOURCES-1:0]         slot_only_o,

    // completions of ordered writes from the requester trackers
    input logic              comp_valid_i,
    input logic [SLOT_W-1:0] comp_slot_i,
    input logic              comp_error_i,

    // slot contents for the write's WR_GO
    input  logic [   SLOT_W-1:0] lookup_slot_i,
    output logic [    TXN_W-1:0] lookup_txn_o,
    output logic [  AGENT_W-1:0] lookup_agent_o,
    output logic [ORD_SRC_W-1:0] lookup_src_o,
    output logic [ORD_SEQ_W-1:0] lookup_seq_o,

    // ordered writes entering the links, one port per link and flit slot
    input logic [SENT_PORTS-1:0]                sent_valid_i,
    input logic [SENT_PORTS-1:0][ORD_SRC_W-1:0] sent_src_i,

    // completions to the die in stamp order
    output logic     rel_valid_o,
    output acb_msg_t rel_msg_o,
    input  logic     rel_ready_i,

    // a write ended by the routing check leaves for the die
    output logic rel_route_err_o
);

  `include "acb_assert.svh"

  localparam int unsigned WINDOW = 32;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);
  localparam int unsigned CLASSES = NP + 1;
  localparam int unsigned CLASS_W = $clog2(CLASSES);
  localparam int unsigned KIND_W = 1 + SLICE_W;
  localparam int unsigned FLOOR = DEPTH / (2 * NP);
  localparam int unsigned CAP = DEPTH - (NP - 1) * FLOOR;
  localparam int unsigned POOL = DEPTH - NP * FLOOR;
  localparam int unsigned HALF = DEPTH / 2;
  localparam int unsigned OUT_W = $clog2(WINDOW + 1);
  localparam int unsigned REL_DEPTH = 2;
  localparam int unsigned SEND_WAIT = 16;
  localparam int unsigned SEND_WAIT_W = $clog2(SEND_WAIT + 1);

  // source state
  logic       [  SOURCES-1:0][  ORD_SEQ_W-1:0]                expect_q;
  logic       [  SOURCES-1:0][    AGENT_W-1:0]                agent_q;
  logic       [  SOURCES-1:0]                                 reserved_q;
  logic       [  SOURCES-1:0][     SLOT_W-1:0]                reserved_slot_q;
  logic       [  SOURCES-1:0]                                 slot_only_q;
  logic       [  SOURCES-1:0][      OUT_W-1:0]                outstanding_q;
  logic       [  SOURCES-1:0][     PEER_W-1:0]                home_q;
  logic       [  SOURCES-1:0]                                 unsent_q;
  logic       [  SOURCES-1:0]                                 pending;
  logic       [  SOURCES-1:0][SEND_WAIT_W-1:0]                unsent_age_q;
  logic       [  SOURCES-1:0]                                 listed_q;
  logic       [  SOURCES-1:0][     SLOT_W-1:0]                first_q;
  logic       [  SOURCES-1:0][     SLOT_W-1:0]                last_q;
  logic       [  SOURCES-1:0]                                 failed_q;
  logic       [  SOURCES-1:0][         NP-1:0][ORD_SEQ_W-1:0] number_q;

  // order retry records, by source and stamp
  logic       [  SOURCES-1:0][     WINDOW-1:0]                record_q;
  logic       [  SOURCES-1:0][     WINDOW-1:0][   PEER_W-1:0] record_peer_q;
  logic       [  SOURCES-1:0][     WINDOW-1:0][   KIND_W-1:0] record_kind_q;

  // copy of the record at each source's expected stamp
  logic       [  SOURCES-1:0]                                 head_record_q;
  logic       [  SOURCES-1:0][     PEER_W-1:0]                head_peer_q;
  logic       [  SOURCES-1:0][     KIND_W-1:0]                head_kind_q;
  logic       [  SOURCES-1:0]                                 head_record_d;
  logic       [  SOURCES-1:0][     PEER_W-1:0]                head_peer_d;
  logic       [  SOURCES-1:0][     KIND_W-1:0]                head_kind_d;

  // slots
  logic       [    DEPTH-1:0][  ORD_SRC_W-1:0]                slot_src_q;
  logic       [    DEPTH-1:0][  ORD_SEQ_W-1:0]                slot_seq_q;
  logic       [    DEPTH-1:0][      TXN_W-1:0]                slot_txn_q;
  logic       [    DEPTH-1:0][    AGENT_W-1:0]                slot_agent_q;
  logic       [    DEPTH-1:0][    CLASS_W-1:0]                slot_class_q;
  logic       [    DEPTH-1:0][     SLOT_W-1:0]                slot_next_q;
  logic       [    DEPTH-1:0]                                 slot_fence_q;
  logic       [    DEPTH-1:0]                                 slot_done_q;
  logic       [    DEPTH-1:0]                                 slot_error_q;
  logic       [    DEPTH-1:0]                                 slot_route_q;
  logic       [    DEPTH-1:0]                                 slot_first_q;

  // request decision
  logic       [ORD_SRC_W-1:0]                                 src;
  logic       [ORD_SEQ_W-1:0]                                 distance;
  logic       [  CLASS_W-1:0]                                 req_class;
  logic                                                       req_write;
  logic                                                       slot_free;
  logic                                                       use_reserved;
  logic                                                       other_home;
  logic                                                       send_late;
  logic                                                       record_push;
  logic       [   KIND_W-1:0]                                 push_kind;
  logic                                                       take_slot;
  logic       [   SLOT_W-1:0]                                 new_slot;
  logic       [   SLOT_W-1:0]                                 accept_slot;

  // slot pool
  acb_quota_t [  CLASSES-1:0]                                 slot_quota;
  logic       [  CLASSES-1:0]                                 slot_can;
  // verilator lint_off UNUSEDSIGNAL
  logic       [  CLASSES-1:0][  QOS_CNT_W-1:0]                slot_used;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                       alloc_valid;
  logic       [  CLASS_W-1:0]                                 alloc_class;
  logic       [  CLASSES-1:0][            0:0]                free_count;
  logic       [     SLOT_W:0]                                 fresh_q;
  logic                                                       free_empty;
  logic       [   SLOT_W-1:0]                                 free_head;

  // order grants
  logic       [  SOURCES-1:0]                                 grant_candidate;
  logic       [  SOURCES-1:0]                                 grant_entry;
  logic       [ORD_SRC_W-1:0]                                 grant_src;
  logic       [ WINDOW_W-1:0]                                 grant_index;
  logic       [   KIND_W-1:0]                                 grant_kind;
  logic       [  CLASS_W-1:0]                                 grant_class;

  // release
  logic       [    DEPTH-1:0]                                 ready_slot;
  logic       [          1:0]                                 half_found;
  logic       [          1:0][     SLOT_W-2:0]                half_index;
  logic                                                       release_last_q;
  logic                                                       release_go;
  logic       [   SLOT_W-1:0]                                 release_slot;
  logic       [ORD_SRC_W-1:0]                                 release_src;
  logic                                                       release_ends;
  acb_msg_t                                                   release_msg;
  logic                                                       rel_full;
  logic                                                       rel_empty;

  // record kind: a write keeps its slice in the upper bits
  localparam logic [KIND_W-1:0] KIND_FENCE = {SLICE_W'(0), 1'b1};
  localparam logic [KIND_W-1:0] KIND_ERROR = {SLICE_W'(1), 1'b1};

  assign push_kind = req_fence_i ? KIND_FENCE :
                     req_error_i ? KIND_ERROR :
                     {req_slice_i, 1'b0};

  // slot quotas: a floor per home, fences and routing errors in the shared pool
  for (genvar c = 0; c < CLASSES; c++) begin : g_quota
    if (c < NP) begin : g_home
      assign slot_quota[c].floor = QOS_CNT_W'(FLOOR);
      assign slot_quota[c].cap   = QOS_CNT_W'(CAP);
    end else begin : g_shared
      assign slot_quota[c].floor = '0;
      assign slot_quota[c].cap   = QOS_CNT_W'(POOL);
    end
  end

  acb_qos #(
      .CLASSES (CLASSES),
      .ENTRIES (DEPTH),
      .FREE_W  (1),
      .WEIGHTED(1'b0)
  ) u_slot_qos (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .quota_i      (slot_quota),
      .weight_i     ('0),
      .request_i    ('0),
      .alloc_valid_i(alloc_valid),
      .alloc_class_i(alloc_class),
      .free_count_i (free_count),
      .can_alloc_o  (slot_can),
      .used_o       (slot_used)
  );

  // free slots, fresh ones first after reset
  assign new_slot = (32'(fresh_q) < DEPTH) ? SLOT_W'(fresh_q) : free_head;

  // verilator lint_off PINCONNECTEMPTY
  acb_fifo #(
      .T    (logic [SLOT_W-1:0]),
      .DEPTH(DEPTH)
  ) u_free_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (release_go),
      .data_i (release_slot),
      .full_o (),
      .pop_i  (alloc_valid && (32'(fresh_q) == DEPTH)),
      .data_o (free_head),
      .empty_o(free_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // A write to a fenced home completes without entering the link, so its successor must stop
  // waiting once nothing of the source is outstanding.
  for (genvar s = 0; s < SOURCES; s++) begin : g_pending
    assign pending[s] = unsent_q[s] && (outstanding_q[s] != '0);
  end

  // request decision
  assign src       = req_src_i;
  assign distance  = req_seq_i - expect_q[src];
  assign req_write = !req_fence_i && !req_error_i;
  assign req_class = req_write ? CLASS_W'(req_peer_i) : CLASS_W'(NP);

  // classes padded to a power of two, so a peer number past the last never finds a slot
  localparam int unsigned CLASS_SPAN = 1 << CLASS_W;

  logic [CLASS_SPAN-1:0] slot_can_pad;

  always_comb begin
    slot_can_pad              = '0;
    slot_can_pad[CLASSES-1:0] = slot_can;
  end
  assign use_reserved = reserved_q[src] && req_granted_i;
  assign other_home   = (outstanding_q[src] != '0) && (home_q[src] != req_peer_i);

  // A write behind a pending predecessor holds its lane for at most SEND_WAIT cycles and is
  // then retried, so the lane never waits on a link out of credits.
  assign send_late    = pending[src] && (32'(unsent_age_q[src]) == SEND_WAIT);

  // An order grant takes the slot pool first, so a request that needs a new slot in that
  // cycle holds for a cycle instead of being retried.
  assign slot_free    = slot_can_pad[req_class] && !grant_valid_o;

  always_comb begin
    req_accept_o      = 1'b0;
    req_order_retry_o = 1'b0;
    req_entry_retry_o = 1'b0;
    req_stale_o       = 1'b0;
    req_hold_o        = 1'b0;
    take_slot         = 1'b0;
    if (req_valid_i) begin
      if (32'(distance) >= WINDOW) begin
        req_stale_o = 1'b1;
      end else if (distance != '0) begin
        req_order_retry_o = 1'b1;
      end else if (use_reserved) begin
        if (!req_write || req_entry_ok_i) begin
          req_accept_o = 1'b1;
        end else if (slot_only_q[src]) begin
          req_entry_retry_o = 1'b1;
        end else begin
          req_hold_o = 1'b1;
        end
      end else if (!slot_can_pad[req_class]) begin
        req_order_retry_o = 1'b1;
      end else if (!slot_free) begin
        req_hold_o = 1'b1;
      end else if (!req_write) begin
        req_accept_o = 1'b1;
        take_slot    = 1'b1;
      end else if (other_home) begin
        req_order_retry_o = 1'b1;
      end else if (send_late) begin
        req_order_retry_o = 1'b1;
      end else if (pending[src]) begin
        req_hold_o = 1'b1;
      end else if (!req_entry_ok_i) begin
        req_entry_retry_o = 1'b1;
        take_slot         = 1'b1;
      end else begin
        req_accept_o = 1'b1;
        take_slot    = 1'b1;
      end
    end
  end

  assign record_push = req_order_retry_o;

  // Every outcome of a write whose source is late is an order retry, unless its stamp is too far
  // off, so it needs no turn at the buffer and leaves its lane SEND_WAIT cycles after the
  // predecessor's acceptance.
  always_comb begin
    for (int unsigned l = 0; l < NP; l++) begin
      logic [ORD_SEQ_W-1:0] wait_distance;
      wait_distance = wait_seq_i[l] - expect_q[wait_src_i[l]];
      wait_retry_o[l] = wait_valid_i[l] && pending[wait_src_i[l]]
                     && (32'(unsent_age_q[wait_src_i[l]]) == SEND_WAIT)
                     && (32'(wait_distance) < WINDOW);
    end
  end

  assign accept_slot = use_reserved ? reserved_slot_q[src] : new_slot;
  assign req_slot_o  = accept_slot;
  always_comb begin
    req_number_o = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (32'(req_peer_i) == p) begin
        req_number_o = number_q[src][p];
      end
    end
  end

  // order grants, sources in turn
  always_comb begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      logic [ PEER_W-1:0] peer;
      logic [ KIND_W-1:0] kind;
      logic [SLICE_W-1:0] slice;
      logic               allowed;
      logic               entry;
      peer    = head_peer_q[s];
      kind    = head_kind_q[s];
      slice   = kind[KIND_W-1:1];
      allowed = 1'b0;
      entry   = 1'b0;
      if (kind[0]) begin
        allowed = slot_can[NP];
      end else begin
        for (int unsigned p = 0; p < NP; p++) begin
          if (32'(peer) == p) begin
            allowed = slot_can[p] && !pending[s]
                   && ((outstanding_q[s] == '0) || (home_q[s] == peer));
            entry = can_alloc_i[slice][p];
          end
        end
      end
      grant_candidate[s] = head_record_q[s] && !reserved_q[s] && allowed && grant_room_i;
      grant_entry[s]     = entry;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_rr_arb #(
      .N(SOURCES)
  ) u_grant_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (grant_candidate),
      .grant_o      (),
      .grant_index_o(grant_src),
      .advance_i    (1'b1)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign grant_valid_o = (grant_candidate != '0);
  assign grant_index = expect_q[grant_src][WINDOW_W-1:0];
  assign grant_kind = head_kind_q[grant_src];
  assign grant_write_o = !grant_kind[0];
  assign grant_class = grant_write_o ? CLASS_W'(head_peer_q[grant_src]) : CLASS_W'(NP);
  assign grant_agent_o = agent_q[grant_src];
  assign grant_src_o = grant_src;
  assign grant_seq_o = expect_q[grant_src];
  assign grant_peer_o = head_peer_q[grant_src];
  assign grant_slice_o = grant_write_o ? grant_kind[KIND_W-1:1] : '0;
  assign grant_entry_o = grant_write_o && grant_entry[grant_src];
  assign slot_only_o = slot_only_q;

  // one slot taken per cycle
  always_comb begin
    if (grant_valid_o) begin
      alloc_valid = 1'b1;
      alloc_class = grant_class;
    end else begin
      alloc_valid = take_slot;
      alloc_class = req_class;
    end
  end

  // source state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q      <= '0;
      reserved_q    <= '0;
      slot_only_q   <= '0;
      outstanding_q <= '0;
      unsent_q      <= '0;
      unsent_age_q  <= '0;
      listed_q      <= '0;
      failed_q      <= '0;
      number_q      <= '0;
      record_q      <= '0;
      fresh_q       <= '0;
    end else begin
      if (alloc_valid && (32'(fresh_q) < DEPTH)) begin
        fresh_q <= fresh_q + 1'b1;
      end

      for (int unsigned s = 0; s < SOURCES; s++) begin
        if (pending[s] && (32'(unsent_age_q[s]) != SEND_WAIT)) begin
          unsent_age_q[s] <= unsent_age_q[s] + 1'b1;
        end
      end

      for (int unsigned k = 0; k < SENT_PORTS; k++) begin
        if (sent_valid_i[k]) begin
          unsent_q[sent_src_i[k]] <= 1'b0;
        end
      end

      if (comp_valid_i) begin
        outstanding_q[slot_src_q[comp_slot_i]] <= outstanding_q[slot_src_q[comp_slot_i]] - 1'b1;
      end

      if (grant_valid_o) begin
        reserved_q[grant_src]            <= 1'b1;
        slot_only_q[grant_src]           <= grant_write_o && !grant_entry_o;
        record_q[grant_src][grant_index] <= 1'b0;
      end

      if (record_push) begin
        record_q[src][req_seq_i[WINDOW_W-1:0]] <= 1'b1;
      end
      for (int unsigned l = 0; l < NP; l++) begin
        if (wait_retry_o[l]) begin
          record_q[wait_src_i[l]][wait_seq_i[l][WINDOW_W-1:0]] <= 1'b1;
        end
      end

      if (req_entry_retry_o) begin
        reserved_q[src]  <= 1'b1;
        slot_only_q[src] <= 1'b0;
      end

      if (req_accept_o) begin
        expect_q[src]    <= expect_q[src] + 1'b1;
        reserved_q[src]  <= 1'b0;
        slot_only_q[src] <= 1'b0;
        if (req_write) begin
          unsent_q[src]     <= 1'b1;
          unsent_age_q[src] <= '0;
          for (int unsigned p = 0; p < NP; p++) begin
            if (32'(req_peer_i) == p) begin
              number_q[src][p] <= req_number_o + 1'b1;
            end
          end
          outstanding_q[src]         <= outstanding_q[src] + 1'b1
                                      - OUT_W'(comp_valid_i && (slot_src_q[comp_slot_i] == src));
        end
      end

      // lists of held completions in stamp order
      if (release_go && release_ends) begin
        listed_q[release_src] <= 1'b0;
      end
      if (req_accept_o) begin
        listed_q[src] <= 1'b1;
      end

      if (release_go) begin
        if (slot_fence_q[release_slot]) begin
          failed_q[release_src] <= 1'b0;
        end else if (slot_error_q[release_slot]) begin
          failed_q[release_src] <= 1'b1;
        end
      end
    end
  end

  // The copy takes every write of the record at the stamp that is expected after this cycle, in
  // the same order as the record itself, so the order grant needs no read of the window. Both
  // stamps that can be expected next are prepared, and the late acceptance only picks one.
  always_comb begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      logic [1:0]             record;
      logic [1:0][PEER_W-1:0] peer;
      logic [1:0][KIND_W-1:0] kind;
      logic                   moves;
      for (int unsigned step = 0; step < 2; step++) begin
        logic [WINDOW_W-1:0] index;
        index        = expect_q[s][WINDOW_W-1:0] + WINDOW_W'(step);
        record[step] = record_q[s][index];
        peer[step]   = record_peer_q[s][index];
        kind[step]   = record_kind_q[s][index];

        if ((step == 0) && grant_valid_o && (32'(grant_src) == s)) begin
          record[step] = 1'b0;
        end

        if (record_push && (32'(src) == s) && (req_seq_i[WINDOW_W-1:0] == index)) begin
          record[step] = 1'b1;
          peer[step]   = req_peer_i;
          kind[step]   = push_kind;
        end

        for (int unsigned l = 0; l < NP; l++) begin
          if (wait_retry_o[l] && (32'(wait_src_i[l]) == s)
              && (wait_seq_i[l][WINDOW_W-1:0] == index)) begin
            record[step] = 1'b1;
            peer[step]   = wait_peer_i[l];
            kind[step]   = {wait_slice_i[l], 1'b0};
          end
        end
      end

      moves            = req_accept_o && (32'(src) == s);
      head_record_d[s] = record[moves];
      head_peer_d[s]   = peer[moves];
      head_kind_d[s]   = kind[moves];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_record_q <= '0;
    end else begin
      head_record_q <= head_record_d;
    end
  end

  always_ff @(posedge clk_i) begin
    head_peer_q <= head_peer_d;
    head_kind_q <= head_kind_d;
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      agent_q[src] <= req_agent_i;
    end
    if (grant_valid_o) begin
      reserved_slot_q[grant_src] <= new_slot;
    end
    if (req_entry_retry_o && take_slot) begin
      reserved_slot_q[src] <= new_slot;
    end
    if (record_push) begin
      record_peer_q[src][req_seq_i[WINDOW_W-1:0]] <= req_peer_i;
      record_kind_q[src][req_seq_i[WINDOW_W-1:0]] <= push_kind;
    end
    for (int unsigned l = 0; l < NP; l++) begin
      if (wait_retry_o[l]) begin
        record_peer_q[wait_src_i[l]][wait_seq_i[l][WINDOW_W-1:0]] <= wait_peer_i[l];
        record_kind_q[wait_src_i[l]][wait_seq_i[l][WINDOW_W-1:0]] <= {wait_slice_i[l], 1'b0};
      end
    end
    if (req_accept_o && req_write) begin
      home_q[src] <= req_peer_i;
    end
    if (req_accept_o) begin
      if (!listed_q[src] || (release_go && release_ends && (release_src == src))) begin
        first_q[src] <= accept_slot;
      end else begin
        slot_next_q[last_q[src]] <= accept_slot;
      end
      last_q[src] <= accept_slot;
    end
    if (release_go && !release_ends) begin
      first_q[release_src] <= slot_next_q[release_slot];
    end
  end

  // slots
  always_ff @(posedge clk_i) begin
    // A reserved slot keeps the class it was taken for, even if the write then fails routing.
    if (alloc_valid) begin
      slot_class_q[new_slot] <= alloc_class;
    end
    if (req_accept_o) begin
      slot_src_q[accept_slot]   <= src;
      slot_seq_q[accept_slot]   <= req_seq_i;
      slot_txn_q[accept_slot]   <= req_txn_i;
      slot_agent_q[accept_slot] <= req_agent_i;
      slot_fence_q[accept_slot] <= req_fence_i;
      slot_route_q[accept_slot] <= req_error_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_done_q  <= '0;
      slot_error_q <= '0;
      slot_first_q <= '0;
    end else begin
      if (comp_valid_i) begin
        slot_done_q[comp_slot_i]  <= 1'b1;
        slot_error_q[comp_slot_i] <= comp_error_i;
      end
      if (release_go) begin
        slot_first_q[release_slot] <= 1'b0;
        if (!release_ends) begin
          slot_first_q[slot_next_q[release_slot]] <= 1'b1;
        end
      end
      if (req_accept_o) begin
        slot_done_q[accept_slot]  <= !req_write;
        slot_error_q[accept_slot] <= req_error_i;
        if (!listed_q[src] || (release_go && release_ends && (release_src == src))) begin
          slot_first_q[accept_slot] <= 1'b1;
        end
      end
    end
  end

  // release, the two halves of the slots in turn
  assign ready_slot = slot_first_q & slot_done_q;

  for (genvar h = 0; h < 2; h++) begin : g_half
    // verilator lint_off PINCONNECTEMPTY
    acb_find_first #(
        .N(HALF)
    ) u_first (
        .req_i   (ready_slot[h*HALF+:HALF]),
        .found_o (half_found[h]),
        .index_o (half_index[h]),
        .onehot_o()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  always_comb begin
    logic half;
    half         = (half_found == 2'b11) ? !release_last_q : half_found[1];
    release_go   = (half_found != '0) && !rel_full;
    release_slot = {half, half_index[half]};
  end

  assign release_src  = slot_src_q[release_slot];
  assign release_ends = (last_q[release_src] == release_slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_last_q <= 1'b0;
    end else if (release_go) begin
      release_last_q <= release_slot[SLOT_W-1];
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      free_count[c] = release_go && (32'(slot_class_q[release_slot]) == c);
    end
  end

  always_comb begin
    release_msg         = '0;
    release_msg.opcode  = OP_COMP;
    release_msg.state   = ST_I;
    release_msg.ordered = 1'b1;
    release_msg.agent   = slot_agent_q[release_slot];
    release_msg.txn     = slot_txn_q[release_slot];
    release_msg.ord_src = release_src;
    release_msg.ord_seq = slot_seq_q[release_slot];
    // Only completions of the routing check carry rtxn 0, so the others carry their slot.
    if (!slot_route_q[release_slot]) begin
      release_msg.rtxn = {UNIT_RT, SLICE_W'(0), TXN_INDEX_W'(release_slot)};
    end
    if (slot_fence_q[release_slot] ? failed_q[release_src] : slot_error_q[release_slot]) begin
      release_msg.resp = RESP_ERR;
    end else begin
      release_msg.resp = RESP_OK;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_fifo #(
      .T    (acb_msg_t),
      .DEPTH(REL_DEPTH)
  ) u_release_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (release_go),
      .data_i (release_msg),
      .full_o (rel_full),
      .pop_i  (rel_valid_o && rel_ready_i),
      .data_o (rel_msg_o),
      .empty_o(rel_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign rel_valid_o     = !rel_empty;
  assign rel_route_err_o = release_go && slot_route_q[release_slot] && !slot_fence_q[release_slot];

  // slot contents
  assign lookup_txn_o    = slot_txn_q[lookup_slot_i];
  assign lookup_agent_o  = slot_agent_q[lookup_slot_i];
  assign lookup_src_o    = slot_src_q[lookup_slot_i];
  assign lookup_seq_o    = slot_seq_q[lookup_slot_i];

`ifndef SYNTHESIS
  // next stamp to leave per source
  logic [SOURCES-1:0][ORD_SEQ_W-1:0] released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else if (release_go) begin
      released_q[release_src] <= released_q[release_src] + 1'b1;
    end
  end

  `ACB_ASSERT(release_in_stamp_order,
              release_go |-> slot_seq_q[release_slot] == released_q[release_src])
  `ACB_ASSERT(one_answer, req_valid_i |-> $onehot({req_accept_o, req_order_retry_o,
                                                   req_entry_retry_o, req_stale_o, req_hold_o}))
  `ACB_ASSERT(slot_only_when_free, alloc_valid |-> (32'(fresh_q) < DEPTH) || !free_empty)
  `ACB_ASSERT(
      completion_of_held_write,
      comp_valid_i |-> !slot_done_q[comp_slot_i] && outstanding_q[slot_src_q[comp_slot_i]] != '0)
  `ACB_ASSERT(released_head_listed,
              release_go |-> listed_q[release_src] && first_q[release_src] == release_slot)
  `ACB_ASSERT(outstanding_within_window, req_accept_o |-> 32'(outstanding_q[src]) < WINDOW)
  `ACB_ASSERT(reserved_write_after_send,
              req_valid_i && (distance == '0) && use_reserved && req_write |-> !pending[src])
  `ACB_ASSERT(slot_only_is_reserved, (slot_only_q & ~reserved_q) == '0)

  for (genvar s = 0; s < SOURCES; s++) begin : g_head_copy
    `ACB_ASSERT(head_copy_equal,
                head_record_q[s] == record_q[s][expect_q[s][WINDOW_W-1:0]]
                && (!head_record_q[s]
                    || (head_peer_q[s] == record_peer_q[s][expect_q[s][WINDOW_W-1:0]]
                        && head_kind_q[s] == record_kind_q[s][expect_q[s][WINDOW_W-1:0]])))
  end
`endif

endmodule
