class acb_env;
  acb_cfg cfg;
  acb_scoreboard sb;
  acb_route_model route;
`ifdef ACB_COVERAGE
  acb_coverage cov;
`endif
  acb_die die[];
  acb_apb_master apb[];
  acb_link_model links[];
  virtual acb_die_if die_vif[];
  virtual acb_link_if link_vif[];
  string test_name;

  function new(acb_cfg cfg);
    this.cfg = cfg;
    die_vif = new[cfg.num_sockets];
    link_vif = new[cfg.num_sockets * (cfg.num_sockets - 1)];
  endfunction

  function void attach_die(int socket, virtual acb_die_if vif);
    die_vif[socket] = vif;
  endfunction

  function void attach_link(int index, virtual acb_link_if vif);
    link_vif[index] = vif;
  endfunction

  function void build();
    int np;
    np = cfg.num_sockets - 1;
    route = new(cfg.num_sockets);
    sb = new(cfg, route);
`ifdef ACB_COVERAGE
    cov = new(cfg, route);
    cov.die_vif = die_vif;
`endif
    die = new[cfg.num_sockets];
    apb = new[cfg.num_sockets];
    links = new[cfg.num_sockets * np];
    for (int s = 0; s < cfg.num_sockets; s++) begin
      die[s] = new(s, die_vif[s], cfg, sb, route);
      apb[s] = new(die_vif[s], s);
`ifdef ACB_COVERAGE
      die[s].port.cov = cov;
      apb[s].cov = cov;
`endif
      apb[s].idle();
      die_vif[s].rst_n = 1'b0;
    end

    // link k leaves socket k / np on its port k % np
    for (int k = 0; k < cfg.num_sockets * np; k++) begin
      int src;
      int dst;
      src = k / np;
      dst = (src + 1 + k % np) % cfg.num_sockets;
      links[k] = new(link_vif[k], die_vif[src], die_vif[dst], cfg, sb, src, dst);
`ifdef ACB_COVERAGE
      links[k].cov = cov;
`endif
    end
    for (int k = 0; k < cfg.num_sockets * np; k++) begin
      int src;
      int dst;
      src = links[k].src;
      dst = links[k].dst;
      links[k].reverse = links[dst * np + (src - dst - 1 + cfg.num_sockets) % cfg.num_sockets];
    end
  endfunction

  task automatic start();
    foreach (die[s]) begin
      fork
        automatic int n = s;
        die[n].port.run();
      join_none
    end
    foreach (links[k]) begin
      fork
        automatic int n = k;
        links[n].run();
      join_none
    end
    fork
      watchdog();
    join_none
  endtask

  task automatic watchdog();
    longint last;
    longint cycle;
    int quiet;
    int heartbeat;
    if (!$value$plusargs("HEARTBEAT=%d", heartbeat)) heartbeat = 0;
    last = sb.progress;
    forever begin
      @(posedge die_vif[0].clk);
      cycle++;
      if (heartbeat != 0 && cycle % heartbeat == 0) begin
        $display("[env] cycle %0d progress %0d", cycle, sb.progress);
        $fflush();
      end
      if (sb.progress != last) begin
        last = sb.progress;
        quiet = 0;
      end else begin
        quiet++;
        if (quiet >= cfg.watchdog) begin
          report_stuck();
          $fatal(1, "[env] %s: no progress for %0d cycles", test_name, cfg.watchdog);
        end
      end
    end
  endtask

  function void report_stuck();
    foreach (die[s]) begin
      $display("[env] s%0d: open die ids %0d, HN jobs %0d, CD operations %0d, port queues req %0d snp %0d rsp %0d dat %0d",
               s, die[s].slots.size(), die[s].hn.lines.size(), die[s].cd.active_ops, die[s].port.tx_queue[CH_REQ].size(),
               die[s].port.tx_queue[CH_SNP].size(), die[s].port.tx_queue[CH_RSP].size(), die[s].port.tx_beats.size());
    end
    $display("[env] link requests open %0d, grants not acknowledged %0d, snoops open %0d, retries %0d",
             sb.link_reqs.size(), sb.link_acks.size(), sb.link_snoops.size(), sb.retries);
    foreach (die[s]) begin
      int waiting;
      int unused;
      waiting = 0;
      unused = 0;
      foreach (die[s].cd.retry_wait[key]) waiting += die[s].cd.retry_wait[key].size();
      foreach (die[s].cd.pending_grants[key]) unused += die[s].cd.pending_grants[key];
      $display("[env] s%0d: %0d retried requests wait for CREDIT_GRANT, %0d grants unmatched", s, waiting, unused);
    end
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge die_vif[0].clk);
  endtask

  // reset every socket together and wait for the sweeps to end
  task automatic reset_all(int cycles = 10);
    @(negedge die_vif[0].clk);
    foreach (die_vif[s]) die_vif[s].rst_n = 1'b0;
    wait_cycles(cycles);
    @(negedge die_vif[0].clk);
    foreach (die_vif[s]) die_vif[s].rst_n = 1'b1;
  endtask

  // a reset of the whole system in mid-traffic: the bridges, and with them what the
  // caches and home nodes knew, start over from memory
  task automatic system_reset(int cycles = 20);
    bit busy;
    foreach (die[s]) die[s].cd.running = 0;
    @(negedge die_vif[0].clk);
    foreach (die_vif[s]) die_vif[s].rst_n = 1'b0;
    for (int n = 0; n < cfg.watchdog; n++) begin
      @(posedge die_vif[0].clk);
      busy = 0;
      foreach (die[s]) busy |= !die[s].cd.idle() || !die[s].hn.idle();
      if (!busy) break;
    end
    if (busy) begin
      report_stuck();
      $fatal(1, "[env] operations did not end in reset");
    end
    foreach (die[s]) begin
      die[s].cd.clear_cache();
      die[s].hn.bridge_state.delete();
    end
    sb.reset_links();
    foreach (sb.latest[la]) begin
      int home;
      home = route.home(la);
      if (home >= 0) sb.latest[la] = die[home].hn.memory(la);
    end
    foreach (sb.dev_versions[la]) begin
      int home;
      home = route.home(la);
      if (home >= 0) sb.dev_rebase(la, die[home].hn.device(la));
    end
    wait_cycles(cycles);
    @(negedge die_vif[0].clk);
    foreach (die_vif[s]) die_vif[s].rst_n = 1'b1;
  endtask

  task automatic wait_ready();
    bit all;
    do begin
      @(posedge die_vif[0].clk);
      sb.kick();
      all = 1;
      foreach (die[s]) all &= die[s].port.ready;
      foreach (links[k]) all &= links[k].up;
    end while (!all);
  endtask

  task automatic apb_write(int s, int addr, logic [31:0] data);
    bit err;
    apb[s].write(addr[APB_ADDR_W-1:0], data, err);
    if (err) sb.fail($sformatf("s%0d: APB write of %h to %h refused", s, data, addr));
  endtask

  task automatic apb_read(int s, int addr, output logic [31:0] data);
    bit err;
    apb[s].read(addr[APB_ADDR_W-1:0], data, err);
    if (err) sb.fail($sformatf("s%0d: APB read of %h refused", s, addr));
  endtask

  // the same routing table in every socket, and recovery done so that a snoop
  // finding no record is not answered with poison
  task automatic configure();
    logic [31:0] data;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      apb_read(s, 'h000, data);
      if (data != 32'h0ACB_0001) sb.fail($sformatf("s%0d: ID %h", s, data));
      apb_read(s, 'h004, data);
      if (data[2:0] != cfg.num_sockets || data[5:4] != s || data[13:8] != cfg.ht_depth / 32 ||
          data[21:16] != cfg.rt_depth / 32 || data[28:24] != $clog2(cfg.sf_entries) ||
          data[31:29] != $clog2(cfg.sf_ways) - 2) begin
        sb.fail($sformatf("s%0d: CONFIG %h", s, data));
      end
      apb_write(s, 'h00C, 1);
      for (int i = 0; i < ROUTE_RANGES; i++) begin
        if (!route.range_valid[i]) continue;
        apb_write(s, 'h100 + 16 * i, route.range_base[i][31:0]);
        apb_write(s, 'h104 + 16 * i, route.range_limit[i][31:0]);
        apb_write(s, 'h108 + 16 * i, {22'd0, 2'(route.range_limit[i] >> 32), 6'd0, 2'(route.range_base[i] >> 32)});
        apb_write(s, 'h10C + 16 * i, {26'd0, 2'(route.range_home[i]), 2'd0, route.range_device[i], 1'b1});
      end
    end
  endtask

  // fence software of one socket
  longint fence_seen[SOCKETS_MAX][PEERS_MAX];
  logic [31:0] fence_bits[SOCKETS_MAX];

  task automatic fence_software(int s);
    logic [31:0] fence;
    logic [31:0] status;
    longint cycle;
    fence_bits[s] = '0;
    forever begin
      @(posedge die_vif[s].clk);
      cycle++;
      if (die_vif[s].irq !== 1'b1 || !die[s].port.ready) continue;
      apb_read(s, 'h030, status);
      apb_read(s, 'h038, fence);
      if (status != 0) apb_write(s, 'h030, status);
      for (int p = 0; p < cfg.num_sockets - 1; p++) begin
        if (fence[p] && !fence_bits[s][p]) begin
          fence_seen[s][p] = die[s].port.cycle;
          die[s].cd.drop_homed((s + 1 + p) % cfg.num_sockets);
        end
      end
      fence_bits[s] |= fence;
    end
  endtask

  // lines socket s may hold toward home h, every home for h < 0
  function void mark_held(int s, int h, bit isolated = 0);
    bit moving[longint];
`ifdef VERILATOR
    bit owned[longint];
`endif
    foreach (die[s].cd.busy[la]) moving[la] = 1;
    foreach (die[s].cd.wb_value[la]) moving[la] = 1;
    foreach (die[s].cd.wb_open[la]) moving[la] = 1;

    // a snoop answer still in flight may be lost with its data
    foreach (die[s].cd.snooped_at[la]) if (die[s].port.cycle - die[s].cd.snooped_at[la] < 1000) moving[la] = 1;

    foreach (moving[la]) if (h < 0 || route.home(la) == h) sb.mark_lost(la);
`ifdef VERILATOR
    // a copy of the socket's row for Verilator
    owned = sb.owner_grant[s];
    foreach (owned[la]) begin
      if ((h < 0 || route.home(la) == h) && route.home(la) != s && !moving.exists(la)) sb.mark_lost(la);
    end
`else
    foreach (sb.owner_grant[owner, la]) begin
      if (owner == s && (h < 0 || route.home(la) == h) && route.home(la) != s && !moving.exists(la)) sb.mark_lost(la);
    end
`endif
    foreach (die[s].cd.state[la]) begin
      acb_state_e st;
      st = die[s].cd.state[la];
      if (!(h < 0 || route.home(la) == h) || moving.exists(la)) continue;
      if (st == ST_S || route.home(la) == s) sb.mark_suspect(la);
      else if (isolated && st inside {ST_E, ST_M} && sb.owner_grant[s].exists(la)) sb.mark_poisoned(la);
      else sb.mark_lost(la);
    end
  endfunction

  function int link_index(int src, int dst);
    int np;
    np = cfg.num_sockets - 1;
    return src * np + (dst - src - 1 + cfg.num_sockets) % cfg.num_sockets;
  endfunction

  // socket p silent or cut off
  function void silence(int p, bit link_down);
    for (int s = 0; s < cfg.num_sockets; s++) begin
      if (s == p) continue;
      mark_held(s, p);
      if (link_down) begin
        links[link_index(p, s)].forced_down = 1;
        links[link_index(s, p)].forced_down = 1;
      end else begin
        links[link_index(p, s)].silent = 1;
      end
    end
    mark_held(p, -1, 1);
    sb.isolate(p);
  endfunction

  // one failed link
  function void cut_link(int a, int b);
    mark_held(a, b);
    mark_held(b, a);
    links[link_index(a, b)].forced_down = 1;
    links[link_index(b, a)].forced_down = 1;
    sb.cut_pair(a, b);
  endfunction

  // device ranges: 16 pages per home socket
  function void add_device_ranges(int lines_per_socket);
    for (int s = 0; s < cfg.num_sockets; s++) begin
      longint base;
      base = 64'h0300_0000 + 64'h100 * s;
      route.set_range(s, base, base + 15, s, 1);
      for (int n = 0; n < lines_per_socket; n++) begin
        longint la;
        la = (base << 6) + longint'(n * 37 % 1024);
        for (int t = 0; t < cfg.num_sockets; t++) die[t].cd.device_lines.push_back(la);
        die[(s + 1 + n) % cfg.num_sockets].cd.device_write_lines.push_back(la);
      end
    end
  endfunction

  // a line homed at a socket, with a chosen slice
  function longint line_at(int home, int slice, int index);
    longint la;
    int low;
    low = home;
    while (route.intlv[low] != home) low++;
    la = (longint'(index) << 13) | (longint'($urandom % 16) << 4) | longint'(low);
    la ^= longint'(slice_of(la[LINE_ADDR_W-1:0]) ^ SLICE_W'(slice)) << 11;
    return la;
  endfunction

  function void random_lines(int count);
    longint pool[$];
    for (int n = 0; n < count; n++) begin
      pool.push_back(line_at(n % cfg.num_sockets, (n / cfg.num_sockets) % NUM_SLICES, rand_range(1, 4 * count)));
    end
    foreach (die[s]) die[s].cd.lines = pool;
  endfunction

  task automatic traffic(int ops);
    foreach (die[s]) begin
      fork
        automatic int n = s;
        die[n].cd.traffic(ops);
      join_none
    end
    #1;
    foreach (die[s]) begin
      while (die[s].cd.agents_live != 0) @(posedge die_vif[0].clk);
    end
  endtask

  task automatic drain(int limit = 100000);
    int quiet;
    quiet = 0;
    for (int n = 0; n < limit && quiet < 200; n++) begin
      bit all;
      @(posedge die_vif[0].clk);
      all = 1;
      foreach (die[s]) all &= die[s].idle();
      foreach (links[k]) all &= links[k].empty();
      quiet = all ? quiet + 1 : 0;
    end
    if (quiet < 200) begin
      report_stuck();
      sb.fail("drain did not reach an idle system");
    end
  endtask

`ifdef ACB_COVERAGE
  // the error log of every ready socket, read once more for the cover points
  task automatic read_logs();
    logic [31:0] data;
    foreach (die[s]) begin
      if (!die[s].port.ready) continue;
      apb_read(s, 'h040, data);
      apb_read(s, 'h04C, data);
    end
  endtask
`endif

  function void link_report();
    longint passed;
    longint requests;
    longint empty;
    passed = 0;
    requests = 0;
    empty = 0;
    foreach (links[k]) begin
      passed += links[k].passed_older;
      requests += links[k].requests_passed_responses;
      empty += links[k].credit_empty_cycles;
    end
    $display("[env] links: %0d messages passed an older one of another VC, %0d of them requests passing a response",
             passed, requests);
    $display("[env] links: %0d link cycles with a sender out of credits on some VC", empty);
    if (cfg.link_reorder > 0 && passed == 0) sb.fail("links reordered no message");
  endfunction

  function void finish();
    foreach (die[s]) begin
      foreach (die[s].cd.pending_grants[key]) begin
        if (die[s].cd.pending_grants[key] != 0) sb.fail($sformatf("s%0d: CREDIT_GRANT never used", s));
      end
      foreach (die[s].cd.retry_wait[key]) begin
        if (die[s].cd.retry_wait[key].size() != 0) sb.fail($sformatf("s%0d: retried request never granted", s));
      end
    end
    if (cfg.link_reorder > 0 || cfg.link_credit_hold > 0) link_report();
    sb.final_check(test_name);
    if (sb.errors != 0) $fatal(1, "[env] %s failed with %0d errors", test_name, sb.errors);
    $display("PASS %s", test_name);
  endfunction
endclass
