module acb_odp
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
    parameter int unsigned REQ_SRC = 4,
    parameter int unsigned SNP_SRC = 2,
    parameter int unsigned RSP_SRC = 6,
    parameter int unsigned DAT_SRC = 6,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic                clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [SOCKET_W-1:0] socket_id_i,
    input logic                start_i,

    // die lanes, as at the top level
    input  logic      [NP-1:0]                       die_req_valid_i,
    input  acb_msg_t  [NP-1:0]                       die_req_msg_i,
    output logic      [NP-1:0]                       die_req_credit_o,
    input  logic      [NP-1:0]                       die_snp_valid_i,
    input  acb_msg_t  [NP-1:0]                       die_snp_msg_i,
    output logic      [NP-1:0]                       die_snp_credit_o,
    input  logic      [NP-1:0][   DIE_RSP_SLOTS-1:0] die_rsp_valid_i,
    input  acb_msg_t  [NP-1:0][   DIE_RSP_SLOTS-1:0] die_rsp_msg_i,
    output logic      [NP-1:0][DIE_RSP_CREDIT_W-1:0] die_rsp_credit_o,
    input  logic      [NP-1:0]                       die_dat_valid_i,
    input  acb_beat_t [NP-1:0]                       die_dat_beat_i,
    output logic      [NP-1:0]                       die_dat_credit_o,
    output logic      [NP-1:0]                       die_req_valid_o,
    output acb_msg_t  [NP-1:0]                       die_req_msg_o,
    input  logic      [NP-1:0]                       die_req_credit_i,
    output logic      [NP-1:0]                       die_snp_valid_o,
    output acb_msg_t  [NP-1:0]                       die_snp_msg_o,
    input  logic      [NP-1:0]                       die_snp_credit_i,
    output logic      [NP-1:0][   DIE_RSP_SLOTS-1:0] die_rsp_valid_o,
    output acb_msg_t  [NP-1:0][   DIE_RSP_SLOTS-1:0] die_rsp_msg_o,
    input  logic      [NP-1:0][DIE_RSP_CREDIT_W-1:0] die_rsp_credit_i,
    output logic      [NP-1:0]                       die_dat_valid_o,
    output acb_beat_t [NP-1:0]                       die_dat_beat_o,
    input  logic      [NP-1:0]                       die_dat_credit_i,

    // configuration
    input acb_route_range_t [ROUTE_RANGES-1:0]                   route_range_i,
    input logic             [ ROUTE_INTLV-1:0][    SOCKET_W-1:0] route_intlv_i,
    input logic             [             5:0]                   route_shift_i,
    input acb_quota_t       [          NP-1:0]                   rt_quota_i,
    input logic             [          NP-1:0]                   fenced_i,
    input logic             [          NP-1:0][QOS_WEIGHT_W-1:0] weight_i,

    // admitted local requests, to the requester tracker of their slice
    output logic     [NUM_SLICES-1:0]                  req_valid_o,
    output acb_msg_t [NUM_SLICES-1:0]                  req_msg_o,
    output logic     [NUM_SLICES-1:0][PEER_W-1:0]      req_peer_o,
    input  logic     [NUM_SLICES-1:0][    NP-1:0][1:0] rt_free_count_i,

    // home-node snoops, to the snoop engine of their slice
    output logic     [NUM_SLICES-1:0] snp_valid_o,
    output acb_msg_t [NUM_SLICES-1:0] snp_msg_o,
    input  logic     [NUM_SLICES-1:0] snp_ready_i,

    // responses, one port per lane at each slice, and beats per lane, steered by txn slice
    output logic      [NUM_SLICES-1:0][NP-1:0]      rsp_valid_o,
    output acb_msg_t  [NUM_SLICES-1:0][NP-1:0]      rsp_msg_o,
    output logic      [NUM_SLICES-1:0][NP-1:0]      dat_valid_o,
    output acb_beat_t [        NP-1:0]              dat_beat_o,
    // lane heads written into the line buffers, per slice, lane and side
    input  logic      [NUM_SLICES-1:0][NP-1:0][1:0] dat_written_i,

    // outbound sources, spread over the lanes
    input  logic      [REQ_SRC-1:0] out_req_valid_i,
    input  acb_msg_t  [REQ_SRC-1:0] out_req_msg_i,
    output logic      [REQ_SRC-1:0] out_req_ready_o,
    input  logic      [SNP_SRC-1:0] out_snp_valid_i,
    input  acb_msg_t  [SNP_SRC-1:0] out_snp_msg_i,
    output logic      [SNP_SRC-1:0] out_snp_ready_o,
    input  logic      [RSP_SRC-1:0] out_rsp_valid_i,
    input  acb_msg_t  [RSP_SRC-1:0] out_rsp_msg_i,
    output logic      [RSP_SRC-1:0] out_rsp_ready_o,
    input  logic      [DAT_SRC-1:0] out_dat_valid_i,
    input  acb_beat_t [DAT_SRC-1:0] out_dat_beat_i,
    output logic      [DAT_SRC-1:0] out_dat_ready_o,

    // ordered writes in the flits the link packers transfer, per link and slot
    input logic [NP-1:0][FLIT_SLOTS-1:0]                ord_sent_valid_i,
    input logic [NP-1:0][FLIT_SLOTS-1:0][ORD_SRC_W-1:0] ord_sent_src_i,

    // routing-error COMPs taken, one per cycle, and routing errors arriving, with the first of them
    output logic                   route_err_o,
    output logic [ROUTE_ERR_W-1:0] route_err_new_o,
    output logic [LINE_ADDR_W-1:0] route_err_addr_o,
    output logic [      TXN_W-1:0] route_err_txn_o,
    output logic [    AGENT_W-1:0] route_err_agent_o
);

  `include "acb_assert.svh"

  localparam int unsigned CLASS_W = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned LOCAL_RSP_DEPTH = 4;
  localparam int unsigned GRANT_DEPTH = 2;
  localparam int unsigned GRANT_SOURCE = RSP_SRC + NP;
  localparam int unsigned ORD_GRANT_SOURCE = GRANT_SOURCE + NUM_SLICES;
  localparam int unsigned RELEASE_SOURCE = ORD_GRANT_SOURCE + 1;
  localparam int unsigned RSP_SOURCES = RELEASE_SOURCE + 1;
  localparam int unsigned ICB_DEPTH = 128;
  localparam int unsigned SLOT_W = $clog2(ICB_DEPTH);
  localparam int unsigned ORD_SOURCES = 1 << ORD_SRC_W;
  localparam int unsigned DIE_CREDIT_MAX = (1 << ODP_CREDIT_W) - 1;

  // inbound request fifos
  logic     [         NP-1:0]                         req_pop;
  logic     [         NP-1:0]                         req_empty;
  acb_msg_t [         NP-1:0]                         req_head;

  // request pipeline per lane
  logic     [         NP-1:0]                         advance;
  logic     [         NP-1:0]                         check_valid;
  acb_msg_t [         NP-1:0]                         check_msg;
  logic     [         NP-1:0][  SOCKET_W-1:0]         check_home;
  logic     [         NP-1:0][    PEER_W-1:0]         check_peer;
  logic     [         NP-1:0][   CLASS_W-1:0]         check_class;
  logic     [         NP-1:0][   SLICE_W-1:0]         check_slice;
  logic     [         NP-1:0]                         check_error;
  logic     [         NP-1:0]                         check_ordered_msg;
  logic     [         NP-1:0]                         route_error;
  logic     [         NP-1:0]                         home_fenced;
  logic     [         NP-1:0]                         use_reservation;
  logic     [         NP-1:0]                         may_alloc;
  logic     [         NP-1:0]                         entry_granted;
  logic     [         NP-1:0]                         want_forward;
  logic     [         NP-1:0]                         want_retry;
  logic     [         NP-1:0]                         forward;
  logic     [         NP-1:0]                         retry;
  logic     [         NP-1:0]                         reject_request;
  logic     [         NP-1:0]                         reject;
  logic     [         NP-1:0]                         reject_pending;
  logic     [         NP-1:0]                         reject_held;
  logic                                               ord_hold;
  logic     [         NP-1:0]                         record_full;

  // ordered writes and fences, one lane per cycle to the commit buffer
  logic     [         NP-1:0]                         check_ordered;
  logic     [         NP-1:0]                         ord_request;
  logic     [         NP-1:0]                         ord_lane;
  logic                                               ord_any;
  // only the fields the commit buffer takes are read
  // verilator lint_off UNUSEDSIGNAL
  acb_msg_t                                           ord_msg;
  // verilator lint_on UNUSEDSIGNAL
  logic     [     PEER_W-1:0]                         ord_peer;
  logic     [    SLICE_W-1:0]                         ord_slice;
  logic                                               ord_error;
  logic                                               ord_fence;
  logic                                               ord_write;
  logic                                               ord_entry_free;
  logic                                               ord_entry_now;
  logic                                               ord_present;
  logic                                               ord_accept;
  logic                                               ord_order_retry;
  logic                                               ord_entry_retry;
  logic                                               ord_stale;
  logic     [     SLOT_W-1:0]                         ord_slot;
  logic     [  ORD_SEQ_W-1:0]                         ord_number;
  logic                                               ord_forward;
  logic                                               ord_err_now;
  logic     [         NP-1:0]                         ord_done;
  logic     [         NP-1:0]                         ord_entry_retry_lane;
  logic     [         NP-1:0]                         ord_pick;
  logic     [         NP-1:0]                         wait_valid;
  logic     [         NP-1:0]                         wait_retry;
  acb_msg_t [         NP-1:0]                         lane_msg;

  // order grants
  logic     [ NUM_SLICES-1:0][        NP-1:0]         icb_can_alloc;
  logic                                               ord_grant_valid;
  logic                                               ord_grant_write;
  logic     [     PEER_W-1:0]                         ord_grant_peer;
  logic     [    SLICE_W-1:0]                         ord_grant_slice;
  logic     [ NUM_SLICES-1:0]                         ord_grant_alloc;
  logic                                               ord_grant_entry;
  logic     [ORD_SOURCES-1:0]                         ord_slot_only;
  logic                                               ord_grant_empty;
  acb_msg_t                                           ord_grant_head;

  // ordered completions and WR_GOs of the requester trackers
  logic     [    RSP_SRC-1:0]                         ord_comp_take;
  logic     [    RSP_SRC-1:0]                         slice_rsp_valid;
  acb_msg_t [    RSP_SRC-1:0]                         slice_rsp_msg;
  logic                                               release_valid;
  logic                                               release_route_err;
  acb_msg_t                                           release_msg;

  // one forward per slice, and the quota state of each slice
  logic     [ NUM_SLICES-1:0][        NP-1:0]         forward_grant;
  logic     [ NUM_SLICES-1:0][        NP-1:0]         forward_won;
  logic     [ NUM_SLICES-1:0][        NP-1:0]         can_alloc;
  logic     [ NUM_SLICES-1:0][        NP-1:0]         reserved_any;

  // retried requesters per home and slice
  logic     [         NP-1:0][NUM_SLICES-1:0][NP-1:0] record_push;
  logic     [         NP-1:0][NUM_SLICES-1:0][NP-1:0] record_lane_full;
  logic     [         NP-1:0][   AGENT_W-1:0]         lane_agent;
  logic     [         NP-1:0][NUM_SLICES-1:0]         record_empty;

  // credit grants, one per slice
  logic     [ NUM_SLICES-1:0][   CLASS_W-1:0]         grant_peer;
  logic     [ NUM_SLICES-1:0]                         grant_send;
  logic     [ NUM_SLICES-1:0]                         grant_empty;
  acb_msg_t [ NUM_SLICES-1:0]                         grant_head;

  // retries and routing errors, one fifo per lane
  logic     [         NP-1:0]                         local_push;
  acb_msg_t [         NP-1:0]                         local_msg;
  logic     [         NP-1:0]                         local_full;
  logic     [         NP-1:0]                         local_empty;
  acb_msg_t [         NP-1:0]                         local_head;



  // outbound responses, grants and local ones after the slices' own
  logic     [RSP_SOURCES-1:0]                         out_rsp_valid;
  acb_msg_t [RSP_SOURCES-1:0]                         out_rsp_msg;
  logic     [RSP_SOURCES-1:0]                         out_rsp_ready;

  // inbound lanes
  acb_odp_in #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_in (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .die_req_valid_i (die_req_valid_i),
      .die_req_msg_i   (die_req_msg_i),
      .die_req_credit_o(die_req_credit_o),
      .die_snp_valid_i (die_snp_valid_i),
      .die_snp_msg_i   (die_snp_msg_i),
      .die_snp_credit_o(die_snp_credit_o),
      .die_rsp_valid_i (die_rsp_valid_i),
      .die_rsp_msg_i   (die_rsp_msg_i),
      .die_rsp_credit_o(die_rsp_credit_o),
      .die_dat_valid_i (die_dat_valid_i),
      .die_dat_beat_i  (die_dat_beat_i),
      .die_dat_credit_o(die_dat_credit_o),
      .req_pop_i       (req_pop),
      .req_empty_o     (req_empty),
      .req_head_o      (req_head),
      .snp_valid_o     (snp_valid_o),
      .snp_msg_o       (snp_msg_o),
      .snp_ready_i     (snp_ready_i),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_msg_o       (rsp_msg_o),
      .dat_valid_o     (dat_valid_o),
      .dat_beat_o      (dat_beat_o),
      .dat_written_i   (dat_written_i)
  );


  // request pipelines, one per lane
  for (genvar l = 0; l < NP; l++) begin : g_req_lane
    acb_odp_route #(
        .NUM_SOCKETS(NUM_SOCKETS)
    ) u_route (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .socket_id_i  (socket_id_i),
        .route_range_i(route_range_i),
        .route_intlv_i(route_intlv_i),
        .route_shift_i(route_shift_i),
        .advance_i    (advance[l]),
        .valid_i      (!req_empty[l]),
        .msg_i        (req_head[l]),
        .valid_o      (check_valid[l]),
        .msg_o        (check_msg[l]),
        .home_o       (check_home[l]),
        .peer_o       (check_peer[l]),
        .slice_o      (check_slice[l]),
        .ordered_o    (check_ordered_msg[l]),
        .error_o      (route_error[l])
    );

    assign req_pop[l] = advance[l] && !req_empty[l];

    // admission
    assign check_class[l] = CLASS_W'(check_peer[l]);

    // An ordered resend whose order grant reserved no entry is admitted like a new request.
    assign entry_granted[l] = check_msg[l].granted
                           && !(check_ordered[l] && ord_slot_only[check_msg[l].ord_src]);

    always_comb begin
      use_reservation[l] = 1'b0;
      may_alloc[l]       = 1'b0;
      for (int unsigned p = 0; p < NP; p++) begin
        if (check_class[l] == CLASS_W'(p)) begin
          use_reservation[l] = entry_granted[l] && reserved_any[check_slice[l]][p];
          may_alloc[l]       = can_alloc[check_slice[l]][p] && record_empty[p][check_slice[l]];
        end
      end
    end

    // A resend that holds a reservation still takes its entry, which the fence then ends, so the
    // reservation is used up.
    always_comb begin
      home_fenced[l] = 1'b0;
      for (int unsigned p = 0; p < NP; p++) begin
        if (check_class[l] == CLASS_W'(p)) begin
          home_fenced[l] = fenced_i[p];
        end
      end
    end

    // A request counted as a routing error stays one while it waits for its COMP, even if its home
    // is unfenced meanwhile, so the error count and the COMPs agree.
    assign check_error[l] = route_error[l] || (home_fenced[l] && !use_reservation[l]) || reject_held[l];

    assign check_ordered[l] = check_valid[l] && check_ordered_msg[l];
    assign want_forward[l] = check_valid[l] && !check_ordered[l] && !check_error[l]
                          && (use_reservation[l] || may_alloc[l]);
    assign want_retry[l] = check_valid[l] && !check_ordered[l] && !check_error[l] && !want_forward[l];

    always_comb begin
      forward[l] = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        forward[l] = forward[l] || forward_grant[s][l];
      end
    end

    assign retry[l] = want_retry[l] && !local_full[l] && !record_full[l];
    assign reject_pending[l] = check_valid[l] && !check_ordered[l] && check_error[l];
    assign reject_request[l] = reject_pending[l] && !local_full[l];
    assign advance[l] = !check_valid[l] || forward[l] || retry[l] || reject[l] || ord_done[l];

    always_comb begin
      record_full[l] = 1'b0;
      for (int unsigned p = 0; p < NP; p++) begin
        record_full[l] = record_full[l]
                      || (record_lane_full[p][check_slice[l]][l] && (check_class[l] == CLASS_W'(p)));
      end
    end

    // retry or routing error toward the requester
    assign local_push[l] = retry[l] || reject[l] || wait_retry[l]
                        || (ord_lane[l] && ord_present && (ord_order_retry || ord_entry_retry || ord_stale));

    // Answers start from zero and take only the fields their form carries, so nothing else of
    // the request (device, granted, sockets) reaches the die.
    always_comb begin
      local_msg[l]       = '0;
      local_msg[l].txn   = check_msg[l].txn;
      local_msg[l].agent = check_msg[l].agent;
      if (check_ordered[l]) begin
        local_msg[l].ord_src = check_msg[l].ord_src;
        local_msg[l].ord_seq = check_msg[l].ord_seq;
      end
      if (check_ordered[l] ? ord_stale : check_error[l]) begin
        local_msg[l].opcode  = OP_COMP;
        local_msg[l].resp    = RESP_ERR;
        local_msg[l].ordered = check_ordered[l];
      end else begin
        local_msg[l].opcode     = OP_RETRY;
        local_msg[l].addr       = check_msg[l].addr;
        local_msg[l].dst_socket = check_home[l];
        if (check_ordered[l] && (ord_order_retry || wait_retry[l])) begin
          local_msg[l].ordered = 1'b1;
          if (!wait_retry[l] && (ord_fence || ord_error)) begin
            local_msg[l].dst_socket = socket_id_i;
          end
        end
      end
    end

    // an accepted ordered write carries its slot as txn and its link number
    always_comb begin
      lane_msg[l] = check_msg[l];
      if (check_ordered[l]) begin
        lane_msg[l].txn     = TXN_W'(ord_slot);
        lane_msg[l].ord_seq = ord_number;
      end
    end

    assign ord_entry_retry_lane[l] = ord_lane[l] && ord_present && ord_entry_retry;
    assign ord_done[l] = wait_retry[l] || (ord_lane[l] && ord_present
                      && ((ord_accept && !ord_forward) || ord_order_retry || ord_entry_retry || ord_stale));

    assign wait_valid[l] = check_ordered[l] && (check_msg[l].opcode == OP_WR_DEVICE) && !check_error[l]
                        && !local_full[l];

    // verilator lint_off PINCONNECTEMPTY
    acb_fifo #(
        .T    (acb_msg_t),
        .DEPTH(LOCAL_RSP_DEPTH)
    ) u_local_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (local_push[l]),
        .data_i (local_msg[l]),
        .full_o (local_full[l]),
        .pop_i  (out_rsp_ready[RSP_SRC+l]),
        .data_o (local_head[l]),
        .empty_o(local_empty[l]),
        .count_o()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // forwarding, quota and reservations per slice
  acb_odp_alloc #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .RT_DEPTH   (RT_DEPTH)
  ) u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .socket_id_i      (socket_id_i),
      .rt_quota_i       (rt_quota_i),
      .weight_i         (weight_i),
      .check_valid_i    (check_valid),
      .check_error_i    (check_error),
      .check_ordered_i  (check_ordered),
      .check_peer_i     (check_peer),
      .check_slice_i    (check_slice),
      .use_reservation_i(use_reservation),
      .want_forward_i   (want_forward),
      .lane_msg_i       (lane_msg),
      .ord_lane_i       (ord_lane),
      .ord_write_i      (ord_write),
      .ord_error_i      (ord_error),
      .ord_forward_i    (ord_forward),
      .ord_grant_valid_i(ord_grant_valid),
      .ord_grant_write_i(ord_grant_write),
      .ord_grant_entry_i(ord_grant_entry),
      .ord_grant_peer_i (ord_grant_peer),
      .ord_grant_slice_i(ord_grant_slice),
      .grant_send_i     (grant_send),
      .grant_peer_i     (grant_peer),
      .record_empty_i   (record_empty),
      .forward_won_o    (forward_won),
      .forward_grant_o  (forward_grant),
      .ord_grant_alloc_o(ord_grant_alloc),
      .can_alloc_o      (can_alloc),
      .reserved_any_o   (reserved_any),
      .icb_can_alloc_o  (icb_can_alloc),
      .req_valid_o      (req_valid_o),
      .req_msg_o        (req_msg_o),
      .req_peer_o       (req_peer_o),
      .rt_free_count_i  (rt_free_count_i)
  );

  // retried requesters and credit grants
  always_comb begin
    for (int unsigned l = 0; l < NP; l++) begin
      lane_agent[l] = check_msg[l].agent;
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_home
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_class
      always_comb begin
        for (int unsigned l = 0; l < NP; l++) begin
          record_push[p][s][l] = (retry[l] || ord_entry_retry_lane[l]) && (check_class[l] == CLASS_W'(p))
                              && (check_slice[l] == SLICE_W'(s));
        end
      end
    end
  end

  acb_odp_grant #(
      .NUM_SOCKETS    (NUM_SOCKETS),
      .LOCAL_RSP_DEPTH(LOCAL_RSP_DEPTH),
      .GRANT_DEPTH    (GRANT_DEPTH)
  ) u_grant (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .socket_id_i       (socket_id_i),
      .record_push_i     (record_push),
      .push_agent_i      (lane_agent),
      .record_lane_full_o(record_lane_full),
      .record_empty_o    (record_empty),
      .can_alloc_i       (can_alloc),
      .hold_i            (ord_grant_alloc),
      .grant_send_o      (grant_send),
      .grant_peer_o      (grant_peer),
      .local_pop_i       (out_rsp_ready[RSP_SRC+:NP]),
      .local_head_i      (local_head),
      .grant_pop_i       (out_rsp_ready[GRANT_SOURCE+:NUM_SLICES]),
      .grant_empty_o     (grant_empty),
      .grant_head_o      (grant_head)
  );

  // ordered requests, one lane per cycle in turn
  always_comb begin
    for (int unsigned l = 0; l < NP; l++) begin
      ord_request[l] = check_ordered[l] && !local_full[l] && !ord_hold
                    && !(record_full[l] && (check_msg[l].opcode == OP_WR_DEVICE) && !check_error[l]);
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_rr_arb #(
      .N(NP)
  ) u_ord_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ord_request),
      .grant_o      (ord_pick),
      .grant_index_o(),
      .advance_i    (1'b1)
  );
  // verilator lint_on PINCONNECTEMPTY

  // A lane whose write is order-retried without a turn is not shown in the same cycle.
  assign ord_lane = ord_pick & ~wait_retry;

  always_comb begin
    ord_msg        = '0;
    ord_peer       = '0;
    ord_slice      = '0;
    ord_error      = 1'b0;
    ord_entry_free = 1'b0;
    ord_entry_now  = 1'b0;
    for (int unsigned l = 0; l < NP; l++) begin
      if (ord_lane[l]) begin
        ord_msg        = check_msg[l];
        ord_peer       = check_peer[l];
        ord_slice      = check_slice[l];
        ord_error      = check_error[l];
        ord_entry_free = use_reservation[l] || may_alloc[l];
        ord_entry_now  = forward_won[check_slice[l]][l];
      end
    end
  end

  // A write that could take an entry but lost its slice to another lane is not shown, so it
  // holds instead of being retried.
  assign ord_any     = (ord_lane != '0);
  assign ord_fence   = (ord_msg.opcode == OP_FENCE);
  assign ord_write   = !ord_fence;
  // A write with a routing error is counted when the commit buffer takes it, not when its COMP is
  // released, because the slot keeps no address for the log.
  assign ord_present = ord_any && (ord_fence || ord_error || !ord_entry_free || ord_entry_now);
  assign ord_forward = ord_accept && ord_write && !ord_error;
  assign ord_err_now = ord_present && (ord_stale || (ord_accept && ord_write && ord_error));

  acb_odp_ord #(
      .NUM_SOCKETS    (NUM_SOCKETS),
      .RSP_SRC        (RSP_SRC),
      .ICB_DEPTH      (ICB_DEPTH),
      .LOCAL_RSP_DEPTH(LOCAL_RSP_DEPTH),
      .GRANT_DEPTH    (GRANT_DEPTH)
  ) u_ord (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .socket_id_i        (socket_id_i),
      .req_valid_i        (ord_present),
      .req_fence_i        (ord_fence),
      .req_error_i        (ord_error),
      .req_peer_i         (ord_peer),
      .req_slice_i        (ord_slice),
      .req_msg_i          (ord_msg),
      .req_entry_ok_i     (ord_entry_free),
      .req_accept_o       (ord_accept),
      .req_order_retry_o  (ord_order_retry),
      .req_entry_retry_o  (ord_entry_retry),
      .req_stale_o        (ord_stale),
      .req_slot_o         (ord_slot),
      .req_number_o       (ord_number),
      .slot_only_o        (ord_slot_only),
      .wait_valid_i       (wait_valid),
      .wait_msg_i         (check_msg),
      .wait_peer_i        (check_peer),
      .wait_slice_i       (check_slice),
      .wait_retry_o       (wait_retry),
      .can_alloc_i        (icb_can_alloc),
      .grant_valid_o      (ord_grant_valid),
      .grant_write_o      (ord_grant_write),
      .grant_entry_o      (ord_grant_entry),
      .grant_peer_o       (ord_grant_peer),
      .grant_slice_o      (ord_grant_slice),
      .grant_pop_i        (out_rsp_ready[ORD_GRANT_SOURCE]),
      .grant_empty_o      (ord_grant_empty),
      .grant_head_o       (ord_grant_head),
      .local_pop_i        (out_rsp_ready[RSP_SRC+:NP]),
      .local_head_i       (local_head),
      .rsp_valid_i        (out_rsp_valid_i),
      .rsp_msg_i          (out_rsp_msg_i),
      .comp_take_o        (ord_comp_take),
      .slice_rsp_valid_o  (slice_rsp_valid),
      .slice_rsp_msg_o    (slice_rsp_msg),
      .release_valid_o    (release_valid),
      .release_msg_o      (release_msg),
      .release_ready_i    (out_rsp_ready[RELEASE_SOURCE]),
      .release_route_err_o(release_route_err),
      .sent_valid_i       (ord_sent_valid_i),
      .sent_src_i         (ord_sent_src_i)
  );

  // routing-error COMPs and the error log
  acb_odp_reject #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_reject (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pending_i        (reject_pending),
      .request_i        (reject_request),
      .lane_msg_i       (check_msg),
      .ord_msg_i        (ord_msg),
      .ord_err_i        (ord_err_now),
      .reject_o         (reject),
      .held_o           (reject_held),
      .ord_hold_o       (ord_hold),
      .route_err_o      (route_err_o),
      .route_err_new_o  (route_err_new_o),
      .route_err_addr_o (route_err_addr_o),
      .route_err_txn_o  (route_err_txn_o),
      .route_err_agent_o(route_err_agent_o)
  );

  // outbound channels
  assign out_rsp_valid = {
    release_valid, ~ord_grant_empty, ~grant_empty, ~local_empty, slice_rsp_valid
  };
  assign out_rsp_msg = {release_msg, ord_grant_head, grant_head, local_head, slice_rsp_msg};
  assign out_rsp_ready_o = out_rsp_ready[RSP_SRC-1:0] | ord_comp_take;

  acb_odp_out #(
      .T         (acb_msg_t),
      .SOURCES   (REQ_SRC),
      .LANES     (NP),
      .CREDIT_MAX(DIE_CREDIT_MAX)
  ) u_out_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  (out_req_valid_i),
      .src_data_i   (out_req_msg_i),
      .src_ready_o  (out_req_ready_o),
      .lane_credit_i(die_req_credit_i),
      .lane_valid_o (die_req_valid_o),
      .lane_data_o  (die_req_msg_o)
  );

  acb_odp_out #(
      .T         (acb_msg_t),
      .SOURCES   (SNP_SRC),
      .LANES     (NP),
      .CREDIT_MAX(DIE_CREDIT_MAX)
  ) u_out_snp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  (out_snp_valid_i),
      .src_data_i   (out_snp_msg_i),
      .src_ready_o  (out_snp_ready_o),
      .lane_credit_i(die_snp_credit_i),
      .lane_valid_o (die_snp_valid_o),
      .lane_data_o  (die_snp_msg_o)
  );

  acb_odp_out #(
      .T         (acb_msg_t),
      .SOURCES   (RSP_SOURCES),
      .LANES     (NP),
      .SLOTS     (DIE_RSP_SLOTS),
      .RET_W     (DIE_RSP_CREDIT_W),
      .CREDIT_MAX(DIE_CREDIT_MAX)
  ) u_out_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  (out_rsp_valid),
      .src_data_i   (out_rsp_msg),
      .src_ready_o  (out_rsp_ready),
      .lane_credit_i(die_rsp_credit_i),
      .lane_valid_o (die_rsp_valid_o),
      .lane_data_o  (die_rsp_msg_o)
  );

  acb_odp_out #(
      .T         (acb_beat_t),
      .SOURCES   (DAT_SRC),
      .LANES     (NP),
      .CREDIT_MAX(DIE_CREDIT_MAX)
  ) u_out_dat (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  (out_dat_valid_i),
      .src_data_i   (out_dat_beat_i),
      .src_ready_o  (out_dat_ready_o),
      .lane_credit_i(die_dat_credit_i),
      .lane_valid_o (die_dat_valid_o),
      .lane_data_o  (die_dat_beat_o)
  );

`ifndef SYNTHESIS
  // a write released with a routing error was counted when the commit buffer took it
  int unsigned ord_route_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_route_open <= 0;
    end else begin
      ord_route_open <= ord_route_open + 32'(ord_present && ord_accept && ord_write && ord_error)
                        - 32'(release_route_err);
    end
  end

  `ACB_ASSERT(ord_route_counted, release_route_err |-> ord_route_open != 0)
  // A resend with its reservation competes only with the other lanes for its slice.
  logic [NP-1:0][CLASS_W:0] reserved_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_wait_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NP; l++) begin
        if (check_valid[l] && !check_ordered[l] && use_reservation[l] && !forward[l]) begin
          reserved_wait_q[l] <= reserved_wait_q[l] + 1'b1;
        end else begin
          reserved_wait_q[l] <= '0;
        end
      end
    end
  end

  for (genvar l = 0; l < NP; l++) begin : g_lane_req_checks
    `ACB_ASSERT(granted_has_reservation,
                check_valid[l] && !check_error[l] && entry_granted[l]
                && !(check_ordered[l] && (check_msg[l].opcode == OP_FENCE)) |-> use_reservation[l])
    `ACB_ASSERT(one_outcome, $onehot0({forward[l], retry[l], reject[l]}))
    `ACB_ASSERT(reserved_forward_bound, 32'(reserved_wait_q[l]) < NP)
    `ACB_ASSERT(local_push_room, local_push[l] |-> !local_full[l])
  end

`endif

endmodule
