module acb_fpk
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned REQ_SRC = 2,
    parameter int unsigned SNP_SRC = 2,
    parameter int unsigned RSP_SRC = 4,
    parameter int unsigned DAT_SRC = 4
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic link_up_i,
    input logic fence_i,

    // weight of the link's peer, for the sources that serve it
    input logic [QOS_WEIGHT_W-1:0] weight_i,

    output logic      tx_valid_o,
    output acb_flit_t tx_flit_o,
    input  logic      tx_ready_i,

    // ordered writes in the transferred flit, per slot
    output logic [FLIT_SLOTS-1:0]                ord_sent_valid_o,
    output logic [FLIT_SLOTS-1:0][ORD_SRC_W-1:0] ord_sent_src_o,

    // the received flit's credit field, registered here beside the unpacker's input register
    input  logic            rx_valid_i,
    input  acb_credit_ret_t rx_credit_i,
    input  acb_credit_ret_t owe_i,
    output acb_credit_ret_t owe_taken_o,
    // the peer returned more credits than its buffers hold
    output logic            credit_err_o,

    input  logic      [REQ_SRC-1:0] req_valid_i,
    input  acb_msg_t  [REQ_SRC-1:0] req_msg_i,
    output logic      [REQ_SRC-1:0] req_ready_o,
    input  logic      [SNP_SRC-1:0] snp_valid_i,
    input  acb_msg_t  [SNP_SRC-1:0] snp_msg_i,
    output logic      [SNP_SRC-1:0] snp_ready_o,
    input  logic      [RSP_SRC-1:0] rsp_valid_i,
    input  acb_msg_t  [RSP_SRC-1:0] rsp_msg_i,
    output logic      [RSP_SRC-1:0] rsp_ready_o,
    input  logic           [DAT_SRC-1:0] dat_valid_i,
    input  acb_beat_t      [DAT_SRC-1:0] dat_beat_i,
    // GRANT tags, valid on beat 0 of read data
    input  acb_grant_tag_t [DAT_SRC-1:0] dat_grant_tag_i,
    output logic           [DAT_SRC-1:0] dat_ready_o,

    // counters for the data-slot figure
    output logic stat_flit_o,
    output logic stat_data_flit_o
);

  `include "acb_assert.svh"

  // A fenced peer's traffic is taken from the slices and dropped, so nothing waits on its link.
  // Every ready is set while fenced, and fence_q drops what is taken in the cycle after a fence
  // ends, when those readies are still set.
  logic link_open;
  logic fence_q;
  logic drop;

  assign link_open = link_up_i && !fence_i;
  assign drop      = fence_i || fence_q;

  // Each message queue is two interleaved banks so that two messages of one VC can leave in a
  // flit. Two entries per bank and two beats cover a flit every cycle.
  localparam int unsigned MSG_VCS = 3;
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = 2;
  localparam int unsigned DAT_DEPTH = 2;
  localparam int unsigned TAKE_W = 2;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned REQ_INDEX_W = (REQ_SRC > 1) ? $clog2(REQ_SRC) : 1;
  localparam int unsigned SNP_INDEX_W = (SNP_SRC > 1) ? $clog2(SNP_SRC) : 1;
  localparam int unsigned RSP_INDEX_W = (RSP_SRC > 1) ? $clog2(RSP_SRC) : 1;
  localparam int unsigned DAT_INDEX_W = (DAT_SRC > 1) ? $clog2(DAT_SRC) : 1;
  localparam int unsigned CREDIT_SUM_W = LINK_CREDIT_W + 1;

  typedef logic [LINK_CREDIT_W-1:0] credit_count_t;

  localparam credit_count_t CREDIT_LIMIT[NUM_VCS] = '{
      credit_count_t'(LINK_CREDITS_REQ),
      credit_count_t'(LINK_CREDITS_SNP),
      credit_count_t'(LINK_CREDITS_RSP),
      credit_count_t'(LINK_CREDITS_DAT)
  };

  // source arbitration, one message per VC per cycle
  // The readies are registered. Each cycle the arbiters pick, from the sources valid now, the one
  // to take in the next cycle, and only if the queue will have room for it then.
  logic     [MSG_VCS-1:0] in_valid;
  acb_msg_t [MSG_VCS-1:0] in_msg;
  logic     [MSG_VCS-1:0] in_push;
  logic     [MSG_VCS-1:0] in_room;

  logic [REQ_SRC-1:0] req_grant;
  logic [SNP_SRC-1:0] snp_grant;
  logic [RSP_SRC-1:0] rsp_grant;
  logic [DAT_SRC-1:0] dat_grant;
  logic [REQ_INDEX_W-1:0] req_grant_index;
  logic [SNP_INDEX_W-1:0] snp_grant_index;
  logic [RSP_INDEX_W-1:0] rsp_grant_index;
  logic [DAT_INDEX_W-1:0] dat_grant_index;
  logic [REQ_SRC-1:0] req_ready_q;
  logic [SNP_SRC-1:0] snp_ready_q;
  logic [RSP_SRC-1:0] rsp_ready_q;
  logic [DAT_SRC-1:0] dat_ready_q;
  logic [REQ_INDEX_W-1:0] req_index_q;
  logic [SNP_INDEX_W-1:0] snp_index_q;
  logic [RSP_INDEX_W-1:0] rsp_index_q;
  logic [DAT_INDEX_W-1:0] dat_index_q;
  logic                   dat_room;

  assign req_ready_o = req_ready_q;
  assign snp_ready_o = snp_ready_q;
  assign rsp_ready_o = rsp_ready_q;
  assign dat_ready_o = dat_ready_q;

  assign in_valid[VC_REQ] = (req_valid_i & req_ready_q) != '0;
  assign in_valid[VC_SNP] = (snp_valid_i & snp_ready_q) != '0;
  assign in_valid[VC_RSP] = (rsp_valid_i & rsp_ready_q) != '0;
  assign in_msg[VC_REQ]   = req_msg_i[req_index_q];
  assign in_msg[VC_SNP]   = snp_msg_i[snp_index_q];
  assign in_msg[VC_RSP]   = rsp_msg_i[rsp_index_q];
  assign in_push          = drop ? '0 : in_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q     <= 1'b0;
      req_ready_q <= '0;
      snp_ready_q <= '0;
      rsp_ready_q <= '0;
      dat_ready_q <= '0;
      req_index_q <= '0;
      snp_index_q <= '0;
      rsp_index_q <= '0;
      dat_index_q <= '0;
    end else begin
      fence_q     <= fence_i;
      req_ready_q <= fence_i ? '1 : (in_room[VC_REQ] ? req_grant : '0);
      snp_ready_q <= fence_i ? '1 : (in_room[VC_SNP] ? snp_grant : '0);
      rsp_ready_q <= fence_i ? '1 : (in_room[VC_RSP] ? rsp_grant : '0);
      dat_ready_q <= fence_i ? '1 : (dat_room ? dat_grant : '0);
      req_index_q <= req_grant_index;
      snp_index_q <= snp_grant_index;
      rsp_index_q <= rsp_grant_index;
      dat_index_q <= dat_grant_index;
    end
  end

  // Response and beat sources alternate home side (even index, serving the peer) and requester
  // side (odd index, serving this socket). The home side gets the peer's weight, the other side 1.
  logic [RSP_SRC-1:0][QOS_WEIGHT_W-1:0] rsp_weight;
  logic [DAT_SRC-1:0][QOS_WEIGHT_W-1:0] dat_weight;

  always_comb begin
    for (int unsigned src = 0; src < RSP_SRC; src++) begin
      rsp_weight[src] = (src % 2 == 0) ? weight_i : QOS_WEIGHT_W'(1);
    end
    for (int unsigned src = 0; src < DAT_SRC; src++) begin
      dat_weight[src] = (src % 2 == 0) ? weight_i : QOS_WEIGHT_W'(1);
    end
  end

  acb_rr_arb #(
      .N(REQ_SRC)
  ) u_req_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_valid_i),
      .grant_o      (req_grant),
      .grant_index_o(req_grant_index),
      .advance_i    (in_room[VC_REQ] && !fence_i)
  );

  acb_rr_arb #(
      .N(SNP_SRC)
  ) u_snp_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (snp_valid_i),
      .grant_o      (snp_grant),
      .grant_index_o(snp_grant_index),
      .advance_i    (in_room[VC_SNP] && !fence_i)
  );

  acb_wrr_arb #(
      .N       (RSP_SRC),
      .WEIGHT_W(QOS_WEIGHT_W)
  ) u_rsp_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (rsp_valid_i),
      .weight_i     (rsp_weight),
      .grant_o      (rsp_grant),
      .grant_index_o(rsp_grant_index),
      .advance_i    (in_room[VC_RSP] && !fence_i)
  );

  // data queue
  typedef struct packed {
    acb_grant_tag_t grant;
    acb_beat_t      beat;
  } queued_beat_t;

  localparam int unsigned DAT_COUNT_W = $clog2(DAT_DEPTH + 1);

  logic                   dat_empty;
  logic                   dat_push;
  logic                   dat_pop;
  logic [DAT_COUNT_W-1:0] dat_count;
  queued_beat_t           dat_in;
  queued_beat_t           dat_head;

  assign dat_in   = '{grant: dat_grant_tag_i[dat_index_q], beat: dat_beat_i[dat_index_q]};
  assign dat_push = ((dat_valid_i & dat_ready_q) != '0) && !drop;
  assign dat_room = DAT_COUNT_W'(dat_count + DAT_COUNT_W'(dat_push) - DAT_COUNT_W'(dat_pop))
                    < DAT_COUNT_W'(DAT_DEPTH);

  acb_wrr_arb #(
      .N       (DAT_SRC),
      .WEIGHT_W(QOS_WEIGHT_W)
  ) u_dat_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (dat_valid_i),
      .weight_i     (dat_weight),
      .grant_o      (dat_grant),
      .grant_index_o(dat_grant_index),
      .advance_i    (dat_room && !fence_i)
  );

  // verilator lint_off PINCONNECTEMPTY
  acb_fifo #(
      .T    (queued_beat_t),
      .DEPTH(DAT_DEPTH)
  ) u_dat_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dat_push),
      .data_i (dat_in),
      .full_o (),
      .pop_i  (dat_pop),
      .data_o (dat_head),
      .empty_o(dat_empty),
      .count_o(dat_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // message queues
  logic     [MSG_VCS-1:0][ BANKS-1:0] head_valid;
  acb_msg_t [MSG_VCS-1:0][ BANKS-1:0] head_msg;
  logic     [MSG_VCS-1:0][TAKE_W-1:0] take;

  for (genvar vc = 0; vc < MSG_VCS; vc++) begin : g_queue
    localparam int unsigned COUNT_W = $clog2(BANKS * BANK_DEPTH + 1);

    logic                                    write_sel_q;
    logic                                    read_sel_q;
    logic     [BANKS-1:0]                    bank_push;
    logic     [BANKS-1:0]                    bank_pop;
    logic     [BANKS-1:0]                    bank_empty;
    logic     [BANKS-1:0][$clog2(BANK_DEPTH+1)-1:0] bank_count;
    acb_msg_t [BANKS-1:0]                    bank_head;
    logic     [COUNT_W-1:0]                  count_next;

    // the banks fill in turn, so one has room while the queue has
    assign count_next  = COUNT_W'(bank_count[0]) + COUNT_W'(bank_count[1]) + COUNT_W'(in_push[vc])
                         - COUNT_W'(take[vc]);
    assign in_room[vc] = count_next < COUNT_W'(BANKS * BANK_DEPTH);

    always_comb begin
      bank_push = '0;
      bank_pop = '0;
      bank_push[write_sel_q] = in_push[vc];
      bank_pop[read_sel_q] = (take[vc] != '0);
      bank_pop[!read_sel_q] = (take[vc] == TAKE_W'(2));
    end

    assign head_valid[vc][0] = !bank_empty[read_sel_q];
    assign head_valid[vc][1] = !bank_empty[read_sel_q] && !bank_empty[!read_sel_q];
    assign head_msg[vc][0]   = bank_head[read_sel_q];
    assign head_msg[vc][1]   = bank_head[!read_sel_q];

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      // verilator lint_off PINCONNECTEMPTY
      acb_fifo #(
          .T    (acb_msg_t),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (bank_push[bank]),
          .data_i (in_msg[vc]),
          .full_o (),
          .pop_i  (bank_pop[bank]),
          .data_o (bank_head[bank]),
          .empty_o(bank_empty[bank]),
          .count_o(bank_count[bank])
      );
      // verilator lint_on PINCONNECTEMPTY
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_sel_q <= 1'b0;
        read_sel_q  <= 1'b0;
      end else begin
        if (in_push[vc]) begin
          write_sel_q <= !write_sel_q;
        end
        if (take[vc] == TAKE_W'(1)) begin
          read_sel_q <= !read_sel_q;
        end
      end
    end

`ifndef SYNTHESIS
    `ACB_ASSERT(push_room, in_push[vc] |-> 32'(bank_count[write_sel_q]) < BANK_DEPTH)
    `ACB_ASSERT(take_within_queue,
                take[vc] <= TAKE_W'(head_valid[vc][0]) + TAKE_W'(head_valid[vc][1]))
    `ACB_ASSERT(banks_balanced, bank_empty[read_sel_q] |-> bank_empty[!read_sel_q])
`endif
  end

  // credit counters for the peer receive buffers
  // The check is against the count before this cycle's sends, which a healthy peer can never
  // pass. It is made a cycle ahead, on the next count and the return being registered, so the
  // error leaves a flop in the cycle the return is counted.
  acb_credit_ret_t                      peer_credit;
  acb_credit_ret_t                      peer_credit_q;
  credit_count_t   [NUM_VCS-1:0]        credit_q;
  credit_count_t   [NUM_VCS-1:0]        credit_next;
  logic [NUM_VCS-1:0][CREDIT_RET_W-1:0] credit_return;
  logic [NUM_VCS-1:0][CREDIT_RET_W-1:0] credit_return_next;
  logic [NUM_VCS-1:0][TAKE_W-1:0]       credit_used;
  logic [CREDIT_SUM_W-1:0]              credit_sum[NUM_VCS];
  logic [NUM_VCS-1:0]                   credit_over;
  logic [NUM_VCS-1:0]                   credit_over_next;
  logic                                 credit_err_q;

  assign peer_credit = (rx_valid_i && link_open) ? rx_credit_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_credit_q <= '0;
      credit_err_q  <= 1'b0;
    end else begin
      peer_credit_q <= peer_credit;
      credit_err_q  <= credit_over_next != '0;
    end
  end

  assign credit_return[VC_REQ] = peer_credit_q.req;
  assign credit_return[VC_SNP] = peer_credit_q.snp;
  assign credit_return[VC_RSP] = peer_credit_q.rsp;
  assign credit_return[VC_DAT] = peer_credit_q.dat;
  assign credit_return_next[VC_REQ] = peer_credit.req;
  assign credit_return_next[VC_SNP] = peer_credit.snp;
  assign credit_return_next[VC_RSP] = peer_credit.rsp;
  assign credit_return_next[VC_DAT] = peer_credit.dat;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_credit
    assign credit_sum[vc] = CREDIT_SUM_W'(credit_q[vc]) + CREDIT_SUM_W'(credit_return[vc])
                            - CREDIT_SUM_W'(credit_used[vc]);
    assign credit_over[vc] = CREDIT_SUM_W'(credit_q[vc]) + CREDIT_SUM_W'(credit_return[vc])
                             > CREDIT_SUM_W'(CREDIT_LIMIT[vc]);

    // an excess return is not counted
    assign credit_next[vc] = credit_over[vc] ? credit_q[vc] - LINK_CREDIT_W'(credit_used[vc])
                                             : LINK_CREDIT_W'(credit_sum[vc]);
    assign credit_over_next[vc] = CREDIT_SUM_W'(credit_next[vc])
                                  + CREDIT_SUM_W'(credit_return_next[vc])
                                  > CREDIT_SUM_W'(CREDIT_LIMIT[vc]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[vc] <= '0;
      end else begin
        credit_q[vc] <= credit_next[vc];
      end
    end

`ifndef SYNTHESIS
    `ACB_ASSERT(credit_in_range, credit_q[vc] <= CREDIT_LIMIT[vc])
    `ACB_ASSERT(credit_held, LINK_CREDIT_W'(credit_used[vc]) <= credit_q[vc])
`endif
  end

  // packing: responses, then snoops, then requests, each limited by queue and credits
  logic [MSG_VCS-1:0][TAKE_W-1:0] avail;
  logic                           data_go;
  logic                           data_next;
  logic [ SLOT_W-1:0]             waiting;
  logic                           hold;
  logic [ SLOT_W-1:0]             slots;
  logic [ SLOT_W-1:0]             slots_left_rsp;
  logic [ SLOT_W-1:0]             slots_left_snp;
  logic [ SLOT_W-1:0]             taken;
  logic [MSG_VCS-1:0][TAKE_W-1:0] want;

  for (genvar vc = 0; vc < MSG_VCS; vc++) begin : g_avail
    logic [TAKE_W-1:0] queued;
    logic [TAKE_W-1:0] credited;

    assign queued    = TAKE_W'(head_valid[vc][0]) + TAKE_W'(head_valid[vc][1]);
    assign credited  = (credit_q[vc] >= 2) ? TAKE_W'(2) : TAKE_W'(credit_q[vc]);
    assign avail[vc] = (queued < credited) ? queued : credited;
  end

  function automatic logic [TAKE_W-1:0] fit(input logic [TAKE_W-1:0] count,
                                            input logic [SLOT_W-1:0] room);
    return (SLOT_W'(count) <= room) ? count : TAKE_W'(room);
  endfunction

  always_comb begin
    data_go        = !dat_empty && (credit_q[VC_DAT] != '0);
    slots          = data_go ? SLOT_W'(HDR_SLOTS) : SLOT_W'(FLIT_SLOTS);
    want[VC_RSP]   = fit(avail[VC_RSP], slots);
    slots_left_rsp = slots - SLOT_W'(want[VC_RSP]);
    want[VC_SNP]   = fit(avail[VC_SNP], slots_left_rsp);
    slots_left_snp = slots_left_rsp - SLOT_W'(want[VC_SNP]);
    want[VC_REQ]   = fit(avail[VC_REQ], slots_left_snp);
    taken          = SLOT_W'(want[VC_RSP]) + SLOT_W'(want[VC_SNP]) + SLOT_W'(want[VC_REQ]);
  end

  // Messages that fit in the header of the beat entering the queue wait a cycle for it, so that
  // no flit slot goes to messages that a data flit could carry.
  always_comb begin
    waiting   = SLOT_W'(avail[VC_RSP]) + SLOT_W'(avail[VC_SNP]) + SLOT_W'(avail[VC_REQ]);
    data_next = dat_empty && dat_push && (credit_q[VC_DAT] != '0);
    hold      = !data_go && data_next && (waiting <= SLOT_W'(HDR_SLOTS));
  end

  // ordered writes at the request heads
  logic [BANKS-1:0] head_ordered;

  always_comb begin
    for (int unsigned entry = 0; entry < BANKS; entry++) begin
      head_ordered[entry] = head_msg[VC_REQ][entry].ordered
                            && (head_msg[VC_REQ][entry].opcode == OP_WR_DEVICE);
    end
  end

  // slot order: responses, snoops, requests, oldest first within each
  acb_msg_t [FLIT_SLOTS-1:0] slot_msg;
  logic     [FLIT_SLOTS-1:0] slot_valid;
  logic     [FLIT_SLOTS-1:0] slot_ordered;

  always_comb begin
    automatic logic        [SLOT_W-1:0] position;
    automatic int unsigned              vc;
    slot_msg     = '0;
    slot_ordered = '0;
    for (int unsigned rank = 0; rank < MSG_VCS; rank++) begin
      vc = (rank == 0) ? int'(VC_RSP) : (rank == 1) ? int'(VC_SNP) : int'(VC_REQ);
      position = (rank == 0) ? '0 : (rank == 1) ? SLOT_W'(want[VC_RSP])
               : SLOT_W'(want[VC_RSP]) + SLOT_W'(want[VC_SNP]);
      for (int unsigned entry = 0; entry < BANKS; entry++) begin
        for (int unsigned slot = 0; slot < FLIT_SLOTS; slot++) begin
          if ((TAKE_W'(entry) < want[vc]) && (position + SLOT_W'(entry) == SLOT_W'(slot))) begin
            slot_msg[slot] = slot_msg[slot] | head_msg[vc][entry];
            if (vc == int'(VC_REQ)) begin
              slot_ordered[slot] = slot_ordered[slot] | head_ordered[entry];
            end
          end
        end
      end
    end
    for (int unsigned slot = 0; slot < FLIT_SLOTS; slot++) begin
      slot_valid[slot] = SLOT_W'(slot) < taken;
    end
  end

  // The unpacker takes the credits of a loaded flit off its count a cycle later, so the count it
  // shows in the next cycle still holds them.
  acb_credit_ret_t owe;
  acb_credit_ret_t owe_taken_q;

  assign owe.req = owe_i.req - owe_taken_q.req;
  assign owe.snp = owe_i.snp - owe_taken_q.snp;
  assign owe.rsp = owe_i.rsp - owe_taken_q.rsp;
  assign owe.dat = owe_i.dat - owe_taken_q.dat;

  // next flit
  acb_flit_t next_flit;
  logic      next_valid;

  always_comb begin
    next_flit                = '0;
    next_flit.hdr.kind       = data_go ? FLIT_DATA : FLIT_MSG;
    next_flit.hdr.credit     = owe;
    next_flit.hdr.hdr_valid  = slot_valid[HDR_SLOTS-1:0];
    next_flit.hdr.hdr_msg[0] = slot_msg[0];
    next_flit.hdr.hdr_msg[1] = slot_msg[1];
    if (data_go) begin
      next_flit.hdr.grant = dat_head.grant;
      next_flit.hdr.tag   = dat_head.beat.tag;
      next_flit.body      = dat_head.beat.data;
    end else begin
      next_flit.hdr.body_valid = slot_valid[FLIT_SLOTS-1:HDR_SLOTS];
      next_flit.body           = {slot_msg[3], slot_msg[2]};
    end
    next_valid = link_open && !hold && (data_go || (taken != '0) || (owe != '0));
  end

  // output register: the flit holds until the link takes it
  logic                       out_valid_q;
  acb_flit_t                  out_flit_q;
  logic      [FLIT_SLOTS-1:0] out_ordered_q;
  logic                       accept;
  logic                       load;

  assign tx_valid_o = out_valid_q && link_open;
  assign tx_flit_o  = out_flit_q;
  assign accept     = tx_valid_o && tx_ready_i;
  assign load       = next_valid && (!out_valid_q || accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_ordered_q <= '0;
    end else if (load) begin
      out_valid_q   <= 1'b1;
      out_ordered_q <= slot_ordered;
    end else if (accept) begin
      out_valid_q   <= 1'b0;
      out_ordered_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_flit_q <= next_flit;
    end
  end

  // commit what the loaded flit carries
  always_comb begin
    for (int unsigned vc = 0; vc < MSG_VCS; vc++) begin
      take[vc]        = load ? want[vc] : '0;
      credit_used[vc] = take[vc];
    end
    dat_pop             = load && data_go;
    credit_used[VC_DAT] = TAKE_W'(dat_pop);
  end

  // reports of the transferred flit, a cycle after the transfer
  logic [FLIT_SLOTS-1:0]                ord_sent_valid_q;
  logic [FLIT_SLOTS-1:0][ORD_SRC_W-1:0] ord_sent_src_q;
  logic                                 stat_flit_q;
  logic                                 stat_data_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owe_taken_q      <= '0;
      ord_sent_valid_q <= '0;
      stat_flit_q      <= 1'b0;
      stat_data_flit_q <= 1'b0;
    end else begin
      owe_taken_q      <= load ? owe : '0;
      ord_sent_valid_q <= accept ? out_ordered_q : '0;
      stat_flit_q      <= accept;
      stat_data_flit_q <= accept && (out_flit_q.hdr.kind == FLIT_DATA);
    end
  end

  assign owe_taken_o = owe_taken_q;

  // ordered writes entering the link
  acb_msg_t [FLIT_SLOTS-1:0] out_slot_msg;

  always_comb begin
    for (int unsigned slot = 0; slot < HDR_SLOTS; slot++) begin
      out_slot_msg[slot] = out_flit_q.hdr.hdr_msg[slot];
    end
    for (int unsigned slot = 0; slot < BODY_SLOTS; slot++) begin
      out_slot_msg[HDR_SLOTS+slot] = out_flit_q.body[slot*MSG_W+:MSG_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int unsigned slot = 0; slot < FLIT_SLOTS; slot++) begin
        ord_sent_src_q[slot] <= out_slot_msg[slot].ord_src;
      end
    end
  end

  assign ord_sent_valid_o = ord_sent_valid_q;
  assign ord_sent_src_o   = ord_sent_src_q;
  assign credit_err_o     = credit_err_q;
  assign stat_flit_o      = stat_flit_q;
  assign stat_data_flit_o = stat_data_flit_q;

`ifndef SYNTHESIS
  `ACB_ASSERT(flit_held, out_valid_q && !accept |=> out_valid_q && $stable(out_flit_q))
  `ACB_ASSERT(no_send_link_down, !link_up_i |-> !tx_valid_o)
  `ACB_ASSERT(no_send_fenced, fence_i |-> !tx_valid_o)
  `ACB_ASSERT(dat_credit_used, dat_pop |-> credit_q[VC_DAT] != '0)
  `ACB_ASSERT(held_for_data, hold |=> data_go || fence_i)
  `ACB_ASSERT(grant_on_read_beat0,
              tx_valid_o && out_flit_q.hdr.grant.valid
              |-> out_flit_q.hdr.kind == FLIT_DATA && !out_flit_q.hdr.tag.beat)
  `ACB_ASSERT(
      flit_not_empty,
      tx_valid_o |-> out_flit_q.hdr.kind == FLIT_DATA || out_flit_q.hdr.hdr_valid != '0 || out_flit_q.hdr.credit != '0)
  `ACB_ASSERT(
      sockets_in_range,
      tx_valid_o |-> (!out_flit_q.hdr.hdr_valid[0] || 32'(out_flit_q.hdr.hdr_msg[0].dst_socket) < NUM_SOCKETS))
  `ACB_ASSERT(req_ready_single, !fence_q |-> $onehot0(req_ready_o))
  `ACB_ASSERT(snp_ready_single, !fence_q |-> $onehot0(snp_ready_o))
  `ACB_ASSERT(rsp_ready_single, !fence_q |-> $onehot0(rsp_ready_o))
  `ACB_ASSERT(dat_ready_single, !fence_q |-> $onehot0(dat_ready_o))
  `ACB_ASSERT(credit_err_now, credit_err_o == (credit_over != '0))
  `ACB_ASSERT(dat_push_room, dat_push |-> 32'(dat_count) < DAT_DEPTH)
  `ACB_ASSERT(owe_taken_whole, load |=> owe_taken_o == $past(owe))
  `ACB_ASSERT(owe_taken_none, !load |=> owe_taken_o == '0)
  `ACB_ASSERT(owe_taken_held, owe_taken_q.req <= owe_i.req && owe_taken_q.snp <= owe_i.snp
                              && owe_taken_q.rsp <= owe_i.rsp && owe_taken_q.dat <= owe_i.dat)
  `ACB_ASSERT(no_report_fenced, fence_q |-> ord_sent_valid_o == '0)

  // report against the transferred flit
  for (genvar slot = 0; slot < FLIT_SLOTS; slot++) begin : g_report_check
    logic out_slot_valid;
    logic out_slot_ordered;

    if (slot < HDR_SLOTS) begin : g_hdr
      assign out_slot_valid = out_flit_q.hdr.hdr_valid[slot];
    end else begin : g_body
      assign out_slot_valid = (out_flit_q.hdr.kind == FLIT_MSG)
                              && out_flit_q.hdr.body_valid[slot-HDR_SLOTS];
    end
    assign out_slot_ordered = out_slot_valid && out_slot_msg[slot].ordered
                              && (out_slot_msg[slot].opcode == OP_WR_DEVICE);

    `ACB_ASSERT(report_ordered_write, ord_sent_valid_o[slot] |-> $past(accept && out_slot_ordered))
    `ACB_ASSERT(ordered_write_reported, accept && out_slot_ordered |=> ord_sent_valid_o[slot])
    `ACB_ASSERT(no_grant_in_slot,
                accept && out_slot_valid |-> out_slot_msg[slot].opcode != OP_GRANT)
  end
`endif

endmodule
