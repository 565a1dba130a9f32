module acb_odp_alloc
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned CLASS_W = (NP > 1) ? $clog2(NP) : 1
) (
    input logic                clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [SOCKET_W-1:0] socket_id_i,

    input acb_quota_t [NP-1:0]                   rt_quota_i,
    input logic       [NP-1:0][QOS_WEIGHT_W-1:0] weight_i,

    // requests at the admission checks of the lanes
    input logic     [NP-1:0]              check_valid_i,
    input logic     [NP-1:0]              check_error_i,
    input logic     [NP-1:0]              check_ordered_i,
    input logic     [NP-1:0][ PEER_W-1:0] check_peer_i,
    input logic     [NP-1:0][SLICE_W-1:0] check_slice_i,
    input logic     [NP-1:0]              use_reservation_i,
    input logic     [NP-1:0]              want_forward_i,
    input acb_msg_t [NP-1:0]              lane_msg_i,

    // the ordered lane and the commit buffer's answer
    input logic [NP-1:0] ord_lane_i,
    input logic          ord_write_i,
    input logic          ord_error_i,
    input logic          ord_forward_i,

    // order grants and credit grants, which reserve an entry
    input logic                                  ord_grant_valid_i,
    input logic                                  ord_grant_write_i,
    input logic                                  ord_grant_entry_i,
    input logic [    PEER_W-1:0]                 ord_grant_peer_i,
    input logic [   SLICE_W-1:0]                 ord_grant_slice_i,
    input logic [NUM_SLICES-1:0]                 grant_send_i,
    input logic [NUM_SLICES-1:0][   CLASS_W-1:0] grant_peer_i,
    input logic [        NP-1:0][NUM_SLICES-1:0] record_empty_i,

    // winners of each slice
    output logic [NUM_SLICES-1:0][NP-1:0] forward_won_o,
    output logic [NUM_SLICES-1:0][NP-1:0] forward_grant_o,
    output logic [NUM_SLICES-1:0]         ord_grant_alloc_o,

    // quota state per slice and home
    output logic [NUM_SLICES-1:0][NP-1:0] can_alloc_o,
    output logic [NUM_SLICES-1:0][NP-1:0] reserved_any_o,
    output logic [NUM_SLICES-1:0][NP-1:0] icb_can_alloc_o,

    // to the requester trackers
    output logic     [NUM_SLICES-1:0]                  req_valid_o,
    output acb_msg_t [NUM_SLICES-1:0]                  req_msg_o,
    output logic     [NUM_SLICES-1:0][PEER_W-1:0]      req_peer_o,
    input  logic     [NUM_SLICES-1:0][    NP-1:0][1:0] rt_free_count_i
);

  `include "acb_assert.svh"

  localparam int unsigned QOS_CLASS_W = $clog2(NP);
  localparam int unsigned RT_ENTRIES = RT_DEPTH / NUM_SLICES;
  localparam logic [2:0] SOCKETS = 3'(NUM_SOCKETS);

  logic     [NUM_SLICES-1:0][         NP-1:0]                forward_request;
  logic     [NUM_SLICES-1:0][         NP-1:0]                forward_grant;
  logic     [NUM_SLICES-1:0][         NP-1:0]                forward_won;
  logic     [NUM_SLICES-1:0]                                 forward_any;
  logic     [NUM_SLICES-1:0]                                 forward_reserved;
  logic     [NUM_SLICES-1:0][     PEER_W-1:0]                forward_peer;
  acb_msg_t [NUM_SLICES-1:0]                                 forward_msg;
  logic     [NUM_SLICES-1:0]                                 ord_grant_alloc;
  logic     [NUM_SLICES-1:0]                                 alloc_valid;
  // the quota port is [-1:0] with a single peer
  // verilator lint_off ASCRANGE
  logic     [NUM_SLICES-1:0][QOS_CLASS_W-1:0]                alloc_class;
  // verilator lint_on ASCRANGE
  logic     [NUM_SLICES-1:0][         NP-1:0]                can_alloc;
  logic     [NUM_SLICES-1:0][         NP-1:0]                asking;
  logic     [NUM_SLICES-1:0][         NP-1:0][QOS_CNT_W-1:0] rt_used;
  logic     [NUM_SLICES-1:0][         NP-1:0][QOS_CNT_W-1:0] reserved_q;
  logic     [NUM_SLICES-1:0][         NP-1:0]                reserved_any;
  logic     [NUM_SLICES-1:0][         NP-1:0]                icb_can_alloc;
  logic     [NUM_SLICES-1:0]                                 req_valid_q;
  acb_msg_t [NUM_SLICES-1:0]                                 req_msg_q;
  logic     [NUM_SLICES-1:0][     PEER_W-1:0]                req_peer_q;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_req_slice
    // A resend with a reservation may always go. Other lanes allocate only when no credit
    // grant takes the quota of the slice in the same cycle.
    always_comb begin
      for (int unsigned l = 0; l < NP; l++) begin
        forward_request[s][l] = (want_forward_i[l] || (ord_lane_i[l] && ord_write_i && !ord_error_i))
                             && (check_slice_i[l] == SLICE_W'(s))
                             && (use_reservation_i[l] || (!grant_send_i[s] && !ord_grant_alloc[s]));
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
        forward_grant[s][l] = forward_won[s][l] && (!check_ordered_i[l] || ord_forward_i);
      end
    end

    assign forward_any[s] = (forward_grant[s] != '0);

    always_comb begin
      forward_msg[s]      = '0;
      forward_peer[s]     = '0;
      forward_reserved[s] = 1'b0;
      for (int unsigned l = 0; l < NP; l++) begin
        forward_msg[s]      = forward_msg[s] | ({MSG_W{forward_grant[s][l]}} & lane_msg_i[l]);
        forward_peer[s]     = forward_peer[s] | ({PEER_W{forward_grant[s][l]}} & check_peer_i[l]);
        forward_reserved[s] = forward_reserved[s] || (forward_grant[s][l] && use_reservation_i[l]);
      end
    end

    // The forward reaches the requester tracker a cycle after it is counted here, which takes the
    // arbiter off the tracker's allocation and line lookup. The count only runs ahead of the
    // tracker's own, so the entry is free when the request arrives.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_valid_q[s] <= 1'b0;
      end else begin
        req_valid_q[s] <= forward_any[s];
      end
    end

    always_ff @(posedge clk_i) begin
      if (forward_any[s]) begin
        req_peer_q[s]           <= forward_peer[s];
        req_msg_q[s]            <= forward_msg[s];
        req_msg_q[s].src_socket <= socket_id_i;
        req_msg_q[s].dst_socket <= socket_of(socket_id_i, forward_peer[s], SOCKETS);
      end
    end

    assign req_valid_o[s] = req_valid_q[s];
    assign req_msg_o[s] = req_msg_q[s];
    assign req_peer_o[s] = req_peer_q[s];

    // quota, with order grants first and credit grants next
    assign ord_grant_alloc[s] = ord_grant_valid_i && ord_grant_write_i && ord_grant_entry_i
                             && (ord_grant_slice_i == SLICE_W'(s));

    always_comb begin
      if (ord_grant_alloc[s]) begin
        alloc_valid[s] = 1'b1;
        alloc_class[s] = $bits(alloc_class[s])'(ord_grant_peer_i);
      end else if (grant_send_i[s]) begin
        alloc_valid[s] = 1'b1;
        alloc_class[s] = $bits(alloc_class[s])'(grant_peer_i[s]);
      end else begin
        alloc_valid[s] = forward_any[s] && !forward_reserved[s];
        alloc_class[s] = $bits(alloc_class[s])'(forward_peer[s]);
      end
    end

    // Homes asking for this slice's pool. A new request behind retried requesters of its class
    // is retried whatever the pool holds, so it must not count, or it could hold a round open.
    always_comb begin
      for (int unsigned p = 0; p < NP; p++) begin
        asking[s][p] = !record_empty_i[p][s];
        for (int unsigned l = 0; l < NP; l++) begin
          if (record_empty_i[p][s] && check_valid_i[l] && !check_error_i[l] && !use_reservation_i[l]
              && (32'(check_peer_i[l]) == p) && (check_slice_i[l] == SLICE_W'(s))) begin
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
                            + QOS_CNT_W'(grant_send_i[s] && (32'(grant_peer_i[s]) == p))
                            + QOS_CNT_W'(ord_grant_alloc[s] && (32'(ord_grant_peer_i) == p))
                            - QOS_CNT_W'(forward_any[s] && forward_reserved[s] && (32'(forward_peer[s]) == p));
        end
      end
    end

    always_comb begin
      for (int unsigned p = 0; p < NP; p++) begin
        reserved_any[s][p] = (reserved_q[s][p] != '0);
      end
    end

    for (genvar p = 0; p < NP; p++) begin : g_icb_can
      assign icb_can_alloc[s][p] = can_alloc[s][p] && record_empty_i[p][s];
    end
  end


  assign forward_won_o     = forward_won;
  assign forward_grant_o   = forward_grant;
  assign ord_grant_alloc_o = ord_grant_alloc;
  assign can_alloc_o       = can_alloc;
  assign reserved_any_o    = reserved_any;
  assign icb_can_alloc_o   = icb_can_alloc;

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_checks
    `ACB_ASSERT(one_alloc_source, !(grant_send_i[s] && forward_any[s] && !forward_reserved[s]))

    for (genvar p = 0; p < NP; p++) begin : g_peer_checks
      `ACB_ASSERT(reservation_within_use, reserved_q[s][p] <= rt_used[s][p])
    end
  end
`endif

endmodule
