module acb_odp_ord
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned RSP_SRC = 6,
    parameter int unsigned ICB_DEPTH = 128,
    parameter int unsigned LOCAL_RSP_DEPTH = 4,
    parameter int unsigned GRANT_DEPTH = 2,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned SLOT_W = $clog2(ICB_DEPTH),
    localparam int unsigned ORD_SOURCES = 1 << ORD_SRC_W
) (
    input logic                clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [SOCKET_W-1:0] socket_id_i,

    // the ordered write or FENCE shown by the lanes this cycle
    input  logic                  req_valid_i,
    input  logic                  req_fence_i,
    input  logic                  req_error_i,
    input  logic     [PEER_W-1:0] req_peer_i,
    input  logic     [SLICE_W-1:0] req_slice_i,
    // only the fields the commit buffer takes are read
    // verilator lint_off UNUSEDSIGNAL
    input  acb_msg_t              req_msg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  req_entry_ok_i,
    output logic                  req_accept_o,
    output logic                  req_order_retry_o,
    output logic                  req_entry_retry_o,
    output logic                  req_stale_o,
    output logic     [SLOT_W-1:0] req_slot_o,
    output logic  [ORD_SEQ_W-1:0] req_number_o,
    output logic [ORD_SOURCES-1:0] slot_only_o,

    // writes at every admission check, order-retried without a turn once their source is late
    input  logic     [NP-1:0]                wait_valid_i,
    input  acb_msg_t [NP-1:0]                wait_msg_i,
    input  logic     [NP-1:0][   PEER_W-1:0] wait_peer_i,
    input  logic     [NP-1:0][  SLICE_W-1:0] wait_slice_i,
    output logic     [NP-1:0]                wait_retry_o,
    input  logic [NUM_SLICES-1:0][NP-1:0] can_alloc_i,

    // order grants
    output logic                  grant_valid_o,
    output logic                  grant_write_o,
    output logic                  grant_entry_o,
    output logic     [PEER_W-1:0] grant_peer_o,
    output logic    [SLICE_W-1:0] grant_slice_o,
    input  logic                  grant_pop_i,
    output logic                  grant_empty_o,
    output acb_msg_t              grant_head_o,

    // order RETRYs leaving the lane FIFOs toward the die
    input logic     [NP-1:0] local_pop_i,
    input acb_msg_t [NP-1:0] local_head_i,

    // responses of the slices, ordered COMPs taken here and ordered WR_GOs restored
    input  logic     [RSP_SRC-1:0] rsp_valid_i,
    input  acb_msg_t [RSP_SRC-1:0] rsp_msg_i,
    output logic     [RSP_SRC-1:0] comp_take_o,
    output logic     [RSP_SRC-1:0] slice_rsp_valid_o,
    output acb_msg_t [RSP_SRC-1:0] slice_rsp_msg_o,

    // completions released in stamp order
    output logic     release_valid_o,
    output acb_msg_t release_msg_o,
    input  logic     release_ready_i,
    output logic     release_route_err_o,

    // ordered writes in the flits the link packers transfer, per link and slot
    input logic [NP-1:0][FLIT_SLOTS-1:0]                sent_valid_i,
    input logic [NP-1:0][FLIT_SLOTS-1:0][ORD_SRC_W-1:0] sent_src_i
);

  localparam int unsigned RETRY_HELD_W = $clog2(NP * LOCAL_RSP_DEPTH + 1);
  localparam logic [2:0] SOCKETS = 3'(NUM_SOCKETS);

  logic                        ord_grant_full;
  logic     [     AGENT_W-1:0] ord_grant_agent;
  logic     [   ORD_SRC_W-1:0] ord_grant_src;
  logic     [   ORD_SEQ_W-1:0] ord_grant_seq;
  acb_msg_t                    ord_grant_msg;
  logic     [RETRY_HELD_W-1:0] ord_retry_held_q;
  logic     [     RSP_SRC-1:0] ord_comp_request;
  logic     [     RSP_SRC-1:0] ord_wr_go_request;
  logic     [     RSP_SRC-1:0] ord_wr_go_pick;
  logic                        icb_comp_valid;
  logic     [      SLOT_W-1:0] icb_comp_slot;
  logic                        icb_comp_error;
  logic     [      SLOT_W-1:0] icb_wr_go_slot;
  logic     [       TXN_W-1:0] lookup_txn;
  logic     [     AGENT_W-1:0] lookup_agent;
  logic     [   ORD_SRC_W-1:0] lookup_src;
  logic     [   ORD_SEQ_W-1:0] lookup_seq;
  logic     [NP-1:0][ORD_SRC_W-1:0] wait_src;
  logic     [NP-1:0][ORD_SEQ_W-1:0] wait_seq;

  always_comb begin
    for (int unsigned l = 0; l < NP; l++) begin
      wait_src[l] = wait_msg_i[l].ord_src;
      wait_seq[l] = wait_msg_i[l].ord_seq;
    end
  end

  acb_icb #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .DEPTH      (ICB_DEPTH),
      .SENT_PORTS (NP * FLIT_SLOTS)
  ) u_icb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_fence_i      (req_fence_i),
      .req_error_i      (req_error_i),
      .req_peer_i       (req_peer_i),
      .req_slice_i      (req_slice_i),
      .req_agent_i      (req_msg_i.agent),
      .req_src_i        (req_msg_i.ord_src),
      .req_seq_i        (req_msg_i.ord_seq),
      .req_txn_i        (req_msg_i.txn),
      .req_granted_i    (req_msg_i.granted),
      .req_entry_ok_i   (req_entry_ok_i),
      .req_accept_o     (req_accept_o),
      .req_order_retry_o(req_order_retry_o),
      .req_entry_retry_o(req_entry_retry_o),
      .req_stale_o      (req_stale_o),
      // verilator lint_off PINCONNECTEMPTY
      .req_hold_o       (),
      // verilator lint_on PINCONNECTEMPTY
      .req_slot_o       (req_slot_o),
      .req_number_o     (req_number_o),
      .wait_valid_i     (wait_valid_i),
      .wait_src_i       (wait_src),
      .wait_seq_i       (wait_seq),
      .wait_peer_i      (wait_peer_i),
      .wait_slice_i     (wait_slice_i),
      .wait_retry_o     (wait_retry_o),
      .can_alloc_i      (can_alloc_i),
      .grant_room_i     (!ord_grant_full && (ord_retry_held_q == '0)),
      .grant_valid_o    (grant_valid_o),
      .grant_write_o    (grant_write_o),
      .grant_agent_o    (ord_grant_agent),
      .grant_src_o      (ord_grant_src),
      .grant_seq_o      (ord_grant_seq),
      .grant_peer_o     (grant_peer_o),
      .grant_slice_o    (grant_slice_o),
      .grant_entry_o    (grant_entry_o),
      .slot_only_o      (slot_only_o),
      .comp_valid_i     (icb_comp_valid),
      .comp_slot_i      (icb_comp_slot),
      .comp_error_i     (icb_comp_error),
      .lookup_slot_i    (icb_wr_go_slot),
      .lookup_txn_o     (lookup_txn),
      .lookup_agent_o   (lookup_agent),
      .lookup_src_o     (lookup_src),
      .lookup_seq_o     (lookup_seq),
      .sent_valid_i     (sent_valid_i),
      .sent_src_i       (sent_src_i),
      .rel_valid_o      (release_valid_o),
      .rel_msg_o        (release_msg_o),
      .rel_ready_i      (release_ready_i),
      .rel_route_err_o  (release_route_err_o)
  );

  // Order grants wait while an order RETRY is queued toward the die, for the same reason as
  // the credit grants.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_retry_held_q <= '0;
    end else begin
      logic [RETRY_HELD_W-1:0] count;
      count = ord_retry_held_q + RETRY_HELD_W'(req_valid_i && req_order_retry_o);
      for (int unsigned l = 0; l < NP; l++) begin
        count = count + RETRY_HELD_W'(wait_retry_o[l]);
        count = count - RETRY_HELD_W'(local_pop_i[l] && (local_head_i[l].opcode == OP_RETRY)
                                      && local_head_i[l].ordered);
      end
      ord_retry_held_q <= count;
    end
  end

  always_comb begin
    ord_grant_msg            = '0;
    ord_grant_msg.opcode     = OP_CREDIT_GRANT;
    ord_grant_msg.ordered    = 1'b1;
    ord_grant_msg.agent      = ord_grant_agent;
    ord_grant_msg.ord_src    = ord_grant_src;
    ord_grant_msg.ord_seq    = ord_grant_seq;
    ord_grant_msg.dst_socket = socket_id_i;
    if (grant_write_o) begin
      ord_grant_msg.dst_socket = socket_of(socket_id_i, grant_peer_o, SOCKETS);
      ord_grant_msg.txn        = TXN_W'({UNIT_HT, grant_slice_o, TXN_INDEX_W'(0)});
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_fifo #(
      .T    (acb_msg_t),
      .DEPTH(GRANT_DEPTH)
  ) u_ord_grant_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (grant_valid_o),
      .data_i (ord_grant_msg),
      .full_o (ord_grant_full),
      .pop_i  (grant_pop_i),
      .data_o (grant_head_o),
      .empty_o(grant_empty_o),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Ordered COMPs of the trackers go into the commit buffer, one per cycle. Ordered WR_GOs
  // leave one per cycle, with the CD's txn, agent and stamp restored through the slot.
  always_comb begin
    for (int unsigned j = 0; j < RSP_SRC; j++) begin
      ord_comp_request[j]  = rsp_valid_i[j] && rsp_msg_i[j].ordered
                          && (rsp_msg_i[j].opcode == OP_COMP);
      ord_wr_go_request[j] = rsp_valid_i[j] && rsp_msg_i[j].ordered
                          && (rsp_msg_i[j].opcode == OP_WR_GO);
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_rr_arb #(
      .N(RSP_SRC)
  ) u_comp_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ord_comp_request),
      .grant_o      (comp_take_o),
      .grant_index_o(),
      .advance_i    (1'b1)
  );

  acb_rr_arb #(
      .N(RSP_SRC)
  ) u_wr_go_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ord_wr_go_request),
      .grant_o      (ord_wr_go_pick),
      .grant_index_o(),
      .advance_i    (1'b1)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    icb_comp_slot  = '0;
    icb_comp_error = 1'b0;
    icb_wr_go_slot = '0;
    for (int unsigned j = 0; j < RSP_SRC; j++) begin
      icb_comp_slot  = icb_comp_slot | ({SLOT_W{comp_take_o[j]}} & rsp_msg_i[j].txn[SLOT_W-1:0]);
      icb_comp_error = icb_comp_error || (comp_take_o[j] && (rsp_msg_i[j].resp == RESP_ERR));
      icb_wr_go_slot = icb_wr_go_slot | ({SLOT_W{ord_wr_go_pick[j]}} & rsp_msg_i[j].txn[SLOT_W-1:0]);
    end
  end

  assign icb_comp_valid = (comp_take_o != '0);

  always_comb begin
    for (int unsigned j = 0; j < RSP_SRC; j++) begin
      slice_rsp_valid_o[j] = rsp_valid_i[j] && !ord_comp_request[j]
                        && (!ord_wr_go_request[j] || ord_wr_go_pick[j]);
      slice_rsp_msg_o[j]   = rsp_msg_i[j];
      if (ord_wr_go_pick[j]) begin
        slice_rsp_msg_o[j].txn     = lookup_txn;
        slice_rsp_msg_o[j].agent   = lookup_agent;
        slice_rsp_msg_o[j].ord_src = lookup_src;
        slice_rsp_msg_o[j].ord_seq = lookup_seq;
      end
    end
  end

endmodule
