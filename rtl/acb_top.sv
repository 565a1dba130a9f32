module acb_top
  import acb_pkg::*;
#(
  parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
  parameter int unsigned HT_DEPTH = DEF_HT_DEPTH,
  parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
  parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
  parameter int unsigned SF_WAYS = DEF_SF_WAYS,
  localparam int unsigned NP = NUM_SOCKETS - 1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic [SOCKET_W-1:0]       socket_id_i,

  // on-die lanes, die to bridge
  input  logic [NP-1:0]             die_req_valid_i,
  input  acb_msg_t [NP-1:0]         die_req_msg_i,
  output logic [NP-1:0]             die_req_credit_o,
  input  logic [NP-1:0]             die_snp_valid_i,
  input  acb_msg_t [NP-1:0]         die_snp_msg_i,
  output logic [NP-1:0]             die_snp_credit_o,
  input  logic [NP-1:0][DIE_RSP_SLOTS-1:0] die_rsp_valid_i,
  input  acb_msg_t [NP-1:0][DIE_RSP_SLOTS-1:0] die_rsp_msg_i,
  output logic [NP-1:0][DIE_RSP_CREDIT_W-1:0] die_rsp_credit_o,
  input  logic [NP-1:0]             die_dat_valid_i,
  input  acb_beat_t [NP-1:0]        die_dat_beat_i,
  output logic [NP-1:0]             die_dat_credit_o,

  // on-die lanes, bridge to die
  output logic [NP-1:0]             die_req_valid_o,
  output acb_msg_t [NP-1:0]         die_req_msg_o,
  input  logic [NP-1:0]             die_req_credit_i,
  output logic [NP-1:0]             die_snp_valid_o,
  output acb_msg_t [NP-1:0]         die_snp_msg_o,
  input  logic [NP-1:0]             die_snp_credit_i,
  output logic [NP-1:0][DIE_RSP_SLOTS-1:0] die_rsp_valid_o,
  output acb_msg_t [NP-1:0][DIE_RSP_SLOTS-1:0] die_rsp_msg_o,
  input  logic [NP-1:0][DIE_RSP_CREDIT_W-1:0] die_rsp_credit_i,
  output logic [NP-1:0]             die_dat_valid_o,
  output acb_beat_t [NP-1:0]        die_dat_beat_o,
  input  logic [NP-1:0]             die_dat_credit_i,

  // links
  output logic [NP-1:0]             link_tx_valid_o,
  output acb_flit_t [NP-1:0]        link_tx_flit_o,
  input  logic [NP-1:0]             link_tx_ready_i,
  input  logic [NP-1:0]             link_rx_valid_i,
  input  acb_flit_t [NP-1:0]        link_rx_flit_i,
  input  logic [NP-1:0]             link_up_i,

  // apb
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [APB_ADDR_W-1:0]     paddr_i,
  input  logic [APB_DATA_W-1:0]     pwdata_i,
  input  logic [APB_DATA_W/8-1:0]   pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic [APB_DATA_W-1:0]     prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,

  // status
  output logic                      irq_o,
  output logic                      rst_status_o
);

  localparam int unsigned LINK_REQ_SRC = NUM_SLICES;
  localparam int unsigned LINK_SNP_SRC = NUM_SLICES;
  localparam int unsigned LINK_RSP_SRC = NUM_SLICES * 2;
  localparam int unsigned LINK_DAT_SRC = NUM_SLICES * 2;
  localparam int unsigned DIE_REQ_SRC = NUM_SLICES;
  localparam int unsigned DIE_SNP_SRC = NUM_SLICES;
  localparam int unsigned DIE_RSP_SRC = NUM_SLICES * 3;
  localparam int unsigned DIE_DAT_SRC = NUM_SLICES * 3;

  logic rst_n;
  logic ready;
  logic [NUM_SLICES-1:0] sweep_done;

  // configuration
  acb_route_range_t [ROUTE_RANGES-1:0] route_range;
  logic [ROUTE_INTLV-1:0][SOCKET_W-1:0] route_intlv;
  logic [5:0] route_shift;
  acb_quota_t [NP-1:0] ht_quota;
  acb_quota_t [NP-1:0] rt_quota;
  logic [NP-1:0][QOS_WEIGHT_W-1:0] weight;
  logic recovery_done;
  logic route_err;
  logic [ROUTE_ERR_W-1:0] route_err_new;
  logic [LINE_ADDR_W-1:0] route_err_addr;
  logic [TXN_W-1:0] route_err_txn;
  logic [AGENT_W-1:0] route_err_agent;
  logic [TIMEOUT_W-1:0] timeout_snoop;
  logic [TIMEOUT_W-1:0] timeout_hn;
  logic [TIMEOUT_W-1:0] timeout_home;
  logic [TIMEOUT_W-1:0] fifo_wait;
  logic [TIMEOUT_W-1:0] round_trip;

  // containment
  logic [NP-1:0] fenced;
  logic [NP-1:0] sw_fence;
  logic [NP-1:0] held;
  logic [NUM_SLICES-1:0][NP-1:0] slice_held;
  logic [WAIT_CLASSES-1:0] wait_step;
  logic [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] wait_steps;
  logic [NUM_SLICES*3-1:0] expire_valid;
  logic [NUM_SLICES*3-1:0][NP-1:0] expire_peers;
  logic [NUM_SLICES*3-1:0][LINE_ADDR_W-1:0] expire_addr;
  logic [NUM_SLICES*3-1:0][TXN_W-1:0] expire_txn;
  logic [NUM_SLICES-1:0] poison_valid;
  logic [NUM_SLICES-1:0][PEER_W-1:0] poison_peer;
  logic [NUM_SLICES-1:0][LINE_ADDR_W-1:0] poison_addr;
  logic cnt_timeout_log;
  logic [PEER_W-1:0] cnt_timeout_peer;
  logic [LINE_ADDR_W-1:0] cnt_timeout_addr;
  logic [TXN_W-1:0] cnt_timeout_txn;
  logic [NP-1:0] cnt_link_down_log;
  logic [NP-1:0] cnt_sw_fence_log;
  logic cnt_poison_log;
  logic [PEER_W-1:0] cnt_poison_peer;
  logic [LINE_ADDR_W-1:0] cnt_poison_addr;
  logic [NP-1:0] cnt_count_timeout;
  logic [NP-1:0] cnt_count_fence;
  logic [NP-1:0] cnt_count_poison;

  // register events
  acb_stat_t [NP-1:0] stat;
  logic [NP-1:0] stat_proto_err;
  logic [NP-1:0] stat_snp_state;
  logic stat_route_err;
  logic [ROUTE_ERR_W-1:0] stat_route_err_new;
  logic [LINE_ADDR_W-1:0] stat_route_err_addr;
  logic [TXN_W-1:0] stat_route_err_txn;
  logic [AGENT_W-1:0] stat_route_err_agent;

  // unpacker to slices
  logic [NP-1:0][NUM_SLICES-1:0] fup_req_valid;
  acb_msg_t [NP-1:0] fup_req_msg;
  logic [NP-1:0][NP-1:0] fup_req_hold_set;
  logic [NP-1:0][NUM_SLICES-1:0] fup_req_ready;
  logic [NP-1:0][NUM_SLICES-1:0] fup_snp_valid;
  acb_msg_t [NP-1:0] fup_snp_msg;
  logic [NP-1:0][NUM_SLICES-1:0] fup_snp_ready;
  logic [NP-1:0][NUM_SLICES-1:0] fup_rsp_valid;
  acb_msg_t [NP-1:0] fup_rsp_msg;
  logic [NP-1:0][NUM_SLICES-1:0] fup_dat_valid;
  acb_beat_t [NP-1:0] fup_dat_beat;
  acb_grant_tag_t [NP-1:0] fup_dat_grant_tag;
  logic [NP-1:0][NUM_SLICES-1:0] fup_dat_ready;
  acb_credit_ret_t [NP-1:0] owe;
  acb_credit_ret_t [NP-1:0] owe_taken;
  logic [NP-1:0] proto_err;
  logic [NP-1:0] credit_err;
  logic [NP-1:0] idle_err;
  logic [NUM_SLICES-1:0][NP-1:0] slice_idle_err;
  logic [NUM_SLICES-1:0][NP-1:0] slice_state_err;
  logic [NP-1:0] state_err;
  logic [NP-1:0] snp_state_log;
  logic [NP-1:0] fence_proto;

  always_comb begin
    idle_err = '0;
    state_err = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      idle_err  = idle_err | slice_idle_err[s];
      state_err = state_err | slice_state_err[s];
    end
  end

  // A refused snoop answer fences as a protocol error but is logged with its own code, and only
  // when the unpacker has no error of that peer in the same cycle.
  assign snp_state_log = state_err & ~fenced & ~proto_err;
  assign fence_proto   = proto_err | snp_state_log;

  // slices to packers
  logic [NP-1:0][LINK_REQ_SRC-1:0] fpk_req_valid;
  acb_msg_t [NP-1:0][LINK_REQ_SRC-1:0] fpk_req_msg;
  logic [NP-1:0][LINK_REQ_SRC-1:0] fpk_req_ready;
  logic [NP-1:0][LINK_SNP_SRC-1:0] fpk_snp_valid;
  acb_msg_t [NP-1:0][LINK_SNP_SRC-1:0] fpk_snp_msg;
  logic [NP-1:0][LINK_SNP_SRC-1:0] fpk_snp_ready;
  logic [NP-1:0][LINK_RSP_SRC-1:0] fpk_rsp_valid;
  acb_msg_t [NP-1:0][LINK_RSP_SRC-1:0] fpk_rsp_msg;
  logic [NP-1:0][LINK_RSP_SRC-1:0] fpk_rsp_ready;
  logic [NP-1:0][LINK_DAT_SRC-1:0] fpk_dat_valid;
  acb_beat_t [NP-1:0][LINK_DAT_SRC-1:0] fpk_dat_beat;
  acb_grant_tag_t [NP-1:0][LINK_DAT_SRC-1:0] fpk_dat_grant_tag;
  logic [NP-1:0][LINK_DAT_SRC-1:0] fpk_dat_ready;
  logic [NP-1:0] stat_flit;
  logic [NP-1:0] stat_data_flit;

  // on-die port and slices
  logic [NUM_SLICES-1:0] odp_req_valid;
  acb_msg_t [NUM_SLICES-1:0] odp_req_msg;
  logic [NUM_SLICES-1:0][PEER_W-1:0] odp_req_peer;
  logic [NUM_SLICES-1:0][NP-1:0][1:0] rt_free_count;
  logic [NUM_SLICES-1:0] odp_snp_valid;
  acb_msg_t [NUM_SLICES-1:0] odp_snp_msg;
  logic [NUM_SLICES-1:0] odp_snp_ready;
  logic [NUM_SLICES-1:0][NP-1:0] odp_rsp_valid;
  acb_msg_t [NUM_SLICES-1:0][NP-1:0] odp_rsp_msg;
  logic [NUM_SLICES-1:0][NP-1:0] odp_dat_valid;
  acb_beat_t [NP-1:0] odp_dat_beat;
  logic [NUM_SLICES-1:0][NP-1:0][1:0] odp_dat_written;
  logic [DIE_REQ_SRC-1:0] out_req_valid;
  acb_msg_t [DIE_REQ_SRC-1:0] out_req_msg;
  logic [DIE_REQ_SRC-1:0] out_req_ready;
  logic [DIE_SNP_SRC-1:0] out_snp_valid;
  acb_msg_t [DIE_SNP_SRC-1:0] out_snp_msg;
  logic [DIE_SNP_SRC-1:0] out_snp_ready;
  logic [DIE_RSP_SRC-1:0] out_rsp_valid;
  acb_msg_t [DIE_RSP_SRC-1:0] out_rsp_msg;
  logic [DIE_RSP_SRC-1:0] out_rsp_ready;
  logic [DIE_DAT_SRC-1:0] out_dat_valid;
  acb_beat_t [DIE_DAT_SRC-1:0] out_dat_beat;
  logic [DIE_DAT_SRC-1:0] out_dat_ready;

  // ordered writes toward the home node
  logic [NUM_SLICES-1:0] ord_check_valid;
  logic [NUM_SLICES-1:0][PEER_W-1:0] ord_check_peer;
  logic [NUM_SLICES-1:0][ORD_SRC_W-1:0] ord_check_src;
  logic [NUM_SLICES-1:0][ORD_SEQ_W-1:0] ord_check_seq;
  logic [NUM_SLICES-1:0] ord_check_turn;
  logic [NUM_SLICES-1:0] ord_issue;
  logic [NP-1:0][FLIT_SLOTS-1:0] ord_sent_valid;
  logic [NP-1:0][FLIT_SLOTS-1:0][ORD_SRC_W-1:0] ord_sent_src;

  // reset
  acb_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // credits and valids wait for the snoop-filter sweep of every slice
  assign ready = &sweep_done;
  assign rst_status_o = !ready;

  // registers
  acb_regs #(
    .NUM_SOCKETS(NUM_SOCKETS),
    .HT_DEPTH   (HT_DEPTH),
    .RT_DEPTH   (RT_DEPTH),
    .SF_ENTRIES (SF_ENTRIES),
    .SF_WAYS    (SF_WAYS)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .socket_id_i      (socket_id_i),
    .ready_i          (ready),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
    .route_range_o    (route_range),
    .route_intlv_o    (route_intlv),
    .route_shift_o    (route_shift),
    .ht_quota_o       (ht_quota),
    .rt_quota_o       (rt_quota),
    .weight_o         (weight),
    .recovery_done_o  (recovery_done),
    .timeout_snoop_o  (timeout_snoop),
    .timeout_hn_o     (timeout_hn),
    .timeout_home_o   (timeout_home),
    .fifo_wait_o      (fifo_wait),
    .round_trip_o     (round_trip),
    .sw_fence_o       (sw_fence),
    .fenced_i         (fenced),
    .stat_i           (stat),
    .proto_err_i      (stat_proto_err),
    .route_err_i      (stat_route_err),
    .route_err_new_i  (stat_route_err_new),
    .route_err_addr_i (stat_route_err_addr),
    .route_err_txn_i  (stat_route_err_txn),
    .route_err_agent_i(stat_route_err_agent),
    .timeout_i        (cnt_timeout_log),
    .timeout_peer_i   (cnt_timeout_peer),
    .timeout_addr_i   (cnt_timeout_addr),
    .timeout_txn_i    (cnt_timeout_txn),
    .link_down_i      (cnt_link_down_log),
    .fence_log_i      (cnt_sw_fence_log),
    .poison_i         (cnt_poison_log),
    .poison_peer_i    (cnt_poison_peer),
    .poison_addr_i    (cnt_poison_addr),
    .snp_state_i      (stat_snp_state),
    .irq_o            (irq_o)
  );

  acb_regs_events #(
    .NUM_SOCKETS(NUM_SOCKETS),
    .HT_DEPTH   (HT_DEPTH),
    .SNP_SRC    (LINK_SNP_SRC)
  ) u_regs_events (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .socket_id_i      (socket_id_i),
    .flit_i           (stat_flit),
    .data_flit_i      (stat_data_flit),
    .link_req_valid_i (fup_req_valid),
    .link_req_ready_i (fup_req_ready),
    .link_snp_valid_i (fpk_snp_valid),
    .link_snp_msg_i   (fpk_snp_msg),
    .link_snp_ready_i (fpk_snp_ready),
    .proto_err_i      (proto_err),
    .snp_state_i      (snp_state_log),
    .die_rsp_valid_i  (die_rsp_valid_o),
    .die_rsp_msg_i    (die_rsp_msg_o),
    .route_err_i      (route_err),
    .route_err_new_i  (route_err_new),
    .route_err_addr_i (route_err_addr),
    .route_err_txn_i  (route_err_txn),
    .route_err_agent_i(route_err_agent),
    .count_timeout_i  (cnt_count_timeout),
    .count_fence_i    (cnt_count_fence),
    .count_poison_i   (cnt_count_poison),
    .stat_o           (stat),
    .proto_err_o      (stat_proto_err),
    .snp_state_o      (stat_snp_state),
    .route_err_o      (stat_route_err),
    .route_err_new_o  (stat_route_err_new),
    .route_err_addr_o (stat_route_err_addr),
    .route_err_txn_o  (stat_route_err_txn),
    .route_err_agent_o(stat_route_err_agent)
  );

  // containment
  acb_cnt #(
    .NUM_SOCKETS(NUM_SOCKETS),
    .SOURCES    (NUM_SLICES * 3),
    .POISON_SRC (NUM_SLICES)
  ) u_cnt (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .start_i        (ready),
    .link_up_i      (link_up_i),
    .proto_err_i    (fence_proto),
    .sw_fence_i     (sw_fence),
    .limit_snoop_i  (timeout_snoop),
    .limit_hn_i     (timeout_hn),
    .limit_home_i   (timeout_home),
    .fifo_wait_i    (fifo_wait),
    .round_trip_i   (round_trip),
    .step_o         (wait_step),
    .steps_o        (wait_steps),
    .expire_valid_i (expire_valid),
    .expire_peers_i (expire_peers),
    .expire_addr_i  (expire_addr),
    .expire_txn_i   (expire_txn),
    .poison_valid_i (poison_valid),
    .poison_peer_i  (poison_peer),
    .poison_addr_i  (poison_addr),
    .fenced_o       (fenced),
    .hold_o         (held),
    .slice_hold_o   (slice_held),
    .timeout_log_o  (cnt_timeout_log),
    .timeout_peer_o (cnt_timeout_peer),
    .timeout_addr_o (cnt_timeout_addr),
    .timeout_txn_o  (cnt_timeout_txn),
    .link_down_log_o(cnt_link_down_log),
    .sw_fence_log_o (cnt_sw_fence_log),
    .poison_log_o   (cnt_poison_log),
    .poison_peer_o  (cnt_poison_peer),
    .poison_addr_o  (cnt_poison_addr),
    .count_timeout_o(cnt_count_timeout),
    .count_fence_o  (cnt_count_fence),
    .count_poison_o (cnt_count_poison)
  );

  // on-die port
  acb_odp #(
    .NUM_SOCKETS(NUM_SOCKETS),
    .RT_DEPTH   (RT_DEPTH),
    .REQ_SRC    (DIE_REQ_SRC),
    .SNP_SRC    (DIE_SNP_SRC),
    .RSP_SRC    (DIE_RSP_SRC),
    .DAT_SRC    (DIE_DAT_SRC)
  ) u_odp (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .socket_id_i      (socket_id_i),
    .start_i          (ready),
    .die_req_valid_i  (die_req_valid_i),
    .die_req_msg_i    (die_req_msg_i),
    .die_req_credit_o (die_req_credit_o),
    .die_snp_valid_i  (die_snp_valid_i),
    .die_snp_msg_i    (die_snp_msg_i),
    .die_snp_credit_o (die_snp_credit_o),
    .die_rsp_valid_i  (die_rsp_valid_i),
    .die_rsp_msg_i    (die_rsp_msg_i),
    .die_rsp_credit_o (die_rsp_credit_o),
    .die_dat_valid_i  (die_dat_valid_i),
    .die_dat_beat_i   (die_dat_beat_i),
    .die_dat_credit_o (die_dat_credit_o),
    .die_req_valid_o  (die_req_valid_o),
    .die_req_msg_o    (die_req_msg_o),
    .die_req_credit_i (die_req_credit_i),
    .die_snp_valid_o  (die_snp_valid_o),
    .die_snp_msg_o    (die_snp_msg_o),
    .die_snp_credit_i (die_snp_credit_i),
    .die_rsp_valid_o  (die_rsp_valid_o),
    .die_rsp_msg_o    (die_rsp_msg_o),
    .die_rsp_credit_i (die_rsp_credit_i),
    .die_dat_valid_o  (die_dat_valid_o),
    .die_dat_beat_o   (die_dat_beat_o),
    .die_dat_credit_i (die_dat_credit_i),
    .route_range_i    (route_range),
    .route_intlv_i    (route_intlv),
    .route_shift_i    (route_shift),
    .rt_quota_i       (rt_quota),
    .fenced_i         (fenced),
    .weight_i         (weight),
    .req_valid_o      (odp_req_valid),
    .req_msg_o        (odp_req_msg),
    .req_peer_o       (odp_req_peer),
    .rt_free_count_i  (rt_free_count),
    .ord_sent_valid_i (ord_sent_valid),
    .ord_sent_src_i   (ord_sent_src),
    .snp_valid_o      (odp_snp_valid),
    .snp_msg_o        (odp_snp_msg),
    .snp_ready_i      (odp_snp_ready),
    .rsp_valid_o      (odp_rsp_valid),
    .rsp_msg_o        (odp_rsp_msg),
    .dat_valid_o      (odp_dat_valid),
    .dat_beat_o       (odp_dat_beat),
    .out_req_valid_i  (out_req_valid),
    .out_req_msg_i    (out_req_msg),
    .out_req_ready_o  (out_req_ready),
    .out_snp_valid_i  (out_snp_valid),
    .out_snp_msg_i    (out_snp_msg),
    .out_snp_ready_o  (out_snp_ready),
    .out_rsp_valid_i  (out_rsp_valid),
    .out_rsp_msg_i    (out_rsp_msg),
    .out_rsp_ready_o  (out_rsp_ready),
    .out_dat_valid_i  (out_dat_valid),
    .out_dat_beat_i   (out_dat_beat),
    .out_dat_ready_o  (out_dat_ready),
    .route_err_o      (route_err),
    .route_err_new_o  (route_err_new),
    .route_err_addr_o (route_err_addr),
    .route_err_txn_o  (route_err_txn),
    .route_err_agent_o(route_err_agent),
    .dat_written_i   (odp_dat_written)
  );

  // links
  for (genvar p = 0; p < NP; p++) begin : g_link
    acb_fup #(
      .NUM_SOCKETS(NUM_SOCKETS)
    ) u_fup (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .start_i      (ready),
      .link_up_i    (link_up_i[p]),
      .fence_i      (fenced[p]),
      .fence_hold_i (held),
      .rx_valid_i   (link_rx_valid_i[p]),
      .rx_flit_i    (link_rx_flit_i[p]),
      .owe_o        (owe[p]),
      .owe_taken_i  (owe_taken[p]),
      .req_valid_o  (fup_req_valid[p]),
      .req_msg_o    (fup_req_msg[p]),
      .req_hold_set_o(fup_req_hold_set[p]),
      .req_ready_i  (fup_req_ready[p]),
      .snp_valid_o  (fup_snp_valid[p]),
      .snp_msg_o    (fup_snp_msg[p]),
      .snp_ready_i  (fup_snp_ready[p]),
      .rsp_valid_o  (fup_rsp_valid[p]),
      .rsp_msg_o    (fup_rsp_msg[p]),
      .dat_valid_o  (fup_dat_valid[p]),
      .dat_beat_o   (fup_dat_beat[p]),
      .dat_grant_tag_o(fup_dat_grant_tag[p]),
      .dat_ready_i  (fup_dat_ready[p]),
      .credit_err_i (credit_err[p]),
      .idle_err_i   (idle_err[p]),
      .proto_err_o  (proto_err[p])
    );

    acb_fpk #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .REQ_SRC    (LINK_REQ_SRC),
      .SNP_SRC    (LINK_SNP_SRC),
      .RSP_SRC    (LINK_RSP_SRC),
      .DAT_SRC    (LINK_DAT_SRC)
    ) u_fpk (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .link_up_i       (link_up_i[p]),
      .fence_i         (fenced[p]),
      .weight_i        (weight[p]),
      .tx_valid_o      (link_tx_valid_o[p]),
      .tx_flit_o       (link_tx_flit_o[p]),
      .tx_ready_i      (link_tx_ready_i[p]),
      .ord_sent_valid_o(ord_sent_valid[p]),
      .ord_sent_src_o  (ord_sent_src[p]),
      .rx_valid_i      (link_rx_valid_i[p]),
      .rx_credit_i     (link_rx_flit_i[p].hdr.credit),
      .owe_i           (owe[p]),
      .owe_taken_o     (owe_taken[p]),
      .credit_err_o    (credit_err[p]),
      .req_valid_i     (fpk_req_valid[p]),
      .req_msg_i       (fpk_req_msg[p]),
      .req_ready_o     (fpk_req_ready[p]),
      .snp_valid_i     (fpk_snp_valid[p]),
      .snp_msg_i       (fpk_snp_msg[p]),
      .snp_ready_o     (fpk_snp_ready[p]),
      .rsp_valid_i     (fpk_rsp_valid[p]),
      .rsp_msg_i       (fpk_rsp_msg[p]),
      .rsp_ready_o     (fpk_rsp_ready[p]),
      .dat_valid_i     (fpk_dat_valid[p]),
      .dat_beat_i      (fpk_dat_beat[p]),
      .dat_grant_tag_i (fpk_dat_grant_tag[p]),
      .dat_ready_o     (fpk_dat_ready[p]),
      .stat_flit_o     (stat_flit[p]),
      .stat_data_flit_o(stat_data_flit[p])
    );
  end

  // slices
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [NP-1:0] link_req_valid_in;
    logic [NP-1:0] link_req_ready_out;
    logic [NP-1:0] link_snp_valid_in;
    logic [NP-1:0] link_snp_ready_out;
    logic [NP-1:0] link_rsp_valid_in;
    logic [NP-1:0] link_dat_valid_in;
    logic [NP-1:0] link_dat_ready_out;
    logic [NP-1:0] link_req_valid_out;
    acb_msg_t [NP-1:0] link_req_msg_out;
    logic [NP-1:0] link_req_ready_in;
    logic [NP-1:0] link_snp_valid_out;
    acb_msg_t [NP-1:0] link_snp_msg_out;
    logic [NP-1:0] link_snp_ready_in;
    logic [NP-1:0][1:0] link_rsp_valid_out;
    acb_msg_t [NP-1:0][1:0] link_rsp_msg_out;
    logic [NP-1:0][1:0] link_rsp_ready_in;
    logic [NP-1:0][1:0] link_dat_valid_out;
    acb_beat_t [NP-1:0][1:0] link_dat_beat_out;
    acb_grant_tag_t [NP-1:0][1:0] link_dat_grant_tag_out;
    logic [NP-1:0][1:0] link_dat_ready_in;

    for (genvar p = 0; p < NP; p++) begin : g_port
      assign link_req_valid_in[p] = fup_req_valid[p][s];
      assign fup_req_ready[p][s] = link_req_ready_out[p];
      assign link_snp_valid_in[p] = fup_snp_valid[p][s];
      assign fup_snp_ready[p][s] = link_snp_ready_out[p];
      assign link_rsp_valid_in[p] = fup_rsp_valid[p][s];
      assign link_dat_valid_in[p] = fup_dat_valid[p][s];
      assign fup_dat_ready[p][s] = link_dat_ready_out[p];

      assign fpk_req_valid[p][s] = link_req_valid_out[p];
      assign fpk_req_msg[p][s] = link_req_msg_out[p];
      assign link_req_ready_in[p] = fpk_req_ready[p][s];
      assign fpk_snp_valid[p][s] = link_snp_valid_out[p];
      assign fpk_snp_msg[p][s] = link_snp_msg_out[p];
      assign link_snp_ready_in[p] = fpk_snp_ready[p][s];
      for (genvar k = 0; k < 2; k++) begin : g_source
        assign fpk_rsp_valid[p][s*2+k] = link_rsp_valid_out[p][k];
        assign fpk_rsp_msg[p][s*2+k] = link_rsp_msg_out[p][k];
        assign link_rsp_ready_in[p][k] = fpk_rsp_ready[p][s*2+k];
        assign fpk_dat_valid[p][s*2+k] = link_dat_valid_out[p][k];
        assign fpk_dat_beat[p][s*2+k] = link_dat_beat_out[p][k];
        assign fpk_dat_grant_tag[p][s*2+k] = link_dat_grant_tag_out[p][k];
        assign link_dat_ready_in[p][k] = fpk_dat_ready[p][s*2+k];
      end
    end

    acb_slice #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH   (HT_DEPTH),
      .RT_DEPTH   (RT_DEPTH),
      .SF_ENTRIES (SF_ENTRIES),
      .SF_WAYS    (SF_WAYS),
      .SLICE      (SLICE_W'(s))
    ) u_slice (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .socket_id_i     (socket_id_i),
      .sweep_done_o    (sweep_done[s]),
      .ht_quota_i      (ht_quota),
      .weight_i        (weight),
      .recovery_done_i (recovery_done),
      .fence_i         (fenced),
      .fence_hold_i    (slice_held[s]),
      .step_i          (wait_step),
      .steps_i         (wait_steps),
      .expire_valid_o  (expire_valid[s*3+:3]),
      .expire_peers_o  (expire_peers[s*3+:3]),
      .expire_addr_o   (expire_addr[s*3+:3]),
      .expire_txn_o    (expire_txn[s*3+:3]),
      .poison_valid_o  (poison_valid[s]),
      .poison_peer_o   (poison_peer[s]),
      .poison_addr_o   (poison_addr[s]),
      .link_req_valid_i(link_req_valid_in),
      .link_req_msg_i  (fup_req_msg),
      .link_req_hold_set_i(fup_req_hold_set),
      .link_req_ready_o(link_req_ready_out),
      .link_snp_valid_i(link_snp_valid_in),
      .link_snp_msg_i  (fup_snp_msg),
      .link_snp_ready_o(link_snp_ready_out),
      .link_rsp_valid_i(link_rsp_valid_in),
      .link_rsp_msg_i  (fup_rsp_msg),
      .link_dat_valid_i(link_dat_valid_in),
      .link_dat_beat_i (fup_dat_beat),
      .link_dat_grant_tag_i(fup_dat_grant_tag),
      .link_dat_ready_o(link_dat_ready_out),
      .link_idle_o     (slice_idle_err[s]),
      .link_state_err_o(slice_state_err[s]),
      .link_req_valid_o(link_req_valid_out),
      .link_req_msg_o  (link_req_msg_out),
      .link_req_ready_i(link_req_ready_in),
      .link_snp_valid_o(link_snp_valid_out),
      .link_snp_msg_o  (link_snp_msg_out),
      .link_snp_ready_i(link_snp_ready_in),
      .link_rsp_valid_o(link_rsp_valid_out),
      .link_rsp_msg_o  (link_rsp_msg_out),
      .link_rsp_ready_i(link_rsp_ready_in),
      .link_dat_valid_o(link_dat_valid_out),
      .link_dat_beat_o (link_dat_beat_out),
      .link_dat_grant_tag_o(link_dat_grant_tag_out),
      .link_dat_ready_i(link_dat_ready_in),
      .die_req_valid_i (odp_req_valid[s]),
      .die_req_msg_i   (odp_req_msg[s]),
      .die_req_peer_i  (odp_req_peer[s]),
      .rt_free_count_o (rt_free_count[s]),
      .die_snp_valid_i (odp_snp_valid[s]),
      .die_snp_msg_i   (odp_snp_msg[s]),
      .die_snp_ready_o (odp_snp_ready[s]),
      .die_rsp_valid_i (odp_rsp_valid[s]),
      .die_rsp_msg_i   (odp_rsp_msg[s]),
      .die_dat_valid_i (odp_dat_valid[s]),
      .die_dat_beat_i  (odp_dat_beat),
      .die_dat_written_o(odp_dat_written[s]),
      .die_req_valid_o (out_req_valid[s]),
      .die_req_msg_o   (out_req_msg[s]),
      .die_req_ready_i (out_req_ready[s]),
      .die_snp_valid_o (out_snp_valid[s]),
      .die_snp_msg_o   (out_snp_msg[s]),
      .die_snp_ready_i (out_snp_ready[s]),
      .die_rsp_valid_o (out_rsp_valid[s*3+:3]),
      .die_rsp_msg_o   (out_rsp_msg[s*3+:3]),
      .die_rsp_ready_i (out_rsp_ready[s*3+:3]),
      .die_dat_valid_o (out_dat_valid[s*3+:3]),
      .die_dat_beat_o  (out_dat_beat[s*3+:3]),
      .die_dat_ready_i (out_dat_ready[s*3+:3]),
      .ord_check_valid_o(ord_check_valid[s]),
      .ord_check_peer_o (ord_check_peer[s]),
      .ord_check_src_o  (ord_check_src[s]),
      .ord_check_seq_o  (ord_check_seq[s]),
      .ord_check_turn_i (ord_check_turn[s]),
      .ord_issue_o      (ord_issue[s])
    );
  end

  // ordered writes of every slice released to the home node in number order
  acb_icb_home #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .PORTS      (NUM_SLICES)
  ) u_icb_home (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .check_valid_i(ord_check_valid),
      .check_peer_i (ord_check_peer),
      .check_src_i  (ord_check_src),
      .check_seq_i  (ord_check_seq),
      .check_turn_o (ord_check_turn),
      .issue_i      (ord_issue)
  );


endmodule
