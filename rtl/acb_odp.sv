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

    // routing errors, retries and grants
    output logic route_err_o
);

  `include "acb_assert.svh"

  localparam int unsigned CLASS_W = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned QOS_CLASS_W = $clog2(NP);
  localparam int unsigned RT_ENTRIES = RT_DEPTH / 2;
  // Retries that find the record queue of their home full are counted per requester (agent and
  // slice) instead, and each requester waits there at most once. Stalling the request pipeline
  // would hold back the granted resends behind it while their reservations keep the entries.
  localparam int unsigned RETRY_DEPTH = 1 << AGENT_W;
  localparam int unsigned RETRY_KEYS = NUM_SLICES << AGENT_W;
  localparam int unsigned RETRY_KEY_W = $clog2(RETRY_KEYS);
  localparam int unsigned RETRY_COUNT_W = TXN_W + 1;
  localparam logic [RETRY_COUNT_W-1:0] RETRY_COUNT_MAX = '1;
  localparam int unsigned LOCAL_RSP_DEPTH = 4;
  localparam int unsigned PUSHERS = 1 + NUM_SLICES;
  localparam int unsigned DIE_CREDIT_MAX = (1 << ODP_CREDIT_W) - 1;
  localparam logic [2:0] SOCKETS = 3'(NUM_SOCKETS);

  typedef struct packed {
    logic [AGENT_W-1:0] agent;
    logic               slice;
  } retry_rec_t;

  // inbound request fifos
  logic       [        NP-1:0]                                       req_pop;
  logic       [        NP-1:0]                                       req_empty;
  acb_msg_t   [        NP-1:0]                                       req_head;

  // request pipeline per slice
  logic       [NUM_SLICES-1:0][           NP-1:0]                    front_request;
  logic       [NUM_SLICES-1:0][           NP-1:0]                    front_grant;
  logic       [NUM_SLICES-1:0]                                       front_valid;
  logic       [NUM_SLICES-1:0]                                       advance;
  logic       [NUM_SLICES-1:0]                                       check_valid;
  acb_msg_t   [NUM_SLICES-1:0]                                       check_msg;
  logic       [NUM_SLICES-1:0][     SOCKET_W-1:0]                    check_home;
  logic       [NUM_SLICES-1:0][       PEER_W-1:0]                    check_peer;
  logic       [NUM_SLICES-1:0][      CLASS_W-1:0]                    check_class;
  logic       [NUM_SLICES-1:0][           NP-1:0]                    check_onehot;
  logic       [NUM_SLICES-1:0][           NP-1:0]                    reserved_any;
  acb_msg_t   [NUM_SLICES-1:0]                                       front_msg;
  logic       [NUM_SLICES-1:0]                                       check_error;
  logic       [NUM_SLICES-1:0]                                       use_reservation;
  logic       [NUM_SLICES-1:0]                                       may_alloc;
  logic       [NUM_SLICES-1:0]                                       want_forward;
  logic       [NUM_SLICES-1:0]                                       want_retry;
  logic       [NUM_SLICES-1:0]                                       forward;
  logic       [NUM_SLICES-1:0]                                       retry;
  logic       [NUM_SLICES-1:0]                                       reject;
  logic       [NUM_SLICES-1:0]                                       done;

  // quota per slice
  logic       [NUM_SLICES-1:0]                                       alloc_valid;
  // the quota port is [-1:0] with a single peer
  // verilator lint_off ASCRANGE
  logic       [NUM_SLICES-1:0][  QOS_CLASS_W-1:0]                    alloc_class;
  // verilator lint_on ASCRANGE
  logic       [NUM_SLICES-1:0][           NP-1:0]                    can_alloc;
  logic       [NUM_SLICES-1:0][           NP-1:0]                    asking;
  logic       [NUM_SLICES-1:0][           NP-1:0][    QOS_CNT_W-1:0] rt_used;
  logic       [NUM_SLICES-1:0][           NP-1:0][    QOS_CNT_W-1:0] reserved_q;

  // retry queues and counts per home
  logic       [        NP-1:0]                                       retry_pop;
  logic       [        NP-1:0]                                       retry_empty;
  logic       [        NP-1:0]                                       queue_push;
  logic       [        NP-1:0]                                       queue_pop;
  logic       [        NP-1:0]                                       queue_full;
  logic       [        NP-1:0]                                       queue_empty;
  retry_rec_t [        NP-1:0]                                       queue_head;
  logic       [        NP-1:0]                                       spill;
  logic       [        NP-1:0]                                       spill_push;
  logic       [        NP-1:0]                                       spill_pop;
  logic       [        NP-1:0]                                       spill_empty;
  retry_rec_t [        NP-1:0]                                       spill_data;
  retry_rec_t [        NP-1:0]                                       spill_head;
  retry_rec_t                                                        retry_record;
  retry_rec_t [        NP-1:0]                                       retry_head;
  logic       [        NP-1:0][   RETRY_KEYS-1:0][RETRY_COUNT_W-1:0] retry_count_q;
  logic       [        NP-1:0][RETRY_COUNT_W-1:0]                    head_count;
  logic       [NUM_SLICES-1:0][RETRY_COUNT_W-1:0]                    check_count;
  logic       [NUM_SLICES-1:0]                                       record_full;

  // credit grants
  logic       [        NP-1:0]                                       grant_candidate;
  logic       [        NP-1:0]                                       grant_onehot;
  logic       [   CLASS_W-1:0]                                       grant_peer;
  logic                                                              grant_slice;
  retry_rec_t                                                        grant_record;
  logic                                                              grant_send;

  // responses made here
  logic       [   PUSHERS-1:0]                                       push_request;
  logic       [   PUSHERS-1:0]                                       push_grant;
  logic                                                              push_any;
  acb_msg_t   [   PUSHERS-1:0]                                       push_msg;
  acb_msg_t                                                          push_data;
  logic                                                              local_full;
  logic                                                              local_empty;
  logic                                                              local_pop;
  acb_msg_t                                                          local_head;

  // inbound snoops
  logic       [        NP-1:0]                                       snp_pop;
  logic       [        NP-1:0]                                       snp_empty;
  acb_msg_t   [        NP-1:0]                                       snp_head;
  logic       [NUM_SLICES-1:0][           NP-1:0]                    snp_request;
  logic       [NUM_SLICES-1:0][           NP-1:0]                    snp_grant;
  logic       [NUM_SLICES-1:0]                                       snp_locked_q;
  logic       [NUM_SLICES-1:0][           NP-1:0]                    snp_locked_grant_q;

  // inbound responses and beats
  logic       [        NP-1:0]                                       rsp_valid_q;
  acb_msg_t   [        NP-1:0]                                       rsp_msg_q;
  logic       [        NP-1:0]                                       dat_valid_q;
  acb_beat_t  [        NP-1:0]                                       dat_beat_q;

  // outbound responses, local ones last
  logic       [     RSP_SRC:0]                                       out_rsp_valid;
  acb_msg_t   [     RSP_SRC:0]                                       out_rsp_msg;
  logic       [     RSP_SRC:0]                                       out_rsp_ready;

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

    acb_credit_return #(
        .INIT(ODP_CREDITS_DAT)
    ) u_dat_credit (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (start_i),
        .free_i   (dat_valid_q[l]),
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
        rsp_valid_o[s][l] = rsp_valid_q[l] && (txn_unpack(rsp_msg_q[l].txn).slice == s[0]);
        dat_valid_o[s][l] = dat_valid_q[l] && (txn_unpack(dat_beat_q[l].tag.txn).slice == s[0]);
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
        ready_heads[l] = !snp_empty[l] && (slice_of(snp_head[l].addr) == s[0]);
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

  // request pipelines
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_req_slice
    always_comb begin
      for (int unsigned l = 0; l < NP; l++) begin
        front_request[s][l] = !req_empty[l] && (slice_of(req_head[l].addr) == s[0]);
      end
    end

    // verilator lint_off PINCONNECTEMPTY
    acb_rr_arb #(
        .N(NP)
    ) u_front_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (front_request[s]),
        .grant_o      (front_grant[s]),
        .grant_index_o(),
        .advance_i    (advance[s])
    );
    // verilator lint_on PINCONNECTEMPTY

    assign front_valid[s] = (front_request[s] != '0);

    always_comb begin
      front_msg[s] = '0;
      for (int unsigned l = 0; l < NP; l++) begin
        front_msg[s] = front_msg[s] | ({MSG_W{front_grant[s][l]}} & req_head[l]);
      end
    end

    acb_odp_route #(
        .NUM_SOCKETS(NUM_SOCKETS)
    ) u_route (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .socket_id_i  (socket_id_i),
        .route_range_i(route_range_i),
        .route_intlv_i(route_intlv_i),
        .route_shift_i(route_shift_i),
        .advance_i    (advance[s]),
        .valid_i      (front_valid[s]),
        .msg_i        (front_msg[s]),
        .valid_o      (check_valid[s]),
        .msg_o        (check_msg[s]),
        .home_o       (check_home[s]),
        .peer_o       (check_peer[s]),
        .error_o      (check_error[s])
    );

    // admission
    always_comb begin
      for (int unsigned p = 0; p < NP; p++) begin
        reserved_any[s][p] = (reserved_q[s][p] != '0);
      end
    end

    assign check_class[s] = CLASS_W'(check_peer[s]);
    assign check_onehot[s] = NP'(1) << check_peer[s];
    assign use_reservation[s] = check_msg[s].granted && ((reserved_any[s] & check_onehot[s]) != '0);
    assign may_alloc[s] = ((can_alloc[s] & retry_empty & check_onehot[s]) != '0);
    assign want_forward[s] = check_valid[s] && !check_error[s] && (use_reservation[s] || may_alloc[s]);

    assign want_retry[s] = check_valid[s] && !check_error[s] && !want_forward[s];

    assign forward[s] = want_forward[s] && (use_reservation[s] || !(grant_send && (grant_slice == s[0])));
    assign retry[s] = want_retry[s] && push_grant[1+s];
    assign reject[s] = check_valid[s] && check_error[s] && push_grant[1+s];
    assign done[s] = forward[s] || retry[s] || reject[s];
    assign advance[s] = !check_valid[s] || done[s];

    assign push_request[1+s] = (check_valid[s] && check_error[s])
                            || (want_retry[s] && !record_full[s]);

    always_comb begin
      push_msg[1+s]              = check_msg[s];
      push_msg[1+s].data_follows = 1'b0;
      push_msg[1+s].dirty        = 1'b0;
      push_msg[1+s].rtxn         = '0;
      if (check_error[s]) begin
        push_msg[1+s].opcode = OP_COMP;
        push_msg[1+s].resp   = RESP_ERR;
        push_msg[1+s].state  = ST_I;
      end else begin
        push_msg[1+s].opcode     = OP_RETRY;
        push_msg[1+s].resp       = RESP_OK;
        push_msg[1+s].src_socket = socket_id_i;
        push_msg[1+s].dst_socket = check_home[s];
      end
    end

    // to the requester tracker
    assign req_valid_o[s] = forward[s];
    assign req_peer_o[s]  = check_peer[s];

    always_comb begin
      req_msg_o[s]            = check_msg[s];
      req_msg_o[s].src_socket = socket_id_i;
      req_msg_o[s].dst_socket = check_home[s];
    end

    // quota, with credit grants first
    always_comb begin
      if (grant_send && (grant_slice == s[0])) begin
        alloc_valid[s] = 1'b1;
        alloc_class[s] = $bits(alloc_class[s])'(grant_peer);
      end else begin
        alloc_valid[s] = forward[s] && !use_reservation[s];
        alloc_class[s] = $bits(alloc_class[s])'(check_class[s]);
      end
    end

    // Homes asking for this slice's pool. A new request behind retried requesters of its home
    // is retried whatever the pool holds, so it must not count, or it could hold a round open.
    always_comb begin
      for (int unsigned p = 0; p < NP; p++) begin
        asking[s][p] = retry_empty[p] ? (check_valid[s] && !check_error[s] && !use_reservation[s]
                                         && (32'(check_peer[s]) == p))
                                      : (retry_head[p].slice == s[0]);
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
                            + QOS_CNT_W'(grant_send && (grant_slice == s[0]) && (32'(grant_peer) == p))
                            - QOS_CNT_W'(forward[s] && use_reservation[s] && (32'(check_peer[s]) == p));
        end
      end
    end
  end

  always_comb begin
    req_pop = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (advance[s]) begin
        req_pop = req_pop | front_grant[s];
      end
    end
  end

  // retried requesters, oldest first per home
  assign retry_record.agent = retry[1] ? check_msg[1].agent : check_msg[0].agent;
  assign retry_record.slice = retry[1];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_retry_check
    retry_rec_t check_key;

    assign check_key.agent = check_msg[s].agent;
    assign check_key.slice = s[0];
    assign check_count[s]  = retry_count_q[check_class[s]][RETRY_KEY_W'(check_key)];
    assign record_full[s]  = (check_count[s] == RETRY_COUNT_MAX);
  end

  for (genvar p = 0; p < NP; p++) begin : g_retry
    logic retry_here;
    logic retry_new;

    always_comb begin
      retry_here = 1'b0;
      retry_new  = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (retry[s] && (32'(check_peer[s]) == p)) begin
          retry_here = 1'b1;
          retry_new  = (check_count[s] == '0);
        end
      end
    end

    // record queue, then the spill queue once it has filled
    assign spill[p]      = queue_full[p] || !spill_empty[p];
    assign queue_push[p] = retry_here && !spill[p];
    assign queue_pop[p]  = retry_pop[p] && !queue_empty[p];

    // verilator lint_off PINCONNECTEMPTY
    acb_fifo #(
        .T    (retry_rec_t),
        .DEPTH(RETRY_DEPTH)
    ) u_retry_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (queue_push[p]),
        .data_i (retry_record),
        .full_o (queue_full[p]),
        .pop_i  (queue_pop[p]),
        .data_o (queue_head[p]),
        .empty_o(queue_empty[p]),
        .count_o()
    );
    // verilator lint_on PINCONNECTEMPTY

    // spilled requesters, served in turn, one resend each
    assign head_count[p] = retry_count_q[p][RETRY_KEY_W'(spill_head[p])];
    assign spill_pop[p] = retry_pop[p] && queue_empty[p];
    assign spill_push[p] = (retry_here && spill[p] && retry_new) || (spill_pop[p] && (head_count[p] != 1));
    assign spill_data[p] = retry_here ? retry_record : spill_head[p];

    // verilator lint_off PINCONNECTEMPTY
    acb_fifo #(
        .T    (retry_rec_t),
        .DEPTH(RETRY_KEYS)
    ) u_spill_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (spill_push[p]),
        .data_i (spill_data[p]),
        .full_o (),
        .pop_i  (spill_pop[p]),
        .data_o (spill_head[p]),
        .empty_o(spill_empty[p]),
        .count_o()
    );
    // verilator lint_on PINCONNECTEMPTY

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        retry_count_q[p] <= '0;
      end else begin
        for (int unsigned k = 0; k < RETRY_KEYS; k++) begin
          if (retry_here && spill[p] && (32'(retry_record) == k)) begin
            retry_count_q[p][k] <= retry_count_q[p][k] + 1'b1;
          end else if (spill_pop[p] && (32'(spill_head[p]) == k)) begin
            retry_count_q[p][k] <= retry_count_q[p][k] - 1'b1;
          end
        end
      end
    end

    assign retry_empty[p] = queue_empty[p] && spill_empty[p];
    assign retry_head[p] = queue_empty[p] ? spill_head[p] : queue_head[p];
    assign retry_pop[p] = grant_send && grant_onehot[p];
    assign grant_candidate[p] = !retry_empty[p] && can_alloc[retry_head[p].slice][p];
  end

  acb_rr_arb #(
      .N(NP)
  ) u_grant_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (grant_candidate),
      .grant_o      (grant_onehot),
      .grant_index_o(grant_peer),
      .advance_i    (grant_send)
  );

  always_comb begin
    grant_record = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      grant_record = grant_record | ({$bits(retry_rec_t) {grant_onehot[p]}} & retry_head[p]);
    end
  end

  assign grant_slice     = grant_record.slice;
  assign push_request[0] = (grant_candidate != '0);
  assign grant_send      = push_grant[0];

  always_comb begin
    push_msg[0]            = '0;
    push_msg[0].opcode     = OP_CREDIT_GRANT;
    push_msg[0].resp       = RESP_OK;
    push_msg[0].state      = ST_I;
    push_msg[0].agent      = grant_record.agent;
    push_msg[0].txn        = TXN_W'({2'b00, grant_slice, TXN_INDEX_W'(0)});
    push_msg[0].src_socket = socket_id_i;
    push_msg[0].dst_socket = socket_of(socket_id_i, PEER_W'(grant_peer), SOCKETS);
  end

  // one local response per cycle
  // verilator lint_off PINCONNECTEMPTY
  acb_rr_arb #(
      .N(PUSHERS)
  ) u_push_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (push_request & {PUSHERS{!local_full}}),
      .grant_o      (push_grant),
      .grant_index_o(),
      .advance_i    (1'b1)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign push_any = (push_grant != '0);

  always_comb begin
    push_data = '0;
    for (int unsigned i = 0; i < PUSHERS; i++) begin
      push_data = push_data | ({MSG_W{push_grant[i]}} & push_msg[i]);
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_fifo #(
      .T    (acb_msg_t),
      .DEPTH(LOCAL_RSP_DEPTH)
  ) u_local_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_any),
      .data_i (push_data),
      .full_o (local_full),
      .pop_i  (local_pop),
      .data_o (local_head),
      .empty_o(local_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign route_err_o     = |reject;

  // outbound channels
  assign out_rsp_valid   = {!local_empty, out_rsp_valid_i};
  assign out_rsp_msg     = {local_head, out_rsp_msg_i};
  assign out_rsp_ready_o = out_rsp_ready[RSP_SRC-1:0];
  assign local_pop       = out_rsp_ready[RSP_SRC];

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
      .SOURCES   (RSP_SRC + 1),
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
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_checks
    `ACB_ASSERT(snp_held_until_taken,
                snp_valid_o[s] && !snp_ready_i[s] |=> snp_valid_o[s] && $stable(snp_msg_o[s]))
    `ACB_ASSERT(one_alloc_source,
                !(grant_send && grant_slice == s[0] && forward[s] && !use_reservation[s]))
    `ACB_ASSERT(granted_has_reservation,
                check_valid[s] && !check_error[s] && check_msg[s].granted |-> use_reservation[s])

    for (genvar p = 0; p < NP; p++) begin : g_peer_checks
      `ACB_ASSERT(reservation_within_use, reserved_q[s][p] <= rt_used[s][p])
    end
  end

  `ACB_ASSERT(push_has_room, push_any |-> !local_full)

  `ACB_ASSERT(retry_or_grant, !(grant_send && (retry != '0)))

  for (genvar p = 0; p < NP; p++) begin : g_retry_checks
    `ACB_ASSERT(spilled_head_waits, !spill_empty[p] |-> head_count[p] != '0)
  end
`endif

endmodule
