module tb_top
  import acb_pkg::*;
#(
  parameter int unsigned NUM_SOCKETS = 4,
  parameter int unsigned HT_DEPTH = 64,
  parameter int unsigned RT_DEPTH = 64,
  parameter int unsigned SF_ENTRIES = 4096,
  parameter int unsigned SF_WAYS = 4
);
  localparam int unsigned NP = NUM_SOCKETS - 1;
  localparam int unsigned NUM_LINKS = NUM_SOCKETS * NP;

  logic clk;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  acb_die_if die_if[NUM_SOCKETS] (clk);
  acb_link_if link_if[NUM_LINKS] (clk);

  virtual acb_die_if die_vif[];
  virtual acb_link_if link_vif[];

  initial begin
    die_vif = new[NUM_SOCKETS];
    link_vif = new[NUM_LINKS];
  end

  for (genvar k = 0; k < NUM_LINKS; k++) begin : g_link
    initial begin
      #0;
      link_vif[k] = link_if[k];
    end
  end

  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_socket
    logic [NP-1:0] link_tx_valid;
    acb_flit_t [NP-1:0] link_tx_flit;
    logic [NP-1:0] link_tx_ready;
    logic [NP-1:0] link_rx_valid;
    acb_flit_t [NP-1:0] link_rx_flit;
    logic [NP-1:0] link_up;

    initial begin
      #0;
      die_vif[s] = die_if[s];
    end

    // link p of socket s drives link model s*NP+p, and receives from its peer's link back to s
    for (genvar p = 0; p < NP; p++) begin : g_port
      localparam int unsigned PEER = (s + 1 + p) % NUM_SOCKETS;
      localparam int unsigned BACK = (s + NUM_SOCKETS - PEER - 1) % NUM_SOCKETS;

      assign link_if[s*NP+p].tx_valid = link_tx_valid[p];
      assign link_if[s*NP+p].tx_flit = link_tx_flit[p];
      assign link_tx_ready[p] = link_if[s*NP+p].tx_ready;
      assign link_up[p] = link_if[s*NP+p].up;
      assign link_rx_valid[p] = link_if[PEER*NP+BACK].rx_valid;
      assign link_rx_flit[p] = link_if[PEER*NP+BACK].rx_flit;
    end

    acb_top #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_DEPTH(HT_DEPTH),
      .RT_DEPTH(RT_DEPTH),
      .SF_ENTRIES(SF_ENTRIES),
      .SF_WAYS(SF_WAYS)
    ) u_bridge (
      .clk_i(clk),
      .rst_ni(die_if[s].rst_n),
      .socket_id_i(SOCKET_W'(s)),
      .die_req_valid_i(die_if[s].tx_valid[0][NP-1:0]),
      .die_req_msg_i(die_if[s].tx_msg[0][NP-1:0]),
      .die_req_credit_o(die_if[s].tx_credit[0][NP-1:0]),
      .die_snp_valid_i(die_if[s].tx_valid[1][NP-1:0]),
      .die_snp_msg_i(die_if[s].tx_msg[1][NP-1:0]),
      .die_snp_credit_o(die_if[s].tx_credit[1][NP-1:0]),
      .die_rsp_valid_i(die_if[s].tx_rsp_valid[NP-1:0]),
      .die_rsp_msg_i(die_if[s].tx_rsp_msg[NP-1:0]),
      .die_rsp_credit_o(die_if[s].tx_rsp_credit[NP-1:0]),
      .die_dat_valid_i(die_if[s].tx_dat_valid[NP-1:0]),
      .die_dat_beat_i(die_if[s].tx_dat_beat[NP-1:0]),
      .die_dat_credit_o(die_if[s].tx_dat_credit[NP-1:0]),
      .die_req_valid_o(die_if[s].rx_valid[0][NP-1:0]),
      .die_req_msg_o(die_if[s].rx_msg[0][NP-1:0]),
      .die_req_credit_i(die_if[s].rx_credit[0][NP-1:0]),
      .die_snp_valid_o(die_if[s].rx_valid[1][NP-1:0]),
      .die_snp_msg_o(die_if[s].rx_msg[1][NP-1:0]),
      .die_snp_credit_i(die_if[s].rx_credit[1][NP-1:0]),
      .die_rsp_valid_o(die_if[s].rx_rsp_valid[NP-1:0]),
      .die_rsp_msg_o(die_if[s].rx_rsp_msg[NP-1:0]),
      .die_rsp_credit_i(die_if[s].rx_rsp_credit[NP-1:0]),
      .die_dat_valid_o(die_if[s].rx_dat_valid[NP-1:0]),
      .die_dat_beat_o(die_if[s].rx_dat_beat[NP-1:0]),
      .die_dat_credit_i(die_if[s].rx_dat_credit[NP-1:0]),
      .link_tx_valid_o(link_tx_valid),
      .link_tx_flit_o(link_tx_flit),
      .link_tx_ready_i(link_tx_ready),
      .link_rx_valid_i(link_rx_valid),
      .link_rx_flit_i(link_rx_flit),
      .link_up_i(link_up),
      .psel_i(die_if[s].psel),
      .penable_i(die_if[s].penable),
      .pwrite_i(die_if[s].pwrite),
      .paddr_i(die_if[s].paddr),
      .pwdata_i(die_if[s].pwdata),
      .pstrb_i(die_if[s].pstrb),
      .pprot_i(die_if[s].pprot),
      .prdata_o(die_if[s].prdata),
      .pready_o(die_if[s].pready),
      .pslverr_o(die_if[s].pslverr),
      .irq_o(die_if[s].irq),
      .rst_status_o(die_if[s].rst_status)
    );
  end

  initial begin
    acb_test_pkg::acb_test test;
    acb_env_pkg::acb_cfg cfg;
    string name;
    int seed;

    if (!$value$plusargs("TEST=%s", name)) name = "random_mixed";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    cfg = new();
    cfg.num_sockets = NUM_SOCKETS;
    cfg.ht_depth = HT_DEPTH;
    cfg.rt_depth = RT_DEPTH;
    cfg.sf_entries = SF_ENTRIES;
    cfg.sf_ways = SF_WAYS;
    #0;
    #0;
    test = new(name, cfg);
    for (int s = 0; s < NUM_SOCKETS; s++) test.attach_die(s, die_vif[s]);
    for (int k = 0; k < NUM_LINKS; k++) test.attach_link(k, link_vif[k]);
    test.run();
    $finish;
  end
endmodule
