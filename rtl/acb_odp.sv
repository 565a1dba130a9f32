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
    input  logic      [NP-1:0] die_req_valid_i,
    input  acb_msg_t  [NP-1:0] die_req_msg_i,
    output logic      [NP-1:0] die_req_credit_o,
    input  logic      [NP-1:0] die_snp_valid_i,
    input  acb_msg_t  [NP-1:0] die_snp_msg_i,
    output logic      [NP-1:0] die_snp_credit_o,
    input  logic      [NP-1:0] die_rsp_valid_i,
    input  acb_msg_t  [NP-1:0] die_rsp_msg_i,
    output logic      [NP-1:0] die_rsp_credit_o,
    input  logic      [NP-1:0] die_dat_valid_i,
    input  acb_beat_t [NP-1:0] die_dat_beat_i,
    output logic      [NP-1:0] die_dat_credit_o,
    output logic      [NP-1:0] die_req_valid_o,
    output acb_msg_t  [NP-1:0] die_req_msg_o,
    input  logic      [NP-1:0] die_req_credit_i,
    output logic      [NP-1:0] die_snp_valid_o,
    output acb_msg_t  [NP-1:0] die_snp_msg_o,
    input  logic      [NP-1:0] die_snp_credit_i,
    output logic      [NP-1:0] die_rsp_valid_o,
    output acb_msg_t  [NP-1:0] die_rsp_msg_o,
    input  logic      [NP-1:0] die_rsp_credit_i,
    output logic      [NP-1:0] die_dat_valid_o,
    output acb_beat_t [NP-1:0] die_dat_beat_o,
    input  logic      [NP-1:0] die_dat_credit_i,

    // configuration
    input acb_route_range_t [ROUTE_RANGES-1:0]               route_range_i,
    input logic             [ ROUTE_INTLV-1:0][SOCKET_W-1:0] route_intlv_i,
    input logic             [             5:0]               route_shift_i,
    input acb_quota_t       [          NP-1:0]               rt_quota_i,
    input logic             [          NP-1:0]               fenced_i,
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

    // responses and beats per lane, steered by txn slice
    output logic      [NUM_SLICES-1:0][NP-1:0] rsp_valid_o,
    output acb_msg_t  [        NP-1:0]         rsp_msg_o,
    output logic      [NUM_SLICES-1:0][NP-1:0] dat_valid_o,
    output acb_beat_t [        NP-1:0]         dat_beat_o,
    // beats written into the line buffers, per slice, lane and side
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
  localparam int unsigned QOS_CLASS_W = $clog2(NP);
  localparam int unsigned RT_ENTRIES = RT_DEPTH / NUM_SLICES;
  localparam int unsigned RETRY_DEPTH = 1 << AGENT_W;
  localparam int unsigned RETRY_COUNT_W = 8;
  localparam int unsigned LOCAL_RSP_DEPTH = 4;
  localparam int unsigned GRANT_DEPTH = 2;
  localparam int unsigned RETRY_HELD_W = $clog2(NP * LOCAL_RSP_DEPTH + 1);
  localparam int unsigned RSP_SOURCES = RSP_SRC + 2 * NP + 2;
  localparam int unsigned ORD_GRANT_SOURCE = RSP_SRC + 2 * NP;
  localparam int unsigned RELEASE_SOURCE = RSP_SRC + 2 * NP + 1;
  localparam int unsigned ICB_DEPTH = 128;
  localparam int unsigned SLOT_W = $clog2(ICB_DEPTH);
  localparam int unsigned ORD_SOURCES = 1 << ORD_SRC_W;
  localparam int unsigned DIE_CREDIT_MAX = (1 << ODP_CREDIT_W) - 1;
  localparam logic [2:0] SOCKETS = 3'(NUM_SOCKETS);
  localparam int unsigned DAT_FREE_W = $clog2(2 * NUM_SLICES + 1);

  // inbound request fifos
  logic      [         NP-1:0]                                 req_pop;
  logic      [         NP-1:0]                                 req_empty;
  acb_msg_t  [         NP-1:0]                                 req_head;

  // request pipeline per lane
  logic      [         NP-1:0]                                 advance;
  logic      [         NP-1:0]                                 check_valid;
  acb_msg_t  [         NP-1:0]                                 check_msg;
  logic      [         NP-1:0][   SOCKET_W-1:0]                check_home;
  logic      [         NP-1:0][     PEER_W-1:0]                check_peer;
  logic      [         NP-1:0][    CLASS_W-1:0]                check_class;
  logic      [         NP-1:0][    SLICE_W-1:0]                check_slice;
  logic      [         NP-1:0]                                 check_error;
  logic      [         NP-1:0]                                 route_error;
  logic      [         NP-1:0]                                 home_fenced;
  logic      [         NP-1:0]                                 use_reservation;
  logic      [         NP-1:0]                                 may_alloc;
  logic      [         NP-1:0]                                 entry_granted;
  logic      [         NP-1:0]                                 want_forward;
  logic      [         NP-1:0]                                 want_retry;
  logic      [         NP-1:0]                                 forward;
  logic      [         NP-1:0]                                 retry;
  logic      [         NP-1:0]                                 reject_request;
  logic      [         NP-1:0]                                 reject;
  logic      [         NP-1:0]                                 reject_grant;
  logic      [         NP-1:0]                                 reject_pending;
  logic      [         NP-1:0]                                 reject_held_q;
  logic      [         NP-1:0][         NP-1:0]                reject_before;
  logic      [         NP-1:0][         NP-1:0]                reject_before_q;
  // only the logged fields are read
  // verilator lint_off UNUSEDSIGNAL
  acb_msg_t                                                    reject_msg;
  logic      [         NP-1:0]                                 reject_new;
  logic      [ ROUTE_ERR_W-1:0]                                 reject_new_count;
  // verilator lint_on UNUSEDSIGNAL
  logic      [         NP-1:0]                                 record_full;

  // ordered writes and fences, one lane per cycle to the commit buffer
  logic      [         NP-1:0]                                 check_ordered;
  logic      [         NP-1:0]                                 ord_request;
  logic      [         NP-1:0]                                 ord_lane;
  logic                                                        ord_any;
  // only the fields the commit buffer takes are read
  // verilator lint_off UNUSEDSIGNAL
  acb_msg_t                                                    ord_msg;
  // verilator lint_on UNUSEDSIGNAL
  logic      [     PEER_W-1:0]                                 ord_peer;
  logic      [    SLICE_W-1:0]                                 ord_slice;
  logic                                                        ord_error;
  logic                                                        ord_fence;
  logic                                                        ord_write;
  logic                                                        ord_entry_free;
  logic                                                        ord_entry_now;
  logic                                                        ord_present;
  logic                                                        ord_accept;
  logic                                                        ord_order_retry;
  logic                                                        ord_entry_retry;
  logic                                                        ord_stale;
  logic      [     SLOT_W-1:0]                                 ord_slot;
  logic      [  ORD_SEQ_W-1:0]                                 ord_number;
  logic                                                        ord_forward;
  logic                                                        ord_err_now;
  logic      [         NP-1:0]                                 ord_done;
  logic      [         NP-1:0]                                 ord_entry_retry_lane;
  acb_msg_t  [         NP-1:0]                                 lane_msg;

  // order grants
  logic      [ NUM_SLICES-1:0][         NP-1:0]                icb_can_alloc;
  logic                                                        ord_grant_valid;
  logic                                                        ord_grant_write;
  logic      [    AGENT_W-1:0]                                 ord_grant_agent;
  logic      [  ORD_SRC_W-1:0]                                 ord_grant_src;
  logic      [  ORD_SEQ_W-1:0]                                 ord_grant_seq;
  logic      [     PEER_W-1:0]                                 ord_grant_peer;
  logic      [    SLICE_W-1:0]                                 ord_grant_slice;
  logic      [ NUM_SLICES-1:0]                                 ord_grant_alloc;
  logic                                                        ord_grant_entry;
  logic      [ORD_SOURCES-1:0]                                 ord_slot_only;
  acb_msg_t                                                    ord_grant_msg;
  logic                                                        ord_grant_full;
  logic                                                        ord_grant_empty;
  acb_msg_t                                                    ord_grant_head;

  // ordered completions and WR_GOs of the requester trackers
  logic      [    RSP_SRC-1:0]                                 ord_comp_request;
  logic      [    RSP_SRC-1:0]                                 ord_comp_take;
  logic      [    RSP_SRC-1:0]                                 ord_wr_go_request;
  logic      [    RSP_SRC-1:0]                                 ord_wr_go_pick;
  logic                                                        icb_comp_valid;
  logic      [     SLOT_W-1:0]                                 icb_comp_slot;
  logic                                                        icb_comp_error;
  logic      [     SLOT_W-1:0]                                 icb_wr_go_slot;
  logic      [    TXN_W-1:0]                                   lookup_txn;
  logic      [  AGENT_W-1:0]                                   lookup_agent;
  logic      [  ORD_SRC_W-1:0]                                 lookup_src;
  logic      [  ORD_SEQ_W-1:0]                                 lookup_seq;
  logic      [    RSP_SRC-1:0]                                 slice_rsp_valid;
  acb_msg_t  [    RSP_SRC-1:0]                                 slice_rsp_msg;
  logic                                                        release_valid;
  logic                                                        release_route_err;
  acb_msg_t                                                    release_raw;
  acb_msg_t                                                    release_msg;
  logic      [RETRY_HELD_W-1:0]                                ord_retry_held_q;

  // one forward per slice
  logic      [ NUM_SLICES-1:0][         NP-1:0]                forward_request;
  logic      [ NUM_SLICES-1:0][         NP-1:0]                forward_grant;
  logic      [ NUM_SLICES-1:0][         NP-1:0]                forward_won;
  logic      [ NUM_SLICES-1:0]                                 forward_any;
  logic      [ NUM_SLICES-1:0]                                 forward_reserved;
  logic      [ NUM_SLICES-1:0][     PEER_W-1:0]                forward_peer;
  acb_msg_t  [ NUM_SLICES-1:0]                                 forward_msg;

  // quota per slice
  logic      [ NUM_SLICES-1:0]                                 alloc_valid;
  // the quota port is [-1:0] with a single peer
  // verilator lint_off ASCRANGE
  logic      [ NUM_SLICES-1:0][QOS_CLASS_W-1:0]                alloc_class;
  // verilator lint_on ASCRANGE
  logic       [NUM_SLICES-1:0][           NP-1:0]                    can_alloc;
  logic       [NUM_SLICES-1:0][           NP-1:0]                    asking;
  logic       [NUM_SLICES-1:0][           NP-1:0][    QOS_CNT_W-1:0] rt_used;
  logic       [NUM_SLICES-1:0][           NP-1:0][    QOS_CNT_W-1:0] reserved_q;
  logic      [ NUM_SLICES-1:0][         NP-1:0]                reserved_any;

  // retried requesters per home
  logic      [         NP-1:0][         NP-1:0]                record_push;
  logic      [         NP-1:0][         NP-1:0]                record_lane_full;
  logic      [         NP-1:0][         NP-1:0][  AGENT_W-1:0] lane_agent;
  logic      [         NP-1:0]                                 record_pop;
  logic      [         NP-1:0]                                 record_empty;
  logic      [         NP-1:0]                                 head_valid;
  logic      [         NP-1:0][    AGENT_W-1:0]                head_agent;
  logic      [         NP-1:0][    SLICE_W-1:0]                head_slice;

  // credit grants, one per slice and one per home
  logic      [ NUM_SLICES-1:0][         NP-1:0]                grant_candidate;
  logic      [ NUM_SLICES-1:0][         NP-1:0]                grant_onehot;
  logic      [ NUM_SLICES-1:0][    CLASS_W-1:0]                grant_peer;
  logic      [ NUM_SLICES-1:0]                                 grant_send;
  logic      [         NP-1:0]                                 grant_push;
  acb_msg_t  [         NP-1:0]                                 grant_msg;
  logic      [         NP-1:0]                                 grant_full;
  logic      [         NP-1:0]                                 grant_empty;
  acb_msg_t  [         NP-1:0]                                 grant_head;

  // retries and routing errors, one fifo per lane
  logic      [         NP-1:0]                                 local_push;
  acb_msg_t  [         NP-1:0]                                 local_msg;
  logic      [         NP-1:0]                                 local_full;
  logic      [         NP-1:0]                                 local_empty;
  acb_msg_t  [         NP-1:0]                                 local_head;
  logic      [         NP-1:0][RETRY_HELD_W-1:0]               retry_held_q;
  logic      [         NP-1:0]                                 retry_held;

  // inbound snoops
  logic      [         NP-1:0]                                 snp_pop;
  logic      [         NP-1:0]                                 snp_empty;
  acb_msg_t  [         NP-1:0]                                 snp_head;
  logic      [ NUM_SLICES-1:0][         NP-1:0]                snp_request;
  logic      [ NUM_SLICES-1:0][         NP-1:0]                snp_grant;
  logic      [ NUM_SLICES-1:0]                                 snp_locked_q;
  logic      [ NUM_SLICES-1:0][         NP-1:0]                snp_locked_grant_q;

  // inbound responses and beats
  logic      [         NP-1:0]                                 rsp_valid_q;
  acb_msg_t  [         NP-1:0]                                 rsp_msg_q;
  logic      [         NP-1:0]                                 dat_valid_q;
  logic      [         NP-1:0][ DAT_FREE_W-1:0]                dat_written_count;
  acb_beat_t [         NP-1:0]                                 dat_beat_q;

  // outbound responses, grants and local ones after the slices' own
  logic      [RSP_SOURCES-1:0]                                 out_rsp_valid;
  acb_msg_t  [RSP_SOURCES-1:0]                                 out_rsp_msg;
  logic      [RSP_SOURCES-1:0]                                 out_rsp_ready;
  // fill levels and pending counts are not needed here
  // verilator lint_off PINCONNECTEMPTY
  for (genvar l = 0; l < NP; l++) begin : g_lane_in
    acb_fifo #(
        .T    (acb_msg_t),
        .DEPTH(ODP_CREDITS_REQ)
    ) u_req_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (die_req_valid_i[l]),
        .data_i (die_req_msg_i[l]),
        .full_o (),
        .pop_i  (req_pop[l]),
        .data_o (req_head[l]),
        .empty_o(req_empty[l]),
        .count_o()
    );

    acb_credit_return #(
        .INIT(ODP_CREDITS_REQ)
    ) u_req_credit (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (start_i),
        .free_i   (req_pop[l]),
        .return_o (die_req_credit_o[l]),
        .pending_o()
    );

    acb_fifo #(
        .T    (acb_msg_t),
        .DEPTH(ODP_CREDITS_SNP)
    ) u_snp_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (die_snp_valid_i[l]),
        .data_i (die_snp_msg_i[l]),
        .full_o (),
        .pop_i  (snp_pop[l]),
        .data_o (snp_head[l]),
        .empty_o(snp_empty[l]),
        .count_o()
    );

    acb_credit_return #(
        .INIT(ODP_CREDITS_SNP)
    ) u_snp_credit (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (start_i),
        .free_i   (snp_pop[l]),
        .return_o (die_snp_credit_o[l]),
        .pending_o()
    );

    // Responses and beats are always taken by the slices, so one register per lane stands in
    // for the fifo that the advertised credits would otherwise need.
    acb_credit_return #(
        .INIT(ODP_CREDITS_RSP)
    ) u_rsp_credit (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (start_i),
        .free_i   (rsp_valid_q[l]),
        .return_o (die_rsp_credit_o[l]),
        .pending_o()
    );

    // A beat frees its credit only when it is written into its bank, because the slice
    // staging FIFOs are sized to the lane credits and bank contention can hold them.
    always_comb begin
      dat_written_count[l] = '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        for (int unsigned side = 0; side < 2; side++) begin
          dat_written_count[l] = dat_written_count[l] + DAT_FREE_W'(dat_written_i[s][l][side]);
        end
      end
    end

    acb_credit_return #(
        .INIT  (ODP_CREDITS_DAT),
        .FREE_W(DAT_FREE_W)
    ) u_dat_credit (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (start_i),
        .free_i   (dat_written_count[l]),
        .return_o (die_dat_credit_o[l]),
        .pending_o()
    );
  end
  // verilator lint_on PINCONNECTEMPTY

  // responses and beats by txn slice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      dat_valid_q <= '0;
    end else begin
      rsp_valid_q <= die_rsp_valid_i;
      dat_valid_q <= die_dat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_msg_q  <= die_rsp_msg_i;
    dat_beat_q <= die_dat_beat_i;
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned l = 0; l < NP; l++) begin
        rsp_valid_o[s][l] = rsp_valid_q[l] && (txn_unpack(rsp_msg_q[l].txn).slice == SLICE_W'(s));
        dat_valid_o[s][l] = dat_valid_q[l] && (txn_unpack(dat_beat_q[l].tag.txn).slice == SLICE_W'(s));
      end
    end
  end

  assign rsp_msg_o  = rsp_msg_q;
  assign dat_beat_o = dat_beat_q;

  // snoops by address slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_snp_slice
    logic [NP-1:0] ready_heads;

    always_comb begin
      for (int unsigned l = 0; l < NP; l++) begin
        ready_heads[l] = !snp_empty[l] && (slice_of(snp_head[l].addr) == SLICE_W'(s));
      end
    end

    // keep the offered snoop until the engine takes it
    assign snp_request[s] = snp_locked_q[s] ? snp_locked_grant_q[s] : ready_heads;

    // verilator lint_off PINCONNECTEMPTY
    acb_rr_arb #(
        .N(NP)
    ) u_snp_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (snp_request[s]),
        .grant_o      (snp_grant[s]),
        .grant_index_o(),
        .advance_i    (snp_ready_i[s])
    );
    // verilator lint_on PINCONNECTEMPTY

    assign snp_valid_o[s] = (snp_request[s] != '0);

    always_comb begin
      snp_msg_o[s] = '0;
      for (int unsigned l = 0; l < NP; l++) begin
        snp_msg_o[s] = snp_msg_o[s] | ({MSG_W{snp_grant[s][l]}} & snp_head[l]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snp_locked_q[s]       <= 1'b0;
        snp_locked_grant_q[s] <= '0;
      end else begin
        snp_locked_q[s]       <= snp_valid_o[s] && !snp_ready_i[s];
        snp_locked_grant_q[s] <= snp_grant[s];
      end
    end
  end

  always_comb begin
    snp_pop = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (snp_valid_o[s] && snp_ready_i[s]) begin
        snp_pop = snp_pop | snp_grant[s];
      end
    end
  end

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
        .error_o      (route_error[l])
    );

    assign req_pop[l] = advance[l] && !req_empty[l];

    // admission
    assign check_class[l] = CLASS_W'(check_peer[l]);
    assign check_slice[l] = slice_of(check_msg[l].addr);

    // An ordered resend whose order grant reserved no entry is admitted like a new request.
    assign entry_granted[l] = check_msg[l].granted
                           && !(check_ordered[l] && ord_slot_only[check_msg[l].ord_src]);

    always_comb begin
      use_reservation[l] = 1'b0;
      may_alloc[l]       = 1'b0;
      for (int unsigned p = 0; p < NP; p++) begin
        if (check_class[l] == CLASS_W'(p)) begin
          use_reservation[l] = entry_granted[l] && reserved_any[check_slice[l]][p];
          may_alloc[l]       = can_alloc[check_slice[l]][p] && record_empty[p];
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
    assign check_error[l] = route_error[l] || (home_fenced[l] && !use_reservation[l]) || reject_held_q[l];

    assign check_ordered[l] = check_valid[l] && ((check_msg[l].opcode == OP_FENCE)
                           || ((check_msg[l].opcode == OP_WR_DEVICE) && check_msg[l].ordered));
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
    assign reject[l] = reject_grant[l] && !ord_err_now;
    assign advance[l] = !check_valid[l] || forward[l] || retry[l] || reject[l] || ord_done[l];

    always_comb begin
      record_full[l] = 1'b0;
      for (int unsigned p = 0; p < NP; p++) begin
        record_full[l] = record_full[l] || (record_lane_full[p][l] && (check_class[l] == CLASS_W'(p)));
      end
    end

    // retry or routing error toward the requester
    assign local_push[l] = retry[l] || reject[l]
                        || (ord_lane[l] && ord_present && (ord_order_retry || ord_entry_retry || ord_stale));

    always_comb begin
      local_msg[l]              = check_msg[l];
      local_msg[l].data_follows = 1'b0;
      local_msg[l].dirty        = 1'b0;
      local_msg[l].rtxn         = '0;
      local_msg[l].ordered      = 1'b0;
      if (check_ordered[l] ? ord_stale : check_error[l]) begin
        local_msg[l].opcode  = OP_COMP;
        local_msg[l].resp    = RESP_ERR;
        local_msg[l].state   = ST_I;
        local_msg[l].ordered = check_ordered[l];
      end else begin
        local_msg[l].opcode     = OP_RETRY;
        local_msg[l].resp       = RESP_OK;
        local_msg[l].src_socket = socket_id_i;
        local_msg[l].dst_socket = check_home[l];
        if (check_ordered[l] && ord_order_retry) begin
          local_msg[l].ordered = 1'b1;
          if (ord_fence || ord_error) begin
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
    assign ord_done[l] = ord_lane[l] && ord_present
                      && ((ord_accept && !ord_forward) || ord_order_retry || ord_entry_retry || ord_stale);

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

  // slices
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_req_slice
    // A resend with a reservation may always go. Other lanes allocate only when no credit
    // grant takes the quota of the slice in the same cycle.
    always_comb begin
      for (int unsigned l = 0; l < NP; l++) begin
        forward_request[s][l] = (want_forward[l] || (ord_lane[l] && ord_write && !ord_error))
                             && (check_slice[l] == SLICE_W'(s))
                             && (use_reservation[l] || (!grant_send[s] && !ord_grant_alloc[s]));
      end
    end

    // verilator lint_off PINCONNECTEMPTY
    acb_rr_arb #(
        .N(NP)
    ) u_forward_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (forward_request[s]),
        .grant_o      (forward_won[s]),
        .grant_index_o(),
        .advance_i    (1'b1)
    );
    // verilator lint_on PINCONNECTEMPTY

    // an ordered write that won goes only when the commit buffer accepts it
    always_comb begin
      for (int unsigned l = 0; l < NP; l++) begin
        forward_grant[s][l] = forward_won[s][l] && (!check_ordered[l] || ord_forward);
      end
    end

    assign forward_any[s] = (forward_grant[s] != '0);

    always_comb begin
      forward_msg[s]      = '0;
      forward_peer[s]     = '0;
      forward_reserved[s] = 1'b0;
      for (int unsigned l = 0; l < NP; l++) begin
        forward_msg[s]      = forward_msg[s] | ({MSG_W{forward_grant[s][l]}} & lane_msg[l]);
        forward_peer[s]     = forward_peer[s] | ({PEER_W{forward_grant[s][l]}} & check_peer[l]);
        forward_reserved[s] = forward_reserved[s] || (forward_grant[s][l] && use_reservation[l]);
      end
    end

    // to the requester tracker
    assign req_valid_o[s] = forward_any[s];
    assign req_peer_o[s]  = forward_peer[s];

    always_comb begin
      req_msg_o[s]            = forward_msg[s];
      req_msg_o[s].src_socket = socket_id_i;
      req_msg_o[s].dst_socket = socket_of(socket_id_i, forward_peer[s], SOCKETS);
    end

    // quota, with order grants first and credit grants next
    assign ord_grant_alloc[s] = ord_grant_valid && ord_grant_write && ord_grant_entry
                             && (ord_grant_slice == SLICE_W'(s));

    always_comb begin
      if (ord_grant_alloc[s]) begin
        alloc_valid[s] = 1'b1;
        alloc_class[s] = $bits(alloc_class[s])'(ord_grant_peer);
      end else if (grant_send[s]) begin
        alloc_valid[s] = 1'b1;
        alloc_class[s] = $bits(alloc_class[s])'(grant_peer[s]);
      end else begin
        alloc_valid[s] = forward_any[s] && !forward_reserved[s];
        alloc_class[s] = $bits(alloc_class[s])'(forward_peer[s]);
      end
    end

    // Homes asking for this slice's pool. A new request behind retried requesters of its home
    // is retried whatever the pool holds, so it must not count, or it could hold a round open.
    always_comb begin
      for (int unsigned p = 0; p < NP; p++) begin
        asking[s][p] = !record_empty[p] && head_valid[p] && (head_slice[p] == SLICE_W'(s));
        for (int unsigned l = 0; l < NP; l++) begin
          if (record_empty[p] && check_valid[l] && !check_error[l] && !use_reservation[l]
              && (32'(check_peer[l]) == p) && (check_slice[l] == SLICE_W'(s))) begin
            asking[s][p] = 1'b1;
          end
        end
      end
    end

    acb_qos #(
        .CLASSES(NP),
        .ENTRIES(RT_ENTRIES),
        .FREE_W (2)
    ) u_qos (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .quota_i      (rt_quota_i),
        .weight_i     (weight_i),
        .request_i    (asking[s]),
        .alloc_valid_i(alloc_valid[s]),
        .alloc_class_i(alloc_class[s]),
        .free_count_i (rt_free_count_i[s]),
        .can_alloc_o  (can_alloc[s]),
        .used_o       (rt_used[s])
    );

    // entries reserved for granted requesters
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_q[s] <= '0;
      end else begin
        for (int unsigned p = 0; p < NP; p++) begin
          reserved_q[s][p] <= reserved_q[s][p]
                            + QOS_CNT_W'(grant_send[s] && (32'(grant_peer[s]) == p))
                            + QOS_CNT_W'(ord_grant_alloc[s] && (32'(ord_grant_peer) == p))
                            - QOS_CNT_W'(forward_any[s] && forward_reserved[s] && (32'(forward_peer[s]) == p));
        end
      end
    end

    always_comb begin
      for (int unsigned p = 0; p < NP; p++) begin
        reserved_any[s][p] = (reserved_q[s][p] != '0);
      end
    end

    // one credit grant per slice, homes in turn
    always_comb begin
      for (int unsigned p = 0; p < NP; p++) begin
        grant_candidate[s][p] = head_valid[p] && (head_slice[p] == SLICE_W'(s)) && can_alloc[s][p]
                             && !grant_full[p] && !retry_held[p];
      end
    end

    logic [NP-1:0] grant_won;

    acb_rr_arb #(
        .N(NP)
    ) u_grant_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (grant_candidate[s]),
        .grant_o      (grant_won),
        .grant_index_o(grant_peer[s]),
        .advance_i    (1'b1)
    );

    assign grant_send[s]   = (grant_candidate[s] != '0) && !ord_grant_alloc[s];
    assign grant_onehot[s] = grant_won & {NP{grant_send[s]}};

    for (genvar p = 0; p < NP; p++) begin : g_icb_can
      assign icb_can_alloc[s][p] = can_alloc[s][p] && record_empty[p];
    end
  end

  // A grant waits while a RETRY for its home is still queued toward the die, because an entry
  // freed right after a retry would otherwise let the grant overtake the RETRY it answers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_held_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        logic [RETRY_HELD_W-1:0] count;
        count = retry_held_q[p];
        for (int unsigned l = 0; l < NP; l++) begin
          count = count + RETRY_HELD_W'((retry[l] || ord_entry_retry_lane[l])
                                        && (check_class[l] == CLASS_W'(p)));
          count = count - RETRY_HELD_W'(out_rsp_ready[RSP_SRC+l] && (local_head[l].opcode == OP_RETRY)
                                        && !local_head[l].ordered
                                        && (peer_of(socket_id_i, local_head[l].dst_socket, SOCKETS)
                                            == PEER_W'(p)));
        end
        retry_held_q[p] <= count;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      retry_held[p] = (retry_held_q[p] != '0);
    end
  end

  // retried requesters, in arrival order per home
  for (genvar p = 0; p < NP; p++) begin : g_home
    always_comb begin
      for (int unsigned l = 0; l < NP; l++) begin
        record_push[p][l] = (retry[l] || ord_entry_retry_lane[l]) && (check_class[l] == CLASS_W'(p));
        lane_agent[p][l]  = check_msg[l].agent;
      end
    end

    acb_odp_retry #(
        .LANES  (NP),
        .DEPTH  (RETRY_DEPTH),
        .COUNT_W(RETRY_COUNT_W)
    ) u_retry (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (record_push[p]),
        .push_agent_i(lane_agent[p]),
        .push_slice_i(check_slice),
        .lane_full_o (record_lane_full[p]),
        .pop_i       (record_pop[p]),
        .head_valid_o(head_valid[p]),
        .head_agent_o(head_agent[p]),
        .head_slice_o(head_slice[p]),
        .empty_o     (record_empty[p])
    );

    always_comb begin
      record_pop[p] = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        record_pop[p] = record_pop[p] || grant_onehot[s][p];
      end
    end

    assign grant_push[p] = record_pop[p];

    always_comb begin
      grant_msg[p]            = '0;
      grant_msg[p].opcode     = OP_CREDIT_GRANT;
      grant_msg[p].resp       = RESP_OK;
      grant_msg[p].state      = ST_I;
      grant_msg[p].agent      = head_agent[p];
      grant_msg[p].txn        = TXN_W'({UNIT_HT, head_slice[p], TXN_INDEX_W'(0)});
      grant_msg[p].src_socket = socket_id_i;
      grant_msg[p].dst_socket = socket_of(socket_id_i, PEER_W'(p), SOCKETS);
    end

    // verilator lint_off PINCONNECTEMPTY
    acb_fifo #(
        .T    (acb_msg_t),
        .DEPTH(GRANT_DEPTH)
    ) u_grant_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (grant_push[p]),
        .data_i (grant_msg[p]),
        .full_o (grant_full[p]),
        .pop_i  (out_rsp_ready[RSP_SRC+NP+p]),
        .data_o (grant_head[p]),
        .empty_o(grant_empty[p]),
        .count_o()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // ordered requests, one lane per cycle in turn
  always_comb begin
    for (int unsigned l = 0; l < NP; l++) begin
      ord_request[l] = check_ordered[l] && !local_full[l] && !record_full[l];
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_rr_arb #(
      .N(NP)
  ) u_ord_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ord_request),
      .grant_o      (ord_lane),
      .grant_index_o(),
      .advance_i    (1'b1)
  );
  // verilator lint_on PINCONNECTEMPTY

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

  acb_icb #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .DEPTH      (ICB_DEPTH),
      .SENT_PORTS (NP * FLIT_SLOTS)
  ) u_icb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (ord_present),
      .req_fence_i      (ord_fence),
      .req_error_i      (ord_error),
      .req_peer_i       (ord_peer),
      .req_slice_i      (ord_slice),
      .req_agent_i      (ord_msg.agent),
      .req_src_i        (ord_msg.ord_src),
      .req_seq_i        (ord_msg.ord_seq),
      .req_txn_i        (ord_msg.txn),
      .req_granted_i    (ord_msg.granted),
      .req_entry_ok_i   (ord_entry_free),
      .req_accept_o     (ord_accept),
      .req_order_retry_o(ord_order_retry),
      .req_entry_retry_o(ord_entry_retry),
      .req_stale_o      (ord_stale),
      // verilator lint_off PINCONNECTEMPTY
      .req_hold_o       (),
      // verilator lint_on PINCONNECTEMPTY
      .req_slot_o       (ord_slot),
      .req_number_o     (ord_number),
      .can_alloc_i      (icb_can_alloc),
      .grant_room_i     (!ord_grant_full && (ord_retry_held_q == '0)),
      .grant_valid_o    (ord_grant_valid),
      .grant_write_o    (ord_grant_write),
      .grant_agent_o    (ord_grant_agent),
      .grant_src_o      (ord_grant_src),
      .grant_seq_o      (ord_grant_seq),
      .grant_peer_o     (ord_grant_peer),
      .grant_slice_o    (ord_grant_slice),
      .grant_entry_o    (ord_grant_entry),
      .slot_only_o      (ord_slot_only),
      .comp_valid_i     (icb_comp_valid),
      .comp_slot_i      (icb_comp_slot),
      .comp_error_i     (icb_comp_error),
      .lookup_slot_i    (icb_wr_go_slot),
      .lookup_txn_o     (lookup_txn),
      .lookup_agent_o   (lookup_agent),
      .lookup_src_o     (lookup_src),
      .lookup_seq_o     (lookup_seq),
      .sent_valid_i     (ord_sent_valid_i),
      .sent_src_i       (ord_sent_src_i),
      .rel_valid_o      (release_valid),
      .rel_msg_o        (release_raw),
      .rel_ready_i      (out_rsp_ready[RELEASE_SOURCE]),
      .rel_route_err_o  (release_route_err)
  );

  always_comb begin
    release_msg            = release_raw;
    release_msg.src_socket = socket_id_i;
    release_msg.dst_socket = socket_id_i;
  end

  // Order grants wait while an order RETRY is queued toward the die, for the same reason as
  // the credit grants.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_retry_held_q <= '0;
    end else begin
      logic [RETRY_HELD_W-1:0] count;
      count = ord_retry_held_q + RETRY_HELD_W'(ord_present && ord_order_retry);
      for (int unsigned l = 0; l < NP; l++) begin
        count = count - RETRY_HELD_W'(out_rsp_ready[RSP_SRC+l] && (local_head[l].opcode == OP_RETRY)
                                      && local_head[l].ordered);
      end
      ord_retry_held_q <= count;
    end
  end

  always_comb begin
    ord_grant_msg            = '0;
    ord_grant_msg.opcode     = OP_CREDIT_GRANT;
    ord_grant_msg.resp       = RESP_OK;
    ord_grant_msg.state      = ST_I;
    ord_grant_msg.ordered    = 1'b1;
    ord_grant_msg.agent      = ord_grant_agent;
    ord_grant_msg.ord_src    = ord_grant_src;
    ord_grant_msg.ord_seq    = ord_grant_seq;
    ord_grant_msg.src_socket = socket_id_i;
    ord_grant_msg.dst_socket = socket_id_i;
    if (ord_grant_write) begin
      ord_grant_msg.dst_socket = socket_of(socket_id_i, ord_grant_peer, SOCKETS);
      ord_grant_msg.txn        = TXN_W'({UNIT_HT, ord_grant_slice, TXN_INDEX_W'(0)});
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_fifo #(
      .T    (acb_msg_t),
      .DEPTH(GRANT_DEPTH)
  ) u_ord_grant_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ord_grant_valid),
      .data_i (ord_grant_msg),
      .full_o (ord_grant_full),
      .pop_i  (out_rsp_ready[ORD_GRANT_SOURCE]),
      .data_o (ord_grant_head),
      .empty_o(ord_grant_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Ordered COMPs of the trackers go into the commit buffer, one per cycle. Ordered WR_GOs
  // leave one per cycle, with the CD's txn, agent and stamp restored through the slot.
  always_comb begin
    for (int unsigned j = 0; j < RSP_SRC; j++) begin
      ord_comp_request[j]  = out_rsp_valid_i[j] && out_rsp_msg_i[j].ordered
                          && (out_rsp_msg_i[j].opcode == OP_COMP);
      ord_wr_go_request[j] = out_rsp_valid_i[j] && out_rsp_msg_i[j].ordered
                          && (out_rsp_msg_i[j].opcode == OP_WR_GO);
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_rr_arb #(
      .N(RSP_SRC)
  ) u_comp_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ord_comp_request),
      .grant_o      (ord_comp_take),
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
      icb_comp_slot  = icb_comp_slot | ({SLOT_W{ord_comp_take[j]}} & out_rsp_msg_i[j].txn[SLOT_W-1:0]);
      icb_comp_error = icb_comp_error || (ord_comp_take[j] && (out_rsp_msg_i[j].resp == RESP_ERR));
      icb_wr_go_slot = icb_wr_go_slot | ({SLOT_W{ord_wr_go_pick[j]}} & out_rsp_msg_i[j].txn[SLOT_W-1:0]);
    end
  end

  assign icb_comp_valid = (ord_comp_take != '0);

  always_comb begin
    for (int unsigned j = 0; j < RSP_SRC; j++) begin
      slice_rsp_valid[j] = out_rsp_valid_i[j] && !ord_comp_request[j]
                        && (!ord_wr_go_request[j] || ord_wr_go_pick[j]);
      slice_rsp_msg[j]   = out_rsp_msg_i[j];
      if (ord_wr_go_pick[j]) begin
        slice_rsp_msg[j].txn     = lookup_txn;
        slice_rsp_msg[j].agent   = lookup_agent;
        slice_rsp_msg[j].ord_src = lookup_src;
        slice_rsp_msg[j].ord_seq = lookup_seq;
      end
    end
  end

  // Routing-error COMPs are taken one per cycle for ROUTE_ERRS, oldest first and lowest lane first
  // among those that reached the check together. An older error whose lane FIFO is full holds back
  // the younger ones to keep that order.
  always_comb begin
    for (int unsigned i = 0; i < NP; i++) begin
      for (int unsigned j = 0; j < NP; j++) begin
        if (reject_held_q[i] && reject_held_q[j]) begin
          reject_before[i][j] = reject_before_q[i][j];
        end else if (reject_held_q[i] != reject_held_q[j]) begin
          reject_before[i][j] = reject_held_q[i];
        end else begin
          reject_before[i][j] = (i < j);
        end
      end
    end

    for (int unsigned l = 0; l < NP; l++) begin
      reject_grant[l] = reject_request[l];
      for (int unsigned j = 0; j < NP; j++) begin
        if ((j != l) && reject_pending[j] && reject_before[j][l]) begin
          reject_grant[l] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_held_q   <= '0;
      reject_before_q <= '0;
    end else begin
      reject_held_q   <= reject_pending & ~reject;
      reject_before_q <= reject_before;
    end
  end

  // routing errors for the error log and count, in their arrival cycle
  assign reject_new = reject_pending & ~reject_held_q;

  always_comb begin
    reject_new_count = ROUTE_ERR_W'(ord_err_now);
    for (int unsigned l = 0; l < NP; l++) begin
      reject_new_count = reject_new_count + ROUTE_ERR_W'(reject_new[l]);
    end
  end

  // the ordered error first, then the lowest lane
  always_comb begin
    reject_msg = ord_msg;
    if (!ord_err_now) begin
      reject_msg = '0;
      for (int unsigned l = NP; l > 0; l--) begin
        if (reject_new[l-1]) begin
          reject_msg = check_msg[l-1];
        end
      end
    end
  end

  assign route_err_o       = (|reject) || ord_err_now;
  assign route_err_new_o   = reject_new_count;
  assign route_err_addr_o  = reject_msg.addr;
  assign route_err_txn_o   = reject_msg.txn;
  assign route_err_agent_o = reject_msg.agent;

  // outbound channels
  assign out_rsp_valid   = {release_valid, ~ord_grant_empty, ~grant_empty, ~local_empty, slice_rsp_valid};
  assign out_rsp_msg     = {release_msg, ord_grant_head, grant_head, local_head, slice_rsp_msg};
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
  // credits the die holds per lane and channel
  logic [NP-1:0][ODP_CREDIT_W:0] die_req_held_q;
  logic [NP-1:0][ODP_CREDIT_W:0] die_snp_held_q;
  logic [NP-1:0][ODP_CREDIT_W:0] die_rsp_held_q;
  logic [NP-1:0][ODP_CREDIT_W:0] die_dat_held_q;

  // beats of each lane between the port and their banks
  logic [NP-1:0][ODP_CREDIT_W:0] dat_staged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_staged_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NP; l++) begin
        dat_staged_q[l] <= dat_staged_q[l] + (ODP_CREDIT_W + 1)'(dat_valid_q[l])
                         - (ODP_CREDIT_W + 1)'(dat_written_count[l]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      die_req_held_q <= '0;
      die_snp_held_q <= '0;
      die_rsp_held_q <= '0;
      die_dat_held_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NP; l++) begin
        die_req_held_q[l] <= die_req_held_q[l] + die_req_credit_o[l] - die_req_valid_i[l];
        die_snp_held_q[l] <= die_snp_held_q[l] + die_snp_credit_o[l] - die_snp_valid_i[l];
        die_rsp_held_q[l] <= die_rsp_held_q[l] + die_rsp_credit_o[l] - die_rsp_valid_i[l];
        die_dat_held_q[l] <= die_dat_held_q[l] + die_dat_credit_o[l] - die_dat_valid_i[l];
      end
    end
  end

  for (genvar l = 0; l < NP; l++) begin : g_lane_checks
    `ACB_ASSERT(die_req_within_credit, die_req_valid_i[l] |-> die_req_held_q[l] != '0)
    `ACB_ASSERT(die_snp_within_credit, die_snp_valid_i[l] |-> die_snp_held_q[l] != '0)
    `ACB_ASSERT(die_rsp_within_credit, die_rsp_valid_i[l] |-> die_rsp_held_q[l] != '0)
    `ACB_ASSERT(die_dat_within_credit, die_dat_valid_i[l] |-> die_dat_held_q[l] != '0)
    `ACB_ASSERT(die_req_credit_bound, 32'(die_req_held_q[l]) <= ODP_CREDITS_REQ)
    `ACB_ASSERT(die_snp_credit_bound, 32'(die_snp_held_q[l]) <= ODP_CREDITS_SNP)
    `ACB_ASSERT(die_rsp_credit_bound, 32'(die_rsp_held_q[l]) <= ODP_CREDITS_RSP)
    `ACB_ASSERT(die_dat_credit_bound, 32'(die_dat_held_q[l]) <= ODP_CREDITS_DAT)
    `ACB_ASSERT(die_dat_staged_within_credits, 32'(dat_staged_q[l]) <= ODP_CREDITS_DAT)
    `ACB_ASSERT(die_dat_written_after_passed,
                32'(dat_written_count[l]) <= 32'(dat_staged_q[l]))
  end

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
  `ACB_ASSERT(one_reject, $onehot0(reject))

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_checks
    `ACB_ASSERT(snp_held_until_taken,
                snp_valid_o[s] && !snp_ready_i[s] |=> snp_valid_o[s] && $stable(snp_msg_o[s]))
    `ACB_ASSERT(one_alloc_source, !(grant_send[s] && forward_any[s] && !forward_reserved[s]))

    for (genvar p = 0; p < NP; p++) begin : g_peer_checks
      `ACB_ASSERT(reservation_within_use, reserved_q[s][p] <= rt_used[s][p])
    end
  end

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
    `ACB_ASSERT(counted_reject_waits, reject_held_q[l] |-> reject_pending[l])
  end

  for (genvar p = 0; p < NP; p++) begin : g_home_checks
    `ACB_ASSERT(grant_push_room, grant_push[p] |-> !grant_full[p])
    `ACB_ASSERT(one_grant_per_home, !(grant_onehot[0][p] && grant_onehot[1][p]))
    `ACB_ASSERT(retry_held_bound, 32'(retry_held_q[p]) <= NP * LOCAL_RSP_DEPTH)
  end
`endif

endmodule
