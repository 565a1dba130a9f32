module acb_fup
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic start_i,
    input logic link_up_i,
    input logic fence_i,
    // peers held at this socket, taken with each request as it is received
    input logic [NP-1:0] fence_hold_i,

    input logic      rx_valid_i,
    input acb_flit_t rx_flit_i,

    // credits this receiver owes the peer, carried by the packer of this link
    output acb_credit_ret_t owe_o,
    input  acb_credit_ret_t owe_taken_i,

    // steered to the slices
    output logic      [NUM_SLICES-1:0] req_valid_o,
    output acb_msg_t                   req_msg_o,
    output logic      [        NP-1:0] req_hold_set_o,
    input  logic      [NUM_SLICES-1:0] req_ready_i,
    output logic      [NUM_SLICES-1:0] snp_valid_o,
    output acb_msg_t                   snp_msg_o,
    input  logic      [NUM_SLICES-1:0] snp_ready_i,
    output logic      [NUM_SLICES-1:0] rsp_valid_o,
    output acb_msg_t                   rsp_msg_o,
    output logic           [NUM_SLICES-1:0] dat_valid_o,
    output acb_beat_t                       dat_beat_o,
    output acb_grant_tag_t                  dat_grant_tag_o,
    input  logic           [NUM_SLICES-1:0] dat_ready_i,

    // credits the peer returned beyond its buffers, from the packer of this link
    input logic credit_err_i,
    // a response or beat that names no waiting entry, from the trackers
    input logic idle_err_i,

    output logic proto_err_o
);

  `include "acb_assert.svh"

  // Every message slot of a flit can hold the same VC, so each message FIFO is four banks written
  // in rotation. Bank occupancies then differ by at most one and the credits cover each bank.
  localparam int unsigned MSG_VCS = 3;
  localparam int unsigned BANKS = FLIT_SLOTS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned PENDING_SUM_W = LINK_CREDIT_W + 1;
  localparam logic [CREDIT_RET_W-1:0] RETURN_MAX = '1;

  typedef logic [LINK_CREDIT_W-1:0] credit_count_t;

  localparam credit_count_t CREDIT_INIT[NUM_VCS] = '{
      credit_count_t'(LINK_CREDITS_REQ),
      credit_count_t'(LINK_CREDITS_SNP),
      credit_count_t'(LINK_CREDITS_RSP),
      credit_count_t'(LINK_CREDITS_DAT)
  };

  // opcodes a peer may send, and the unit a response must name
  // A GRANT travels only in the tag of its read's beat 0, so a GRANT in a slot is refused.
  function automatic logic link_class_ok(input acb_opcode_e opcode, input acb_unit_e unit);
    case (opcode)
      OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE, OP_RD_DEVICE, OP_WR_DEVICE, OP_WB_DIRTY,
      OP_WB_CLEAN, OP_SNP_SHARED, OP_SNP_UNIQUE, OP_SNP_INV:
      return 1'b1;
      OP_COMP, OP_WR_GO: return unit == UNIT_RT;
      OP_ACK: return unit == UNIT_HT;
      OP_SNP_RESP: return unit == UNIT_SNP;
      default: return 1'b0;
    endcase
  endfunction

  // input register, closed for good once the peer is fenced
  logic               link_open;
  logic               rx_valid_q;
  acb_flit_t          rx_flit_q;
  logic      [NP-1:0] rx_hold_set_q;

  assign link_open = link_up_i && !fence_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= rx_valid_i && link_open;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_valid_i && link_open) begin
      rx_flit_q     <= rx_flit_i;
      rx_hold_set_q <= fence_hold_i;
    end
  end

  // slot decode
  acb_msg_t  [FLIT_SLOTS-1:0] slot_msg;
  logic      [FLIT_SLOTS-1:0] slot_valid;
  logic      [FLIT_SLOTS-1:0] slot_good;
  logic      [FLIT_SLOTS-1:0] slot_bad;
  logic      [FLIT_SLOTS-1:0] slot_vc_match[MSG_VCS];
  logic      [FLIT_SLOTS-1:0] slot_take    [MSG_VCS];
  logic                       rx_data;
  logic                       body_misuse;
  logic                       beat_bad;
  logic                       grant_bad;
  acb_unit_e                  rx_beat_unit;

  // beat 0 of read data, and only that beat, carries a GRANT
  assign rx_data      = rx_valid_q && (rx_flit_q.hdr.kind == FLIT_DATA);
  assign body_misuse  = rx_data && (rx_flit_q.hdr.body_valid != '0);
  assign rx_beat_unit = txn_unpack(rx_flit_q.hdr.tag.txn).unit;
  assign beat_bad     = rx_data && (rx_beat_unit == UNIT_RTS);
  assign grant_bad    = rx_data && (rx_flit_q.hdr.grant.valid
                                    != ((rx_beat_unit == UNIT_RT) && !rx_flit_q.hdr.tag.beat));

  always_comb begin
    for (int unsigned slot = 0; slot < HDR_SLOTS; slot++) begin
      slot_msg[slot]   = rx_flit_q.hdr.hdr_msg[slot];
      slot_valid[slot] = rx_valid_q && rx_flit_q.hdr.hdr_valid[slot];
    end
    for (int unsigned slot = 0; slot < BODY_SLOTS; slot++) begin
      slot_msg[HDR_SLOTS+slot] = rx_flit_q.body[slot*MSG_W+:MSG_W];
      slot_valid[HDR_SLOTS+slot] = rx_valid_q && (rx_flit_q.hdr.kind == FLIT_MSG)
                                   && rx_flit_q.hdr.body_valid[slot];
    end
    for (int unsigned slot = 0; slot < FLIT_SLOTS; slot++) begin
      slot_good[slot] = slot_valid[slot] &&
          link_class_ok(slot_msg[slot].opcode, txn_unpack(slot_msg[slot].txn).unit) &&
          (32'(slot_msg[slot].src_socket) < NUM_SOCKETS) &&
          (32'(slot_msg[slot].dst_socket) < NUM_SOCKETS);
      slot_bad[slot] = slot_valid[slot] && !slot_good[slot];
      for (int unsigned vc = 0; vc < MSG_VCS; vc++) begin
        slot_vc_match[vc][slot] = slot_good[slot] &&
            (vc_of(slot_msg[slot].opcode) == acb_vc_e'(vc));
      end
    end
  end

  // credits the peer still holds
  // Credits count as the peer's once the packer takes them, before they are on the link, so a
  // message can never be sent against a credit that is not counted yet.
  credit_count_t [NUM_VCS-1:0] peer_avail_q;
  logic          [MSG_VCS-1:0] overflow;
  logic          [   BANK_W:0] arrive_count [MSG_VCS];
  logic          [   BANK_W:0] take_count   [MSG_VCS];
  logic                        dat_overflow;
  logic                        flit_bad;
  logic                        dat_push;

  always_comb begin
    for (int unsigned vc = 0; vc < MSG_VCS; vc++) begin
      arrive_count[vc] = '0;
      for (int unsigned slot = 0; slot < FLIT_SLOTS; slot++) begin
        arrive_count[vc] = arrive_count[vc] + (BANK_W + 1)'(slot_vc_match[vc][slot]);
      end
      overflow[vc] = credit_count_t'(arrive_count[vc]) > peer_avail_q[vc];
    end
  end

  assign dat_overflow = rx_data && (peer_avail_q[VC_DAT] == '0);

  // a flit that fails a check is dropped whole
  assign flit_bad = (slot_bad != '0) || body_misuse || beat_bad || grant_bad || (overflow != '0)
                    || dat_overflow;
  assign dat_push = rx_data && !flit_bad;

  always_comb begin
    for (int unsigned vc = 0; vc < MSG_VCS; vc++) begin
      slot_take[vc]  = flit_bad ? '0 : slot_vc_match[vc];
      take_count[vc] = flit_bad ? '0 : arrive_count[vc];
    end
  end

  // message FIFOs
  logic     [MSG_VCS-1:0] queue_empty;
  acb_msg_t [MSG_VCS-1:0] queue_head;
  logic     [MSG_VCS-1:0] queue_pop;
  logic     [     NP-1:0] req_hold_set;

  for (genvar vc = 0; vc < MSG_VCS; vc++) begin : g_queue
    localparam int unsigned CREDITS = (vc == VC_REQ) ? LINK_CREDITS_REQ
                                    : (vc == VC_SNP) ? LINK_CREDITS_SNP : LINK_CREDITS_RSP;
    localparam int unsigned BANK_DEPTH = (CREDITS + BANKS - 1) / BANKS;

    logic     [BANK_W-1:0] write_sel_q;
    logic     [BANK_W-1:0] read_sel_q;
    logic     [BANK_W-1:0] slot_bank   [FLIT_SLOTS];
    logic     [ BANKS-1:0] bank_push;
    logic     [ BANKS-1:0] bank_pop;
    logic     [ BANKS-1:0] bank_full;
    logic     [ BANKS-1:0] bank_empty;
    acb_msg_t [ BANKS-1:0] bank_in;
    acb_msg_t [ BANKS-1:0] bank_head;

    // the n-th message of this VC in the flit goes to bank write_sel + n
    always_comb begin
      automatic logic [BANK_W-1:0] rank = '0;
      bank_push = '0;
      bank_in   = '0;
      for (int unsigned slot = 0; slot < FLIT_SLOTS; slot++) begin
        slot_bank[slot] = write_sel_q + rank;
        if (slot_take[vc][slot]) begin
          bank_push[slot_bank[slot]] = 1'b1;
          bank_in[slot_bank[slot]]   = slot_msg[slot];
          rank                       = rank + 1'b1;
        end
      end
    end

    always_comb begin
      bank_pop             = '0;
      bank_pop[read_sel_q] = queue_pop[vc];
    end

    assign queue_empty[vc] = bank_empty[read_sel_q];
    assign queue_head[vc]  = bank_head[read_sel_q];

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      // verilator lint_off PINCONNECTEMPTY
      acb_fifo #(
          .T    (acb_msg_t),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (bank_push[bank]),
          .data_i (bank_in[bank]),
          .full_o (bank_full[bank]),
          .pop_i  (bank_pop[bank]),
          .data_o (bank_head[bank]),
          .empty_o(bank_empty[bank]),
          .count_o()
      );
      // verilator lint_on PINCONNECTEMPTY
    end

    // hold set of each request, in banks beside the messages
    if (vc == VC_REQ) begin : g_hold
      logic [BANKS-1:0][NP-1:0] hold_head;

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_hold_bank
        // verilator lint_off PINCONNECTEMPTY
        acb_fifo #(
            .T    (logic [NP-1:0]),
            .DEPTH(BANK_DEPTH)
        ) u_hold_bank (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .push_i (bank_push[bank]),
            .data_i (rx_hold_set_q),
            .full_o (),
            .pop_i  (bank_pop[bank]),
            .data_o (hold_head[bank]),
            .empty_o(),
            .count_o()
        );
        // verilator lint_on PINCONNECTEMPTY
      end

      assign req_hold_set = hold_head[read_sel_q];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_sel_q <= '0;
        read_sel_q  <= '0;
      end else begin
        write_sel_q <= write_sel_q + BANK_W'(take_count[vc]);
        if (queue_pop[vc]) begin
          read_sel_q <= read_sel_q + 1'b1;
        end
      end
    end

`ifndef SYNTHESIS
    `ACB_ASSERT(pop_not_empty, queue_pop[vc] |-> !queue_empty[vc])
    `ACB_ASSERT(empty_means_all_empty, queue_empty[vc] |-> bank_empty == '1)
    `ACB_ASSERT(no_bank_overflow, (bank_push & bank_full & ~bank_pop) == '0)
`endif
  end

  // requests and snoops by address, the head waits for its slice
  logic [SLICE_W-1:0] req_slice;
  logic [SLICE_W-1:0] snp_slice;

  assign req_slice = slice_of(queue_head[VC_REQ].addr);
  assign snp_slice = slice_of(queue_head[VC_SNP].addr);

  always_comb begin
    req_valid_o            = '0;
    snp_valid_o            = '0;
    req_valid_o[req_slice] = !queue_empty[VC_REQ] && !fence_i;
    snp_valid_o[snp_slice] = !queue_empty[VC_SNP] && !fence_i;
  end

  assign req_msg_o      = queue_head[VC_REQ];
  assign req_hold_set_o = req_hold_set;
  assign snp_msg_o = queue_head[VC_SNP];
  // a fenced peer's messages are drained and dropped
  assign queue_pop[VC_REQ] = ((req_valid_o & req_ready_i) != '0) || (fence_i && !queue_empty[VC_REQ]);
  assign queue_pop[VC_SNP] = ((snp_valid_o & snp_ready_i) != '0) || (fence_i && !queue_empty[VC_SNP]);

  // responses by transaction slice, always taken
  // only the slice field steers
  // verilator lint_off UNUSEDSIGNAL
  acb_txn_t rsp_txn;
  // verilator lint_on UNUSEDSIGNAL

  assign rsp_txn           = txn_unpack(queue_head[VC_RSP].txn);
  assign rsp_msg_o         = queue_head[VC_RSP];
  assign queue_pop[VC_RSP] = !queue_empty[VC_RSP];

  always_comb begin
    rsp_valid_o                = '0;
    rsp_valid_o[rsp_txn.slice] = !queue_empty[VC_RSP] && !fence_i;
  end

  // data staging, beat, tag and GRANT tag in RAM
  // The head leaves, and frees its credit, only when its line-buffer bank takes it. The credit
  // check reads only the peer's credit count, which keeps the bank grant off the RAM write enable.
  logic     dat_full;
  logic     dat_empty;
  logic     dat_pop;
  // verilator lint_off UNUSEDSIGNAL
  acb_txn_t dat_txn;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off PINCONNECTEMPTY
  acb_fifo_ram #(
      .WIDTH($bits(acb_grant_tag_t) + $bits(acb_beat_t)),
      .DEPTH(LINK_CREDITS_DAT)
  ) u_dat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dat_push),
      .data_i ({rx_flit_q.hdr.grant, rx_flit_q.hdr.tag, rx_flit_q.body}),
      .full_o (dat_full),
      .pop_i  (dat_pop),
      .data_o ({dat_grant_tag_o, dat_beat_o}),
      .empty_o(dat_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign dat_txn = txn_unpack(dat_beat_o.tag.txn);
  assign dat_pop = ((dat_valid_o & dat_ready_i) != '0) || (fence_i && !dat_empty);

  always_comb begin
    dat_valid_o                = '0;
    dat_valid_o[dat_txn.slice] = !dat_empty && !fence_i;
  end

  // credits owed to the peer: freed entries, plus the initial grant once started
  logic                                                started_q;
  credit_count_t [      NUM_VCS-1:0]                   pending_q;
  logic          [      NUM_VCS-1:0]                   freed;
  logic          [      NUM_VCS-1:0][CREDIT_RET_W-1:0] owe;
  logic          [      NUM_VCS-1:0][CREDIT_RET_W-1:0] owe_taken;
  logic          [PENDING_SUM_W-1:0]                   pending_sum[NUM_VCS];
  logic          [      NUM_VCS-1:0][        BANK_W:0] taken;
  logic          [PENDING_SUM_W-1:0]                   avail_sum  [NUM_VCS];

  assign freed[VC_REQ] = queue_pop[VC_REQ];
  assign freed[VC_SNP] = queue_pop[VC_SNP];
  // A response frees its credit as the slice takes it. A response for an idle entry is reported
  // a cycle later and fences the peer in the cycle after that, which is before the packer can send
  // the credit.
  assign freed[VC_RSP] = queue_pop[VC_RSP];
  assign freed[VC_DAT] = dat_pop;

  assign taken[VC_REQ] = take_count[VC_REQ];
  assign taken[VC_SNP] = take_count[VC_SNP];
  assign taken[VC_RSP] = take_count[VC_RSP];
  assign taken[VC_DAT] = (BANK_W + 1)'(dat_push);

  assign owe_taken[VC_REQ] = owe_taken_i.req;
  assign owe_taken[VC_SNP] = owe_taken_i.snp;
  assign owe_taken[VC_RSP] = owe_taken_i.rsp;
  assign owe_taken[VC_DAT] = owe_taken_i.dat;

  assign owe_o.req = owe[VC_REQ];
  assign owe_o.snp = owe[VC_SNP];
  assign owe_o.rsp = owe[VC_RSP];
  assign owe_o.dat = owe[VC_DAT];

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_owe
    assign owe[vc] = (pending_q[vc] > credit_count_t'(RETURN_MAX)) ? RETURN_MAX
                   : CREDIT_RET_W'(pending_q[vc]);

    always_comb begin
      pending_sum[vc] = PENDING_SUM_W'(pending_q[vc]) + PENDING_SUM_W'(freed[vc])
                        - PENDING_SUM_W'(owe_taken[vc]);
      if (start_i && !started_q) begin
        pending_sum[vc] = pending_sum[vc] + PENDING_SUM_W'(CREDIT_INIT[vc]);
      end
    end

    assign avail_sum[vc] = PENDING_SUM_W'(peer_avail_q[vc]) + PENDING_SUM_W'(owe_taken[vc])
                           - PENDING_SUM_W'(taken[vc]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[vc]    <= '0;
        peer_avail_q[vc] <= '0;
      end else begin
        pending_q[vc]    <= LINK_CREDIT_W'(pending_sum[vc]);
        peer_avail_q[vc] <= LINK_CREDIT_W'(avail_sum[vc]);
      end
    end

`ifndef SYNTHESIS
    `ACB_ASSERT(owe_taken_in_range, owe_taken[vc] <= owe[vc])
    `ACB_ASSERT(pending_in_range, pending_sum[vc] <= PENDING_SUM_W'(CREDIT_INIT[vc]))
    `ACB_ASSERT(avail_in_range, avail_sum[vc] <= PENDING_SUM_W'(CREDIT_INIT[vc]))
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (start_i) begin
      started_q <= 1'b1;
    end
  end

  // protocol errors, from registered state so the fence follows in the next cycle
  assign proto_err_o = !fence_i && (flit_bad || credit_err_i || idle_err_i);

`ifndef SYNTHESIS
  `ACB_ASSERT(req_onehot, $onehot0(req_valid_o))
  `ACB_ASSERT(snp_onehot, $onehot0(snp_valid_o))
  `ACB_ASSERT(rsp_onehot, $onehot0(rsp_valid_o))
  `ACB_ASSERT(dat_onehot, $onehot0(dat_valid_o))
  `ACB_ASSERT(rsp_no_grant, rsp_valid_o != '0 |-> rsp_msg_o.opcode != OP_GRANT)
  `ACB_ASSERT(req_held, (req_valid_o & ~req_ready_i) != '0 |=> fence_i || ($stable(req_valid_o)
                        && $stable(req_msg_o)))
  `ACB_ASSERT(snp_held, (snp_valid_o & ~snp_ready_i) != '0 |=> fence_i || ($stable(snp_valid_o)
                        && $stable(snp_msg_o)))
  `ACB_ASSERT(dat_held, (dat_valid_o & ~dat_ready_i) != '0 |=> fence_i || ($stable(dat_valid_o)
                        && $stable(dat_beat_o) && $stable(dat_grant_tag_o)))
  `ACB_ASSERT(no_credit_before_start, !started_q |-> owe_o == '0)
  `ACB_ASSERT(dat_no_overflow, dat_push |-> !dat_full)
  `ACB_ASSERT(no_receive_link_down, !link_up_i |=> !rx_valid_q)
  `ACB_ASSERT(no_receive_fenced, fence_i |=> !rx_valid_q && !proto_err_o)
  `ACB_ASSERT(nothing_out_fenced,
              fence_i |-> (req_valid_o | snp_valid_o | rsp_valid_o | dat_valid_o) == '0)
`endif

endmodule
