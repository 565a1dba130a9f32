module acb_slice
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_DEPTH = DEF_HT_DEPTH,
    parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
    parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
    parameter int unsigned SF_WAYS = DEF_SF_WAYS,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [SOCKET_W-1:0] socket_id_i,
    output logic                sweep_done_o,

    // configuration
    input acb_quota_t [NP-1:0]                   ht_quota_i,
    input logic       [NP-1:0][QOS_WEIGHT_W-1:0] weight_i,
    input logic                                  recovery_done_i,
    input logic       [NP-1:0]                   fence_i,
    input logic       [NP-1:0]                   fence_hold_i,

    // containment time base and expired waits: home tracker (0), snoop engine (1), requester (2)
    input  logic [WAIT_CLASSES-1:0]                    step_i,
    input  logic [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0]  steps_i,
    output logic [             2:0]                    expire_valid_o,
    output logic [             2:0][         NP-1:0]   expire_peers_o,
    output logic [             2:0][LINE_ADDR_W-1:0]   expire_addr_o,
    output logic [             2:0][      TXN_W-1:0]   expire_txn_o,

    // lines poisoned for a fenced owner
    output logic                                       poison_valid_o,
    output logic [          PEER_W-1:0]                poison_peer_o,
    output logic [     LINE_ADDR_W-1:0]                poison_addr_o,

    // from the unpackers, per link
    input  logic      [NP-1:0] link_req_valid_i,
    input  acb_msg_t  [NP-1:0] link_req_msg_i,
    input  logic      [NP-1:0][NP-1:0] link_req_hold_set_i,
    output logic      [NP-1:0] link_req_ready_o,
    input  logic      [NP-1:0] link_snp_valid_i,
    input  acb_msg_t  [NP-1:0] link_snp_msg_i,
    output logic      [NP-1:0] link_snp_ready_o,
    input  logic      [NP-1:0] link_rsp_valid_i,
    input  acb_msg_t  [NP-1:0] link_rsp_msg_i,
    input  logic      [NP-1:0] link_dat_valid_i,
    input  acb_beat_t [NP-1:0] link_dat_beat_i,
    input  acb_grant_tag_t [NP-1:0] link_dat_grant_tag_i,
    output logic      [NP-1:0] link_dat_ready_o,
    // a response or beat that names no entry waiting for it, and a snoop answer in a state its
    // snoop does not allow
    output logic      [NP-1:0] link_idle_o,
    output logic      [NP-1:0] link_state_err_o,

    // to the packers, per link: req from rt, snp from snp, rsp and dat from ht (0) and rt (1)
    output logic      [NP-1:0]      link_req_valid_o,
    output acb_msg_t  [NP-1:0]      link_req_msg_o,
    input  logic      [NP-1:0]      link_req_ready_i,
    output logic      [NP-1:0]      link_snp_valid_o,
    output acb_msg_t  [NP-1:0]      link_snp_msg_o,
    input  logic      [NP-1:0]      link_snp_ready_i,
    output logic      [NP-1:0][1:0] link_rsp_valid_o,
    output acb_msg_t  [NP-1:0][1:0] link_rsp_msg_o,
    input  logic      [NP-1:0][1:0] link_rsp_ready_i,
    output logic      [NP-1:0][1:0] link_dat_valid_o,
    output acb_beat_t [NP-1:0][1:0] link_dat_beat_o,
    output acb_grant_tag_t [NP-1:0][1:0] link_dat_grant_tag_o,
    input  logic      [NP-1:0][1:0] link_dat_ready_i,

    // from the on-die port
    input  logic                        die_req_valid_i,
    input  acb_msg_t                    die_req_msg_i,
    input  logic      [PEER_W-1:0]      die_req_peer_i,
    output logic      [    NP-1:0][1:0] rt_free_count_o,
    input  logic                        die_snp_valid_i,
    input  acb_msg_t                    die_snp_msg_i,
    output logic                        die_snp_ready_o,
    input  logic      [    NP-1:0]      die_rsp_valid_i,
    input  acb_msg_t  [    NP-1:0]      die_rsp_msg_i,
    input  logic      [    NP-1:0]      die_dat_valid_i,
    input  acb_beat_t [    NP-1:0]      die_dat_beat_i,
    // die beats written into the line buffers per lane, home side (0) and requester side (1)
    output logic      [    NP-1:0][1:0] die_dat_written_o,

    // to the on-die port: req from ht; snp from rt; rsp and dat from rt (0), ht (1), snp (2)
    output logic            die_req_valid_o,
    output acb_msg_t        die_req_msg_o,
    input  logic            die_req_ready_i,
    output logic            die_snp_valid_o,
    output acb_msg_t        die_snp_msg_o,
    input  logic            die_snp_ready_i,
    output logic      [2:0] die_rsp_valid_o,
    output acb_msg_t  [2:0] die_rsp_msg_o,
    input  logic      [2:0] die_rsp_ready_i,
    output logic      [2:0] die_dat_valid_o,
    output acb_beat_t [2:0] die_dat_beat_o,
    input  logic      [2:0] die_dat_ready_i,

    // ordered writes of the home tracker and their turn
    output logic                 ord_check_valid_o,
    output logic [   PEER_W-1:0] ord_check_peer_o,
    output logic [ORD_SRC_W-1:0] ord_check_src_o,
    output logic [ORD_SEQ_W-1:0] ord_check_seq_o,
    input  logic                 ord_check_turn_i,
    output logic                 ord_issue_o
);

  `include "acb_assert.svh"

  localparam int unsigned HT_ENTRIES = HT_DEPTH / NUM_SLICES;
  localparam int unsigned HT_INDEX_W = $clog2(HT_ENTRIES);
  localparam int unsigned DIE_SNOOPS = 4;
  localparam int unsigned SNP_OWN = DIE_SNOOPS + SF_VB_DEPTH;
  localparam int unsigned SNP_OWN_W = $clog2(SNP_OWN);
  localparam int unsigned SEQ_ENTRIES = HT_ENTRIES + SF_VB_DEPTH;
  localparam int unsigned SEQ_ID_W = $clog2(SEQ_ENTRIES);
  localparam int unsigned LB_LINES = HT_ENTRIES + SNP_OWN;
  localparam int unsigned LINE_W = $clog2(LB_LINES);
  localparam int unsigned VB_W = $clog2(SF_VB_DEPTH);
  localparam int unsigned READERS = NP + 2;
  localparam int unsigned BANKS = 3;

  function automatic logic is_home(logic [TXN_W-1:0] txn);
    acb_unit_e unit;
    unit = txn_unpack(txn).unit;
    return (unit == UNIT_HT) || (unit == UNIT_SNP);
  endfunction

  function automatic logic is_unit(logic [TXN_W-1:0] txn, acb_unit_e unit);
    return txn_unpack(txn).unit == unit;
  endfunction

  // home-side beats must name an entry or slot waiting on their link
  logic [HT_ENTRIES-1:0][NP-1:0] ht_write_wait;
  logic [  LB_LINES-1:0][NP-1:0] snp_data_wait;
  logic [        NP-1:0]         ht_link_idle;
  logic [        NP-1:0]         snp_link_idle;
  logic [        NP-1:0]         rt_link_idle;
  logic [        NP-1:0]         home_beat_ok;
  logic [        NP-1:0]         home_beat_idle_q;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      automatic logic [TXN_INDEX_W-1:0] index = txn_unpack(link_dat_beat_i[port].tag.txn).index;
      if (is_unit(link_dat_beat_i[port].tag.txn, UNIT_HT)) begin
        home_beat_ok[port] = (32'(index) < HT_ENTRIES) && ht_write_wait[HT_INDEX_W'(index)][port];
      end else begin
        home_beat_ok[port] = (32'(index) < LB_LINES) && snp_data_wait[LINE_W'(index)][port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_beat_idle_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NP; port++) begin
        home_beat_idle_q[port] <= link_dat_valid_i[port]
                                  && is_home(link_dat_beat_i[port].tag.txn) && !home_beat_ok[port];
      end
    end
  end

  assign link_idle_o = ht_link_idle | snp_link_idle | rt_link_idle | home_beat_idle_q;

  // inbound steering by unit
  logic [NP-1:0] ht_link_rsp_valid;
  logic [NP-1:0] snp_link_rsp_valid;
  logic [NP-1:0] rt_link_rsp_valid;
  logic [NP-1:0] home_link_dat_valid;
  logic [NP-1:0] rt_link_dat_valid;
  logic [NP-1:0] ht_die_rsp_valid;
  logic [NP-1:0] snp_die_rsp_valid;
  logic [NP-1:0] rt_die_rsp_valid;
  logic [NP-1:0] home_die_dat_valid;
  logic [NP-1:0] home_die_dat_written;
  logic [NP-1:0] rt_die_dat_written;
  logic [NP-1:0] rt_die_dat_valid;
  logic [NP-1:0] snp_beat_valid;
  logic [NP-1:0][LINE_W-1:0] snp_beat_line;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      ht_link_rsp_valid[port] = link_rsp_valid_i[port] &&
          is_unit(link_rsp_msg_i[port].txn, UNIT_HT);
      snp_link_rsp_valid[port] = link_rsp_valid_i[port] &&
          is_unit(link_rsp_msg_i[port].txn, UNIT_SNP);
      rt_link_rsp_valid[port] = link_rsp_valid_i[port] && !is_home(link_rsp_msg_i[port].txn);
      home_link_dat_valid[port] = link_dat_valid_i[port] && is_home(link_dat_beat_i[port].tag.txn)
                                  && home_beat_ok[port];
      rt_link_dat_valid[port] = link_dat_valid_i[port] && !is_home(link_dat_beat_i[port].tag.txn);
      ht_die_rsp_valid[port] = die_rsp_valid_i[port] && is_unit(die_rsp_msg_i[port].txn, UNIT_HT);
      snp_die_rsp_valid[port] = die_rsp_valid_i[port] && is_unit(die_rsp_msg_i[port].txn, UNIT_SNP);
      rt_die_rsp_valid[port] = die_rsp_valid_i[port] && !is_home(die_rsp_msg_i[port].txn);
      home_die_dat_valid[port] = die_dat_valid_i[port] && is_home(die_dat_beat_i[port].tag.txn);
      rt_die_dat_valid[port] = die_dat_valid_i[port] && !is_home(die_dat_beat_i[port].tag.txn);
    end
  end

  // line buffer
  logic      [     NP-1:0]              home_link_dat_ready;
  logic      [     NP-1:0]              rt_link_dat_ready;
  logic      [  BANKS-1:0]              written_valid;
  logic      [  BANKS-1:0][ LINE_W-1:0] written_line;
  logic      [  BANKS-1:0]              written_beat;
  logic      [READERS-1:0]              lb_read_valid;
  logic      [READERS-1:0]              lb_read_ready;
  logic      [READERS-1:0][ LINE_W-1:0] lb_read_line;
  logic      [READERS-1:0][AGENT_W-1:0] lb_read_agent;
  logic      [READERS-1:0][  TXN_W-1:0] lb_read_txn;
  logic      [READERS-1:0]              lb_read_poison;
  logic      [READERS-1:0]              lb_read_keep_mask;
  acb_grant_tag_t [READERS-1:0]         lb_read_grant_tag;
  logic      [READERS-1:0]              lb_out_valid;
  acb_beat_t [READERS-1:0]              lb_out_beat;
  // the die readers' beats carry no GRANT
  // verilator lint_off UNUSEDSIGNAL
  acb_grant_tag_t [READERS-1:0]         lb_out_grant_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic      [READERS-1:0]              lb_out_ready;

  acb_ht_lb #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .LINES      (LB_LINES),
      .READERS    (READERS)
  ) u_lb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_dat_valid_i(home_link_dat_valid),
      .link_dat_beat_i (link_dat_beat_i),
      .link_dat_ready_o(home_link_dat_ready),
      .link_fenced_i   (fence_i),
      .die_dat_valid_i (home_die_dat_valid),
      .die_dat_beat_i  (die_dat_beat_i),
      .die_dat_written_o(home_die_dat_written),
      .written_valid_o (written_valid),
      .written_line_o  (written_line),
      .written_beat_o  (written_beat),
      .read_valid_i    (lb_read_valid),
      .read_ready_o    (lb_read_ready),
      .read_line_i     (lb_read_line),
      .read_agent_i    (lb_read_agent),
      .read_txn_i      (lb_read_txn),
      .read_poison_i   (lb_read_poison),
      .read_keep_mask_i(lb_read_keep_mask),
      .read_grant_tag_i(lb_read_grant_tag),
      .out_valid_o     (lb_out_valid),
      .out_beat_o      (lb_out_beat),
      .out_grant_tag_o (lb_out_grant_tag),
      .out_ready_i     (lb_out_ready)
  );

  // snoop beats taken, for the gather to tell them from announced data
  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      snp_beat_valid[port] = home_link_dat_valid[port] && home_link_dat_ready[port]
                             && is_unit(link_dat_beat_i[port].tag.txn, UNIT_SNP);
      snp_beat_line[port]  = LINE_W'(txn_unpack(link_dat_beat_i[port].tag.txn).index);
    end
  end

  // sequencer: port 0 tracker requests, port 1 evictions
  logic [         1:0]                  seq_lookup_valid;
  logic [         1:0][   SEQ_ID_W-1:0] seq_lookup_id;
  logic [         1:0][LINE_ADDR_W-1:0] seq_lookup_addr;
  logic [         1:0]                  seq_result_valid;
  logic [         1:0][   SEQ_ID_W-1:0] seq_result_id;
  logic [         1:0]                  seq_result_owner;
  logic                                 seq_release_valid;
  logic [SEQ_ID_W-1:0]                  seq_release_id;
  logic                                 seq_wake_valid;
  logic [SEQ_ID_W-1:0]                  seq_wake_id;
  logic                                 seq_wake_ht;
  logic                                 ht_release_valid;
  logic [SEQ_ID_W-1:0]                  ht_release_id;
  logic                                 snp_release_valid;
  logic [SEQ_ID_W-1:0]                  snp_release_id;
  logic [HT_ENTRIES-1:0]                ht_round_started;
  logic [SF_VB_DEPTH-1:0]               snp_round_started;

  // Each peer has at most one request per line whose round has not begun, and one older
  // eviction can come first. The bound is given for peer requests, which take port 0, and not
  // for evictions.
  acb_seq #(
      .ENTRIES    (SEQ_ENTRIES),
      .LOOKUPS    (2),
      .ROUND_LIMIT(NUM_SOCKETS),
      .ROUND_PORTS(2'b01)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (seq_lookup_valid),
      .lookup_id_i    (seq_lookup_id),
      .lookup_addr_i  (seq_lookup_addr),
      .result_valid_o (seq_result_valid),
      .result_id_o    (seq_result_id),
      .result_owner_o (seq_result_owner),
      .release_valid_i(seq_release_valid),
      .release_id_i   (seq_release_id),
      .round_started_i({snp_round_started, ht_round_started}),
      .wake_valid_o   (seq_wake_valid),
      .wake_id_o      (seq_wake_id)
  );

  // evictions release ahead of tracker entries so that a victim-buffer index is free for reuse
  assign seq_release_valid = snp_release_valid || ht_release_valid;
  assign seq_release_id    = snp_release_valid ? snp_release_id : ht_release_id;
  assign seq_wake_ht       = (seq_wake_id < SEQ_ID_W'(HT_ENTRIES));

  // Snoop filter, with a port for the tracker and one for the snoop engine. A tracker access
  // registered after an engine update must reach the filter after it, because the engine decided
  // on the record without it. The filter serves one bank oldest first, and the engine takes the
  // higher port so that it also goes first when both were registered in the same cycle.
  localparam int unsigned SF_PORT_HT = 0;
  localparam int unsigned SF_PORT_SNP = 1;
  localparam int unsigned SF_PORTS = 2;

  logic                                           ht_sf_valid;
  logic                                           ht_sf_ready;
  acb_sf_op_e                                     ht_sf_op;
  logic        [LINE_ADDR_W-1:0]                  ht_sf_addr;
  acb_sf_rec_t                                    ht_sf_rec;
  logic        [ HT_INDEX_W-1:0]                  ht_sf_index;
  logic                                           snp_sf_valid;
  logic                                           snp_sf_ready;
  acb_sf_op_e                                     snp_sf_op;
  logic        [LINE_ADDR_W-1:0]                  snp_sf_addr;
  acb_sf_rec_t                                    snp_sf_rec;
  logic        [  SNP_OWN_W-1:0]                  snp_sf_index;
  logic        [   SF_PORTS-1:0]                  sf_req_valid;
  logic        [   SF_PORTS-1:0]                  sf_req_ready;
  acb_sf_op_e  [   SF_PORTS-1:0]                  sf_req_op;
  logic        [   SF_PORTS-1:0][LINE_ADDR_W-1:0] sf_req_addr;
  acb_sf_rec_t [   SF_PORTS-1:0]                  sf_req_rec;
  logic        [   SF_PORTS-1:0][    SF_ID_W-1:0] sf_req_id;
  logic        [   SF_PORTS-1:0]                  sf_rsp_valid;
  logic        [   SF_PORTS-1:0][    SF_ID_W-1:0] sf_rsp_id;
  logic        [   SF_PORTS-1:0]                  sf_rsp_hit;
  logic        [   SF_PORTS-1:0]                  sf_rsp_retry;
  acb_sf_rec_t [   SF_PORTS-1:0]                  sf_rsp_rec;
  logic                                           sf_evict_valid;
  logic        [LINE_ADDR_W-1:0]                  sf_evict_addr;
  acb_sf_rec_t                                    sf_evict_rec;
  logic        [       VB_W-1:0]                  sf_evict_vb_index;
  logic                                           sf_evict_held;
  logic        [     PEER_W-1:0]                  sf_evict_peer;

  assign sf_req_valid[SF_PORT_HT]  = ht_sf_valid;
  assign sf_req_op[SF_PORT_HT]     = ht_sf_op;
  assign sf_req_addr[SF_PORT_HT]   = ht_sf_addr;
  assign sf_req_rec[SF_PORT_HT]    = ht_sf_rec;
  assign sf_req_id[SF_PORT_HT]     = SF_ID_W'(ht_sf_index);
  assign ht_sf_ready               = sf_req_ready[SF_PORT_HT];
  assign sf_req_valid[SF_PORT_SNP] = snp_sf_valid;
  assign sf_req_op[SF_PORT_SNP]    = snp_sf_op;
  assign sf_req_addr[SF_PORT_SNP]  = snp_sf_addr;
  assign sf_req_rec[SF_PORT_SNP]   = snp_sf_rec;
  assign sf_req_id[SF_PORT_SNP]    = SF_ID_W'(snp_sf_index);
  assign snp_sf_ready              = sf_req_ready[SF_PORT_SNP];

  // outputs not needed here are left open
  // verilator lint_off PINCONNECTEMPTY
  acb_sf #(
      .NUM_SOCKETS  (NUM_SOCKETS),
      .SF_ENTRIES   (SF_ENTRIES),
      .SF_WAYS      (SF_WAYS),
      .VB_DEPTH     (SF_VB_DEPTH),
      .PORTS        (SF_PORTS),
      .PIN_IDS      (HT_ENTRIES),
      .EVICT_ID_BASE(DIE_SNOOPS)
  ) u_sf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sweep_done_o    (sweep_done_o),
      .hold_i          (fence_hold_i),
      .req_valid_i     (sf_req_valid),
      .req_ready_o     (sf_req_ready),
      .req_op_i        (sf_req_op),
      .req_addr_i      (sf_req_addr),
      .req_rec_i       (sf_req_rec),
      .req_id_i        (sf_req_id),
      .rsp_valid_o     (sf_rsp_valid),
      .rsp_id_o        (sf_rsp_id),
      .rsp_hit_o       (sf_rsp_hit),
      .rsp_retry_o     (sf_rsp_retry),
      .rsp_rec_o       (sf_rsp_rec),
      .evict_valid_o   (sf_evict_valid),
      .evict_addr_o    (sf_evict_addr),
      .evict_rec_o     (sf_evict_rec),
      .evict_vb_index_o(sf_evict_vb_index),
      .evict_held_o    (sf_evict_held),
      .vb_busy_o       ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // tracker and snoop engine
  logic        [         NP-1:0]                  ht_link_rsp_valid_out;
  acb_msg_t    [         NP-1:0]                  ht_link_rsp_msg_out;
  logic        [         NP-1:0]                  ht_link_rsp_ready_in;
  logic                                           job_valid;
  logic        [ HT_INDEX_W-1:0]                  job_index;
  logic        [         NP-1:0]                  job_peers;
  acb_opcode_e                                    job_opcode;
  logic                                           job_owner_valid;
  logic        [     PEER_W-1:0]                  job_owner;
  logic        [ HT_ENTRIES-1:0]                  gather_poison;
  logic        [ HT_ENTRIES-1:0]                  gather_done;
  logic        [ HT_ENTRIES-1:0]                  gather_dirty;
  logic        [ HT_ENTRIES-1:0]                  gather_owned;
  logic        [ HT_ENTRIES-1:0][         NP-1:0] gather_gone;
  logic        [ HT_ENTRIES-1:0][LINE_ADDR_W-1:0] entry_addr;
  logic        [ HT_ENTRIES-1:0]                  entry_hold;
  logic        [ HT_ENTRIES-1:0]                  entry_held;
  logic        [ HT_ENTRIES-1:0]                  entry_release_hold;
  logic        [ HT_ENTRIES-1:0][         NP-1:0] entry_hold_set;
  logic        [ HT_ENTRIES-1:0][         NP-1:0] entry_hold_keep;
  logic        [ HT_ENTRIES-1:0]                  entry_wb;
  logic        [ HT_ENTRIES-1:0]                  entry_wb_data;
  logic        [ HT_ENTRIES-1:0][     PEER_W-1:0] entry_peer;
  logic                                           ht_free_valid;
  logic        [ HT_ENTRIES-1:0]                  entry_rmw;
  logic        [ HT_ENTRIES-1:0]                  entry_writeback;
  logic        [ HT_ENTRIES-1:0]                  entry_pin;
  logic        [ HT_ENTRIES-1:0]                  entry_snoop_held;
  logic                                           ht_alloc_valid;
  logic        [ HT_INDEX_W-1:0]                  ht_alloc_index;
  logic        [LINE_ADDR_W-1:0]                  ht_alloc_addr;
  logic        [ HT_INDEX_W-1:0]                  ht_free_index;

  // Eviction writebacks issue through the tracker's HN picker as requests of the peer whose
  // allocation displaced the record, read from the allocating entry as the filter answers.
  localparam int unsigned HT_SLOTS = 1 << HT_INDEX_W;

  logic                                           snp_hn_req_valid;
  acb_msg_t                                       snp_hn_req_msg;
  logic        [     PEER_W-1:0]                  snp_hn_req_peer;
  logic                                           snp_hn_req_ready;
  logic        [   HT_SLOTS-1:0][     PEER_W-1:0] entry_peer_pad;

  always_comb begin
    entry_peer_pad                 = '0;
    entry_peer_pad[HT_ENTRIES-1:0] = entry_peer;
  end

  assign sf_evict_peer = entry_peer_pad[HT_INDEX_W'(sf_rsp_id[SF_PORT_HT])];

  acb_ht #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH   (HT_DEPTH),
      .SLICE      (SLICE),
      .SEQ_ID_W   (SEQ_ID_W),
      .LINE_W     (LINE_W)
  ) u_ht (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .socket_id_i        (socket_id_i),
      .ht_quota_i         (ht_quota_i),
      .weight_i           (weight_i),
      .fence_i            (fence_i),
      .fence_hold_i       (fence_hold_i),
      .step_i             (step_i),
      .steps_i            (steps_i),
      .expire_valid_o     (expire_valid_o[0]),
      .expire_peers_o     (expire_peers_o[0]),
      .expire_addr_o      (expire_addr_o[0]),
      .expire_txn_o       (expire_txn_o[0]),
      .link_req_valid_i   (link_req_valid_i),
      .link_req_msg_i     (link_req_msg_i),
      .link_req_hold_set_i(link_req_hold_set_i),
      .link_req_ready_o   (link_req_ready_o),
      .link_rsp_valid_i   (ht_link_rsp_valid),
      .link_rsp_msg_i     (link_rsp_msg_i),
      .link_idle_o        (ht_link_idle),
      .write_wait_o       (ht_write_wait),
      .die_rsp_valid_i    (ht_die_rsp_valid),
      .die_rsp_msg_i      (die_rsp_msg_i),
      .written_valid_i    (written_valid),
      .written_line_i     (written_line),
      .written_beat_i     (written_beat),
      .lb_read_valid_o    (lb_read_valid[NP:0]),
      .lb_read_ready_i    (lb_read_ready[NP:0]),
      .lb_read_line_o     (lb_read_line[NP:0]),
      .lb_read_agent_o    (lb_read_agent[NP:0]),
      .lb_read_txn_o      (lb_read_txn[NP:0]),
      .lb_read_poison_o   (lb_read_poison[NP:0]),
      .lb_read_keep_mask_o(lb_read_keep_mask[NP:0]),
      .lb_read_grant_tag_o(lb_read_grant_tag[NP:0]),
      .link_rsp_valid_o   (ht_link_rsp_valid_out),
      .link_rsp_msg_o     (ht_link_rsp_msg_out),
      .link_rsp_ready_i   (ht_link_rsp_ready_in),
      .die_req_valid_o    (die_req_valid_o),
      .die_req_msg_o      (die_req_msg_o),
      .die_req_ready_i    (die_req_ready_i),
      .evict_valid_i      (snp_hn_req_valid),
      .evict_msg_i        (snp_hn_req_msg),
      .evict_peer_i       (snp_hn_req_peer),
      .evict_ready_o      (snp_hn_req_ready),
      .die_rsp_valid_o    (die_rsp_valid_o[1]),
      .die_rsp_msg_o      (die_rsp_msg_o[1]),
      .die_rsp_ready_i    (die_rsp_ready_i[1]),
      .seq_lookup_valid_o (seq_lookup_valid[0]),
      .seq_lookup_id_o    (seq_lookup_id[0]),
      .seq_lookup_addr_o  (seq_lookup_addr[0]),
      .seq_result_valid_i (seq_result_valid[0]),
      .seq_result_id_i    (seq_result_id[0]),
      .seq_result_owner_i (seq_result_owner[0]),
      .seq_wake_valid_i   (seq_wake_valid && seq_wake_ht),
      .seq_wake_id_i      (seq_wake_id),
      .seq_release_valid_o(ht_release_valid),
      .seq_release_id_o   (ht_release_id),
      .seq_release_ready_i(!snp_release_valid),
      .seq_round_started_o(ht_round_started),
      .sf_req_valid_o     (ht_sf_valid),
      .sf_req_ready_i     (ht_sf_ready),
      .sf_req_op_o        (ht_sf_op),
      .sf_req_addr_o      (ht_sf_addr),
      .sf_req_rec_o       (ht_sf_rec),
      .sf_req_index_o     (ht_sf_index),
      .sf_rsp_valid_i     (sf_rsp_valid[SF_PORT_HT]),
      .sf_rsp_index_i     (HT_INDEX_W'(sf_rsp_id[SF_PORT_HT])),
      .sf_rsp_hit_i       (sf_rsp_hit[SF_PORT_HT]),
      .sf_rsp_retry_i     (sf_rsp_retry[SF_PORT_HT]),
      .sf_rsp_rec_i       (sf_rsp_rec[SF_PORT_HT]),
      .job_valid_o        (job_valid),
      .job_index_o        (job_index),
      .job_peers_o        (job_peers),
      .job_opcode_o       (job_opcode),
      .job_owner_valid_o  (job_owner_valid),
      .job_owner_o        (job_owner),
      .gather_done_i      (gather_done),
      .gather_dirty_i     (gather_dirty),
      .gather_owned_i     (gather_owned),
      .gather_gone_i      (gather_gone),
      .gather_poison_i    (gather_poison),
      .entry_addr_o       (entry_addr),
      .entry_hold_o       (entry_hold),
      .entry_held_o       (entry_held),
      .release_hold_i     (entry_release_hold),
      .hold_keep_i        (entry_hold_keep),
      .entry_hold_set_o   (entry_hold_set),
      .entry_wb_o         (entry_wb),
      .entry_wb_data_o    (entry_wb_data),
      .entry_peer_o       (entry_peer),
      .entry_pin_i        (entry_pin),
      .snoop_held_i       (entry_snoop_held),
      .entry_writeback_o  (entry_writeback),
      .entry_rmw_o        (entry_rmw),
      .alloc_valid_o      (ht_alloc_valid),
      .alloc_index_o      (ht_alloc_index),
      .alloc_addr_o       (ht_alloc_addr),
      .free_valid_o       (ht_free_valid),
      .free_index_o       (ht_free_index),
      .ord_check_valid_o  (ord_check_valid_o),
      .ord_check_peer_o   (ord_check_peer_o),
      .ord_check_src_o    (ord_check_src_o),
      .ord_check_seq_o    (ord_check_seq_o),
      .ord_check_turn_i   (ord_check_turn_i),
      .ord_issue_o        (ord_issue_o)
  );

  acb_snp #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH   (HT_DEPTH),
      .SLICE      (SLICE),
      .DIE_ENTRIES(DIE_SNOOPS),
      .VB_DEPTH   (SF_VB_DEPTH),
      .SEQ_ID_W   (SEQ_ID_W),
      .LINE_W     (LINE_W)
  ) u_snp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .socket_id_i        (socket_id_i),
      .recovery_done_i    (recovery_done_i),
      .fence_i            (fence_i),
      .fence_hold_i       (fence_hold_i),
      .step_i             (step_i),
      .steps_i            (steps_i),
      .expire_valid_o     (expire_valid_o[1]),
      .expire_peers_o     (expire_peers_o[1]),
      .expire_addr_o      (expire_addr_o[1]),
      .expire_txn_o       (expire_txn_o[1]),
      .poison_valid_o     (poison_valid_o),
      .poison_peer_o      (poison_peer_o),
      .poison_addr_o      (poison_addr_o),
      .job_valid_i        (job_valid),
      .job_index_i        (job_index),
      .job_peers_i        (job_peers),
      .job_opcode_i       (job_opcode),
      .job_owner_valid_i  (job_owner_valid),
      .job_owner_i        (job_owner),
      .gather_done_o      (gather_done),
      .gather_dirty_o     (gather_dirty),
      .gather_owned_o     (gather_owned),
      .gather_gone_o      (gather_gone),
      .gather_poison_o    (gather_poison),
      .ht_addr_i          (entry_addr),
      .ht_hold_i          (entry_hold),
      .ht_held_i          (entry_held),
      .ht_release_hold_o  (entry_release_hold),
      .ht_hold_set_i      (entry_hold_set),
      .ht_hold_keep_o     (entry_hold_keep),
      .ht_wb_i            (entry_wb),
      .ht_wb_data_i       (entry_wb_data),
      .ht_peer_i          (entry_peer),
      .ht_pin_o           (entry_pin),
      .ht_snoop_held_o    (entry_snoop_held),
      .ht_writeback_i     (entry_writeback),
      .ht_rmw_i           (entry_rmw),
      .ht_alloc_valid_i   (ht_alloc_valid),
      .ht_alloc_index_i   (ht_alloc_index),
      .ht_alloc_addr_i    (ht_alloc_addr),
      .ht_free_valid_i    (ht_free_valid),
      .ht_free_index_i    (ht_free_index),
      .link_snp_valid_o   (link_snp_valid_o),
      .link_snp_msg_o     (link_snp_msg_o),
      .link_snp_ready_i   (link_snp_ready_i),
      .link_rsp_valid_i   (snp_link_rsp_valid),
      .link_rsp_msg_i     (link_rsp_msg_i),
      .link_idle_o        (snp_link_idle),
      .link_state_err_o   (link_state_err_o),
      .data_wait_o        (snp_data_wait),
      .beat_valid_i       (snp_beat_valid),
      .beat_line_i        (snp_beat_line),
      .written_valid_i    (written_valid),
      .written_line_i     (written_line),
      .die_snp_valid_i    (die_snp_valid_i),
      .die_snp_msg_i      (die_snp_msg_i),
      .die_snp_ready_o    (die_snp_ready_o),
      .die_rsp_valid_i    (snp_die_rsp_valid),
      .die_rsp_msg_i      (die_rsp_msg_i),
      .die_req_valid_o    (snp_hn_req_valid),
      .die_req_msg_o      (snp_hn_req_msg),
      .die_req_peer_o     (snp_hn_req_peer),
      .die_req_ready_i    (snp_hn_req_ready),
      .die_rsp_valid_o    (die_rsp_valid_o[2]),
      .die_rsp_msg_o      (die_rsp_msg_o[2]),
      .die_rsp_ready_i    (die_rsp_ready_i[2]),
      .lb_read_valid_o    (lb_read_valid[NP+1]),
      .lb_read_ready_i    (lb_read_ready[NP+1]),
      .lb_read_line_o     (lb_read_line[NP+1]),
      .lb_read_agent_o    (lb_read_agent[NP+1]),
      .lb_read_txn_o      (lb_read_txn[NP+1]),
      .lb_read_poison_o   (lb_read_poison[NP+1]),
      .sf_req_valid_o     (snp_sf_valid),
      .sf_req_ready_i     (snp_sf_ready),
      .sf_req_op_o        (snp_sf_op),
      .sf_req_addr_o      (snp_sf_addr),
      .sf_req_rec_o       (snp_sf_rec),
      .sf_req_index_o     (snp_sf_index),
      .sf_rsp_valid_i     (sf_rsp_valid[SF_PORT_SNP]),
      .sf_rsp_index_i     (SNP_OWN_W'(sf_rsp_id[SF_PORT_SNP])),
      .sf_rsp_hit_i       (sf_rsp_hit[SF_PORT_SNP]),
      .sf_rsp_retry_i     (sf_rsp_retry[SF_PORT_SNP]),
      .sf_rsp_rec_i       (sf_rsp_rec[SF_PORT_SNP]),
      .sf_evict_valid_i   (sf_evict_valid),
      .sf_evict_addr_i    (sf_evict_addr),
      .sf_evict_rec_i     (sf_evict_rec),
      .sf_evict_vb_index_i(sf_evict_vb_index),
      .sf_evict_peer_i    (sf_evict_peer),
      .sf_evict_held_i    (sf_evict_held),
      .seq_lookup_valid_o (seq_lookup_valid[1]),
      .seq_lookup_id_o    (seq_lookup_id[1]),
      .seq_lookup_addr_o  (seq_lookup_addr[1]),
      .seq_result_valid_i (seq_result_valid[1]),
      .seq_result_id_i    (seq_result_id[1]),
      .seq_result_owner_i (seq_result_owner[1]),
      .seq_wake_valid_i   (seq_wake_valid && !seq_wake_ht),
      .seq_wake_id_i      (seq_wake_id),
      .seq_release_valid_o(snp_release_valid),
      .seq_release_id_o   (snp_release_id),
      .seq_round_started_o(snp_round_started)
  );

  assign lb_read_keep_mask[NP+1] = 1'b0;
  assign lb_read_grant_tag[NP+1] = '0;

  // requester side
  logic      [NP-1:0] rt_link_rsp_valid_out;
  acb_msg_t  [NP-1:0] rt_link_rsp_msg_out;
  logic      [NP-1:0] rt_link_rsp_ready_in;
  logic      [NP-1:0] rt_link_dat_valid_out;
  acb_beat_t [NP-1:0] rt_link_dat_beat_out;
  logic      [NP-1:0] rt_link_dat_ready_in;

  acb_rt #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .RT_DEPTH   (RT_DEPTH),
      .SLICE      (SLICE)
  ) u_rt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .socket_id_i     (socket_id_i),
      .fence_i         (fence_i),
      .step_i          (step_i),
      .steps_i         (steps_i),
      .expire_valid_o  (expire_valid_o[2]),
      .expire_peers_o  (expire_peers_o[2]),
      .expire_addr_o   (expire_addr_o[2]),
      .expire_txn_o    (expire_txn_o[2]),
      .req_valid_i     (die_req_valid_i),
      .req_msg_i       (die_req_msg_i),
      .req_peer_i      (die_req_peer_i),
      .free_count_o    (rt_free_count_o),
      .link_snp_valid_i(link_snp_valid_i),
      .link_snp_msg_i  (link_snp_msg_i),
      .link_snp_ready_o(link_snp_ready_o),
      .link_rsp_valid_i(rt_link_rsp_valid),
      .link_rsp_msg_i  (link_rsp_msg_i),
      .link_dat_valid_i(rt_link_dat_valid),
      .link_dat_beat_i (link_dat_beat_i),
      .link_dat_grant_tag_i(link_dat_grant_tag_i),
      .link_dat_ready_o(rt_link_dat_ready),
      .link_idle_o     (rt_link_idle),
      .die_rsp_valid_i (rt_die_rsp_valid),
      .die_rsp_msg_i   (die_rsp_msg_i),
      .die_dat_valid_i (rt_die_dat_valid),
      .die_dat_beat_i  (die_dat_beat_i),
      .die_dat_written_o(rt_die_dat_written),
      .link_req_valid_o(link_req_valid_o),
      .link_req_msg_o  (link_req_msg_o),
      .link_req_ready_i(link_req_ready_i),
      .link_rsp_valid_o(rt_link_rsp_valid_out),
      .link_rsp_msg_o  (rt_link_rsp_msg_out),
      .link_rsp_ready_i(rt_link_rsp_ready_in),
      .link_dat_valid_o(rt_link_dat_valid_out),
      .link_dat_beat_o (rt_link_dat_beat_out),
      .link_dat_ready_i(rt_link_dat_ready_in),
      .die_snp_valid_o (die_snp_valid_o),
      .die_snp_msg_o   (die_snp_msg_o),
      .die_snp_ready_i (die_snp_ready_i),
      .die_rsp_valid_o (die_rsp_valid_o[0]),
      .die_rsp_msg_o   (die_rsp_msg_o[0]),
      .die_rsp_ready_i (die_rsp_ready_i[0]),
      .die_dat_valid_o (die_dat_valid_o[0]),
      .die_dat_beat_o  (die_dat_beat_o[0]),
      .die_dat_ready_i (die_dat_ready_i[0])
  );

  assign link_dat_ready_o = home_link_dat_ready | rt_link_dat_ready;

  always_comb begin
    for (int unsigned lane = 0; lane < NP; lane++) begin
      die_dat_written_o[lane] = {rt_die_dat_written[lane], home_die_dat_written[lane]};
    end
  end

  // outbound sources
  always_comb begin
    for (int unsigned link = 0; link < NP; link++) begin
      link_rsp_valid_o[link][0]  = ht_link_rsp_valid_out[link];
      link_rsp_msg_o[link][0]    = ht_link_rsp_msg_out[link];
      ht_link_rsp_ready_in[link] = link_rsp_ready_i[link][0];
      link_rsp_valid_o[link][1]  = rt_link_rsp_valid_out[link];
      link_rsp_msg_o[link][1]    = rt_link_rsp_msg_out[link];
      rt_link_rsp_ready_in[link] = link_rsp_ready_i[link][1];
      link_dat_valid_o[link][0]  = lb_out_valid[link];
      link_dat_beat_o[link][0]   = lb_out_beat[link];
      link_dat_grant_tag_o[link][0] = lb_out_grant_tag[link];
      link_dat_grant_tag_o[link][1] = '0;
      lb_out_ready[link]         = link_dat_ready_i[link][0];
      link_dat_valid_o[link][1]  = rt_link_dat_valid_out[link];
      link_dat_beat_o[link][1]   = rt_link_dat_beat_out[link];
      rt_link_dat_ready_in[link] = link_dat_ready_i[link][1];
    end
    die_dat_valid_o[1] = lb_out_valid[NP];
    die_dat_beat_o[1]  = lb_out_beat[NP];
    lb_out_ready[NP]   = die_dat_ready_i[1];
    die_dat_valid_o[2] = lb_out_valid[NP+1];
    die_dat_beat_o[2]  = lb_out_beat[NP+1];
    lb_out_ready[NP+1] = die_dat_ready_i[2];
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(sf_request_held, ht_sf_valid && !ht_sf_ready |=> ht_sf_valid)
  `ACB_ASSERT(one_release, ht_release_valid |-> !snp_release_valid)
  `ACB_ASSERT(snp_sf_request_held, snp_sf_valid && !snp_sf_ready |=> snp_sf_valid)
`endif

endmodule
