module fv_snp_hold
  import acb_pkg::*;
#(
    parameter int unsigned HT_DEPTH = 32,
    parameter int unsigned VB_DEPTH = 4,
    parameter int unsigned DIE_ENTRIES = 4,
    localparam int unsigned NUM_SOCKETS = 2,
    localparam int unsigned HT_ENTRIES = HT_DEPTH / NUM_SLICES,
    localparam int unsigned OWN_W = $clog2(DIE_ENTRIES + VB_DEPTH),
    localparam int unsigned VB_W = $clog2(VB_DEPTH),
    // the filter's answer latency and the least distance from a line's answer to its eviction
    localparam int unsigned LATENCY = 3,
    localparam int unsigned EVICT_GAP = 3
) (
    input logic                             clk_i,
    input logic                             die_snp_valid_i,
    input logic [                      2:0] die_snp_line_i,
    input logic                             sf_req_ready_i,
    input logic                             sf_rsp_hit_i,
    input logic                             sf_rsp_present_i,
    input logic                             sf_evict_valid_i,
    input logic [                      2:0] sf_evict_line_i,
    input logic [                 VB_W-1:0] sf_evict_vb_index_i,
    input logic                             sf_evict_held_i,
    input logic                             sf_evict_present_i,
    input logic [HT_ENTRIES-1:0][      2:0] ht_line_i,
    input logic [HT_ENTRIES-1:0]            ht_hold_i,
    input logic [HT_ENTRIES-1:0]            ht_held_i
);

  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) reset_q <= 1'b0;
  assign rst_ni = !reset_q;

  function automatic logic [LINE_ADDR_W-1:0] line_addr(input logic [2:0] line);
    return LINE_ADDR_W'({line, 3'b000});
  endfunction

  // the HN keeps a snoop on its lane until it is taken, with one snoop per line outstanding
  logic       die_snp_ready;
  logic       die_rsp_valid;
  acb_msg_t   die_rsp_msg;
  logic       offered_q = 1'b0;
  logic [2:0] offered_line_q;
  logic [7:0] outstanding_q = '0;

  always_ff @(posedge clk_i) begin
    offered_q      <= die_snp_valid_i && !die_snp_ready;
    offered_line_q <= die_snp_line_i;
    for (int unsigned line = 0; line < 8; line++) begin
      if (die_rsp_valid && (die_rsp_msg.addr == line_addr(3'(line)))) outstanding_q[line] <= 1'b0;
    end
    if (die_snp_valid_i && die_snp_ready) outstanding_q[die_snp_line_i] <= 1'b1;
  end

  always_comb begin
    if (offered_q) assume (die_snp_valid_i && (die_snp_line_i == offered_line_q));
    if (die_snp_valid_i && !offered_q) assume (!outstanding_q[die_snp_line_i]);
    if (reset_q) assume (!die_snp_valid_i);
  end

  // tracker entries keep their lines and holds, and a held entry holds for the fenced peer
  logic [HT_ENTRIES-1:0][            2:0] ht_line_q;
  logic [HT_ENTRIES-1:0]                  ht_hold_q;
  logic [HT_ENTRIES-1:0]                  ht_held_q;
  logic [HT_ENTRIES-1:0][LINE_ADDR_W-1:0] ht_addr;

  always_ff @(posedge clk_i) begin
    ht_line_q <= ht_line_i;
    ht_hold_q <= ht_hold_i;
    ht_held_q <= ht_held_i;
  end

  always_comb begin
    if (!reset_q) begin
      assume (ht_line_i == ht_line_q);
      assume (ht_hold_i == ht_hold_q);
      assume (ht_held_i == ht_held_q);
    end
    assume ((ht_held_i & ~ht_hold_i) == '0);
    for (int unsigned entry = 0; entry < HT_ENTRIES; entry++) begin
      ht_addr[entry] = line_addr(ht_line_i[entry]);
    end
  end

  // filter answers in order, a fixed time after each accepted request
  logic                                sf_req_valid;
  logic [ LINE_ADDR_W-1:0]             sf_req_addr;
  logic [       OWN_W-1:0]             sf_req_index;
  logic [     LATENCY-1:0]             pipe_valid_q = '0;
  logic [     LATENCY-1:0][ OWN_W-1:0] pipe_index_q;
  logic [     LATENCY-1:0][LINE_ADDR_W-1:0] pipe_addr_q;
  logic [EVICT_GAP-2:0]                answered_q = '0;
  logic [EVICT_GAP-2:0][LINE_ADDR_W-1:0] answered_addr_q;
  logic                                evicted_q = 1'b0;
  logic [             7:0]             txn_q = '0;

  always_ff @(posedge clk_i) begin
    pipe_valid_q    <= {pipe_valid_q[LATENCY-2:0], sf_req_valid && sf_req_ready_i && rst_ni};
    pipe_index_q    <= {pipe_index_q[LATENCY-2:0], sf_req_index};
    pipe_addr_q     <= {pipe_addr_q[LATENCY-2:0], sf_req_addr};
    answered_q      <= {answered_q[EVICT_GAP-3:0], pipe_valid_q[LATENCY-1]};
    answered_addr_q <= {answered_addr_q[EVICT_GAP-3:0], pipe_addr_q[LATENCY-1]};
    if (sf_evict_valid_i) evicted_q <= 1'b1;
    if (die_snp_valid_i && die_snp_ready) txn_q <= txn_q + 8'd1;
  end

  // A lookup makes its line the most recently used of its set, so at four ways an allocation
  // evicts it no earlier than the third cycle after its answer. One eviction is enough here.
  always_comb begin
    assume (!(sf_evict_valid_i && (reset_q || evicted_q)));
    assume (!(sf_evict_valid_i && pipe_valid_q[LATENCY-1]
              && (pipe_addr_q[LATENCY-1] == line_addr(sf_evict_line_i))));
    for (int unsigned age = 0; age < EVICT_GAP - 1; age++) begin
      assume (!(sf_evict_valid_i && answered_q[age]
                && (answered_addr_q[age] == line_addr(sf_evict_line_i))));
    end
  end

  acb_sf_rec_t rsp_rec;
  acb_sf_rec_t evict_rec;
  acb_msg_t    snp_msg;

  always_comb begin
    rsp_rec                 = '0;
    rsp_rec.present[0]      = sf_rsp_present_i;
    rsp_rec.bridge_state    = ST_S;
    evict_rec               = '0;
    evict_rec.present[0]    = sf_evict_present_i;
    snp_msg                 = '0;
    snp_msg.opcode          = OP_SNP_SHARED;
    snp_msg.addr            = line_addr(die_snp_line_i);
    snp_msg.txn             = TXN_W'(txn_q);
  end

  // the only peer is fenced and held throughout
  acb_snp #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH   (HT_DEPTH),
      .DIE_ENTRIES(DIE_ENTRIES),
      .HOLD_SNOOPS(4),
      .VB_DEPTH   (VB_DEPTH)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .socket_id_i        ('0),
      .recovery_done_i    (1'b1),
      .fence_i            (1'b1),
      .fence_hold_i       (1'b1),
      .step_i             ('0),
      .steps_i            ('1),
      .expire_valid_o     (),
      .expire_peers_o     (),
      .expire_addr_o      (),
      .expire_txn_o       (),
      .poison_valid_o     (),
      .poison_peer_o      (),
      .poison_addr_o      (),
      .job_valid_i        (1'b0),
      .job_index_i        ('0),
      .job_peers_i        ('0),
      .job_opcode_i       (OP_SNP_SHARED),
      .job_owner_valid_i  (1'b0),
      .job_owner_i        ('0),
      .gather_done_o      (),
      .gather_dirty_o     (),
      .gather_owned_o     (),
      .gather_gone_o      (),
      .gather_poison_o    (),
      .ht_addr_i          (ht_addr),
      .ht_hold_i          (ht_hold_i),
      .ht_held_i          (ht_held_i),
      .ht_release_hold_o  (),
      .ht_hold_set_i      (ht_held_i),
      .ht_hold_keep_o     (),
      .ht_wb_i            ('0),
      .ht_wb_data_i       ('0),
      .ht_peer_i          ('0),
      .ht_pin_o           (),
      .ht_snoop_held_o    (),
      .ht_writeback_i     ('0),
      .ht_rmw_i           ('0),
      .ht_alloc_valid_i   (1'b0),
      .ht_alloc_index_i   ('0),
      .ht_alloc_addr_i    ('0),
      .ht_free_valid_i    (1'b0),
      .ht_free_index_i    ('0),
      .link_snp_valid_o   (),
      .link_snp_msg_o     (),
      .link_snp_ready_i   ('1),
      .link_rsp_valid_i   ('0),
      .link_rsp_msg_i     ('0),
      .link_idle_o        (),
      .data_wait_o        (),
      .written_valid_i    ('0),
      .written_line_i     ('0),
      .die_snp_valid_i    (die_snp_valid_i),
      .die_snp_msg_i      (snp_msg),
      .die_snp_ready_o    (die_snp_ready),
      .die_rsp_valid_i    ('0),
      .die_rsp_msg_i      ('0),
      .die_req_valid_o    (),
      .die_req_msg_o      (),
      .die_req_ready_i    (1'b1),
      .die_rsp_valid_o    (die_rsp_valid),
      .die_rsp_msg_o      (die_rsp_msg),
      .die_rsp_ready_i    (1'b1),
      .lb_read_valid_o    (),
      .lb_read_ready_i    (1'b1),
      .lb_read_line_o     (),
      .lb_read_agent_o    (),
      .lb_read_txn_o      (),
      .lb_read_poison_o   (),
      .sf_req_valid_o     (sf_req_valid),
      .sf_req_ready_i     (sf_req_ready_i),
      .sf_req_op_o        (),
      .sf_req_addr_o      (sf_req_addr),
      .sf_req_rec_o       (),
      .sf_req_index_o     (sf_req_index),
      .sf_rsp_valid_i     (pipe_valid_q[LATENCY-1]),
      .sf_rsp_index_i     (pipe_index_q[LATENCY-1]),
      .sf_rsp_hit_i       (sf_rsp_hit_i),
      .sf_rsp_retry_i     (1'b0),
      .sf_rsp_rec_i       (rsp_rec),
      .sf_evict_valid_i   (sf_evict_valid_i),
      .sf_evict_addr_i    (line_addr(sf_evict_line_i)),
      .sf_evict_rec_i     (evict_rec),
      .sf_evict_vb_index_i(sf_evict_vb_index_i),
      .sf_evict_held_i    (sf_evict_held_i),
      .seq_lookup_valid_o (),
      .seq_lookup_id_o    (),
      .seq_lookup_addr_o  (),
      .seq_result_valid_i (1'b0),
      .seq_result_id_i    ('0),
      .seq_result_owner_i (1'b0),
      .seq_wake_valid_i   (1'b0),
      .seq_wake_id_i      ('0),
      .seq_release_valid_o(),
      .seq_release_id_o   (),
      .seq_round_started_o()
  );

  // a snoop set aside in the cycle in which an eviction of its line drops a peer it waits for
  logic push_meets_eviction;

  assign push_meets_eviction = u_dut.u_hold.push_valid_i && u_dut.u_hold.new_evict_valid_i
                               && (u_dut.u_hold.new_evict_addr_i == u_dut.u_hold.push_addr_i)
                               && ((u_dut.u_hold.push_wait_peers_i
                                    & ~u_dut.u_hold.new_evict_set_i) != '0);

  always_ff @(posedge clk_i) begin
    if (rst_ni) cover (push_meets_eviction);
  end

endmodule
