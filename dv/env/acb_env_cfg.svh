class acb_cfg;
  // build
  int num_sockets = 4;
  int ht_depth = 384;
  int rt_depth = 384;
  int sf_entries = 262144;
  int sf_ways = 16;

  // caching domain
  int num_agents = 8;
  int agent_outstanding = 4;
  int ops_per_agent = 200;
  int cache_lines = 32;
  int silent_drop_pct = 50;
  int issue_gap_max = 4;
  int ack_delay_max = 2;
  int snoop_delay_max = 2;
  int rd_unique_upgrade_pct = 25;

  // operation mix in percent, the rest are loads
  int store_pct = 35;
  int evict_pct = 10;
  int dev_read_pct = 5;
  int dev_write_pct = 5;

  // home node
  int hn_latency = 0;
  int hn_delay_max = 4;
  int hn_exclusive_pct = 50;
  int hn_snp_inv_pct = 20;

  // die port flow control
  int die_credits = 8;
  int die_tx_stall_pct = 0;
  int die_rx_stall_pct = 0;
  int die_rsp_pack_pct = 50;
  bit hold_rx_req = 0;

  // link
  int link_latency = 40;
  int link_stall_pct = 0;
  int link_stall_run = 1;
  int link_reorder = 0;
  int link_credit_hold = 0;

  // checks
  int watchdog = 20000;
  int max_errors = 20;

  function void from_plusargs();
    void'($value$plusargs("AGENTS=%d", num_agents));
    void'($value$plusargs("OUTSTANDING=%d", agent_outstanding));
    void'($value$plusargs("OPS=%d", ops_per_agent));
    void'($value$plusargs("CACHE_LINES=%d", cache_lines));
    void'($value$plusargs("LINK_LATENCY=%d", link_latency));
    void'($value$plusargs("HN_LATENCY=%d", hn_latency));
    void'($value$plusargs("LINK_STALL=%d", link_stall_pct));
    void'($value$plusargs("LINK_STALL_RUN=%d", link_stall_run));
    void'($value$plusargs("LINK_REORDER=%d", link_reorder));
    void'($value$plusargs("LINK_CREDIT_HOLD=%d", link_credit_hold));
    void'($value$plusargs("DIE_TX_STALL=%d", die_tx_stall_pct));
    void'($value$plusargs("DIE_RX_STALL=%d", die_rx_stall_pct));
    void'($value$plusargs("DIE_CREDITS=%d", die_credits));
    void'($value$plusargs("ACK_DELAY=%d", ack_delay_max));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
  endfunction

  // stall knobs are read again after a test has set its own defaults
  function void stalls_from_plusargs();
    void'($value$plusargs("LINK_STALL=%d", link_stall_pct));
    void'($value$plusargs("DIE_TX_STALL=%d", die_tx_stall_pct));
    void'($value$plusargs("DIE_RX_STALL=%d", die_rx_stall_pct));
  endfunction
endclass
