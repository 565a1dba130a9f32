    task automatic spec_test();
      fork
        port_monitor();
      join_none
      case (name)
        "registers": registers();
        "reg_events": reg_events();
        "flood": flood();
        "four_rounds", "dr13": four_rounds();
        "round_after_ack": round_after_ack();
        "peer_order_slices": peer_order_slices();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

    // port event counts per socket and peer index
    longint now;
    int requests_in[SOCKETS_MAX][PEERS_MAX];
    int snoops_out[SOCKETS_MAX][PEERS_MAX];
    int evictions_out[SOCKETS_MAX][PEERS_MAX];
    int back_invalidations_out[SOCKETS_MAX][PEERS_MAX];
    int retries_out[SOCKETS_MAX][PEERS_MAX];

    function int peer_index(int own, int socket);
      return (socket - own - 1 + n) % n;
    endfunction

    function void clear_port_counts();
      for (int s = 0; s < SOCKETS_MAX; s++) begin
        for (int p = 0; p < PEERS_MAX; p++) begin
          requests_in[s][p] = 0;
          snoops_out[s][p] = 0;
          evictions_out[s][p] = 0;
          back_invalidations_out[s][p] = 0;
          retries_out[s][p] = 0;
        end
      end
    endfunction

    task automatic port_monitor();
      forever begin
        @(posedge die_vif[0].clk);
        now++;
        foreach (link_vif[k]) begin
          int src;
          int dst;
          src = k / (n - 1);
          dst = (src + 1 + k % (n - 1)) % n;
          if (link_vif[k].up === 1'b1 && link_vif[k].tx_ready === 1'b1 && link_vif[k].tx_valid === 1'b1) begin
            flit_messages(src, dst, link_vif[k].tx_flit, 0);
          end
          if (link_vif[k].up === 1'b1 && link_vif[k].rx_valid === 1'b1) flit_messages(src, dst, link_vif[k].rx_flit, 1);
        end
        for (int s = 0; s < n; s++) begin
          if (die_vif[s].rst_status !== 1'b0) continue;
          for (int l = 0; l < n - 1; l++) begin
            for (int ch = 0; ch < 2; ch++) begin
              if (die_vif[s].tx_valid[ch][l] === 1'b1) die_message(s, 0, ch, die_vif[s].tx_msg[ch][l]);
              if (die_vif[s].rx_valid[ch][l] === 1'b1) die_message(s, 1, ch, die_vif[s].rx_msg[ch][l]);
            end
            for (int k = 0; k < DIE_RSP_SLOTS; k++) begin
              if (die_vif[s].tx_rsp_valid[l][k] === 1'b1) die_message(s, 0, CH_RSP, die_vif[s].tx_rsp_msg[l][k]);
              if (die_vif[s].rx_rsp_valid[l][k] === 1'b1) die_message(s, 1, CH_RSP, die_vif[s].rx_rsp_msg[l][k]);
            end
          end
        end
      end
    endtask

    function void flit_messages(int src, int dst, acb_flit_t flit, bit arrived);
      for (int i = 0; i < HDR_SLOTS; i++) begin
        if (flit.hdr.hdr_valid[i]) link_message(src, dst, flit.hdr.hdr_msg[i], arrived);
      end
      if (flit.hdr.kind == FLIT_MSG) begin
        for (int i = 0; i < BODY_SLOTS; i++) begin
          if (flit.hdr.body_valid[i]) link_message(src, dst, flit.body[MSG_W*i +: MSG_W], arrived);
        end
      end else if (flit.hdr.grant.valid) begin
        link_message(src, dst, env.sb.beat_grant_msg(src, dst, flit.hdr.tag, flit.hdr.grant), arrived);
      end
    endfunction

    function void link_message(int src, int dst, acb_msg_t m, bit arrived);
      acb_txn_t txn;
      int p;
      txn = acb_txn_t'(m.txn);
      if (arrived) begin
        if (name inside {"four_rounds", "dr13", "round_after_ack"}) rounds_arrival(src, dst, m);
        if (name == "flood" && dst == flood_home && m.opcode == OP_RD_SHARED) flood_home_arrival(longint'(m.addr));
        return;
      end
      p = peer_index(src, dst);
      if (vc_of(m.opcode) == VC_REQ) requests_in[dst][peer_index(dst, src)]++;
      if (is_snoop(m.opcode)) begin
        snoops_out[src][p]++;
        if (m.opcode == OP_SNP_INV) evictions_out[src][p]++;
        if (name == "flood" && m.opcode == OP_SNP_INV && src == flood_home) flood_eviction_start(longint'(m.addr));
        if (m.opcode == OP_SNP_UNIQUE && txn.unit == UNIT_SNP && int'(txn.index) >= cfg.ht_depth / NUM_SLICES) begin
          back_invalidations_out[src][p]++;
        end
      end
      if (name inside {"four_rounds", "dr13", "round_after_ack"}) rounds_link(src, dst, m);
      if (name == "peer_order_slices") slice_order_link(src, dst, m);
    endfunction

    function void die_message(int s, bit outbound, int ch, acb_msg_t m);
      if (outbound && m.opcode == OP_RETRY) retries_out[s][peer_index(s, int'(m.dst_socket))]++;
      if (!outbound && ch == CH_REQ) last_error_txn[s] = int'(m.txn);
      if (name == "flood") flood_die(s, outbound, ch, m);
      if (name inside {"four_rounds", "dr13", "round_after_ack"}) rounds_die(s, outbound, m);
    endfunction

    // register map
    localparam int REG_ID = 'h000;
    localparam int REG_CONFIG = 'h004;
    localparam int REG_STATUS = 'h008;
    localparam int REG_CTRL = 'h00C;
    localparam int REG_ROUTE_SHIFT = 'h010;
    localparam int REG_ROUTE_INTLV = 'h014;
    localparam int REG_TIMEOUT_SNOOP = 'h020;
    localparam int REG_TIMEOUT_HN = 'h024;
    localparam int REG_TIMEOUT_HOME = 'h028;
    localparam int REG_TIMEOUT_MARGIN = 'h02C;
    localparam int REG_IRQ_STATUS = 'h030;
    localparam int REG_IRQ_ENABLE = 'h034;
    localparam int REG_ERROR_INFO = 'h040;
    localparam int REG_ERROR_ADDR_LO = 'h044;
    localparam int REG_ERROR_ADDR_HI = 'h048;
    localparam int REG_ERROR_TXN = 'h04C;
    localparam int REG_ERROR_COUNT = 'h050;
    localparam int REG_RANGE = 'h100;
    localparam int REG_HT_QUOTA = 'h200;
    localparam int REG_RT_QUOTA = 'h204;
    localparam int REG_WEIGHT = 'h240;
    localparam int REG_FLITS = 'h300;
    localparam int REG_DATA_FLITS = 'h304;
    localparam int REG_ROUTE_ERRS = 'h330;
    localparam int REG_REQUESTS = 'h400;
    localparam int REG_RETRIES = 'h410;
    localparam int REG_SNOOPS = 'h420;
    localparam int REG_EVICTIONS = 'h430;
    localparam int REG_BACK_INVALIDATIONS = 'h440;
    localparam int REG_TIMEOUTS = 'h450;
    localparam int REG_FENCES = 'h460;
    localparam int REG_POISONED = 'h470;

    localparam int ERROR_ROUTE = 1;
    localparam int ERROR_REFUSED = 3;

    // APB4 access with one wait state
    task automatic apb_access(int s, bit write, int addr, logic [31:0] wdata, logic [3:0] strobe,
                              output logic [31:0] rdata, output bit err, input logic [2:0] prot = 3'b000);
      virtual acb_die_if vif;
      int waits;
      vif = die_vif[s];
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = APB_ADDR_W'(addr);
      vif.pwdata = write ? wdata : '0;
      vif.pstrb = write ? strobe : '0;
      vif.pprot = prot;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        if (vif.pready !== 1'b0) env.sb.fail($sformatf("s%0d: pready unknown at %h", s, addr));
        waits++;
      end
      rdata = vif.prdata;
      err = vif.pslverr;
      if (err !== 1'b0 && err !== 1'b1) env.sb.fail($sformatf("s%0d: pslverr unknown at %h", s, addr));
      @(negedge vif.clk);
      env.apb[s].idle();
      if (waits != 1) env.sb.fail($sformatf("s%0d: %s of %h took %0d wait states", s, write ? "write" : "read",
                                            addr, waits));
    endtask

    task automatic reg_read(int s, int addr, output logic [31:0] data);
      bit err;
      apb_access(s, 0, addr, '0, '0, data, err);
      if (err) env.sb.fail($sformatf("s%0d: read of %h refused", s, addr));
    endtask

    task automatic reg_expect(int s, int addr, logic [31:0] want, string what);
      logic [31:0] data;
      reg_read(s, addr, data);
      if (data !== want) env.sb.fail($sformatf("s%0d %s (%h): read %h, expected %h", s, what, addr, data, want));
    endtask

    task automatic reg_write(int s, int addr, logic [31:0] data, bit refused, logic [3:0] strobe = 4'hF,
                             logic [2:0] prot = 3'b000);
      logic [31:0] unused;
      bit err;
      apb_access(s, 1, addr, data, strobe, unused, err, prot);
      if (err != refused) begin
        env.sb.fail($sformatf("s%0d: write of %h to %h with strobes %b %s", s, data, addr, strobe,
                              err ? "refused" : "taken, expected pslverr"));
      end
    endtask

    function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
      logic [31:0] result;
      result = old;
      for (int b = 0; b < 4; b++) if (strobe[b]) result[8*b +: 8] = data[8*b +: 8];
      return result;
    endfunction

    function logic [31:0] config_value(int s);
      logic [31:0] value;
      value = '0;
      value[2:0] = 3'(n);
      value[5:4] = 2'(s);
      value[13:8] = 6'(cfg.ht_depth / 32);
      value[21:16] = 6'(cfg.rt_depth / 32);
      value[28:24] = 5'($clog2(cfg.sf_entries));
      value[31:29] = 3'($clog2(cfg.sf_ways) - 2);
      return value;
    endfunction

    function logic [31:0] intlv_reset();
      logic [31:0] value;
      value = '0;
      for (int i = 0; i < ROUTE_INTLV; i++) value[2*i +: 2] = 2'(i % n);
      return value;
    endfunction

    function logic [31:0] quota_value(int floor, int cap);
      return {7'd0, 9'(cap), 7'd0, 9'(floor)};
    endfunction

    function int quota_floor(int depth);
      return depth / NUM_SLICES / (2 * (n - 1));
    endfunction

    function int quota_cap(int depth);
      return depth / NUM_SLICES - (n - 2) * quota_floor(depth);
    endfunction

    function longint link_flits(int s, int p, bit data_only);
      acb_link_model link;
      link = env.links[s * (n - 1) + p];
      return data_only ? link.data_flits : link.data_flits + link.msg_flits;
    endfunction

    task automatic open_flit_count();
      foreach (env.links[k]) begin
        env.links[k].clear_stats();
        env.links[k].window = 1;
      end
    endtask

    task automatic read_flit_counters(output logic [31:0] flits[], output logic [31:0] data[]);
      flits = new[n * (n - 1)];
      data = new[n * (n - 1)];
      for (int s = 0; s < n; s++) begin
        for (int p = 0; p < n - 1; p++) begin
          reg_read(s, REG_FLITS + 8 * p, flits[s*(n-1)+p]);
          reg_read(s, REG_DATA_FLITS + 8 * p, data[s*(n-1)+p]);
        end
      end
    endtask

    task automatic check_flit_counters(logic [31:0] flits_before[], logic [31:0] data_before[], string step);
      logic [31:0] flits[];
      logic [31:0] data[];
      read_flit_counters(flits, data);
      for (int s = 0; s < n; s++) begin
        for (int p = 0; p < n - 1; p++) begin
          int k;
          k = s * (n - 1) + p;
          if (flits[k] - flits_before[k] != 32'(link_flits(s, p, 0)) ||
              data[k] - data_before[k] != 32'(link_flits(s, p, 1))) begin
            env.sb.fail($sformatf("%s: s%0d link %0d counted %0d flits and %0d data flits, the link took %0d and %0d",
                                  step, s, p, flits[k] - flits_before[k], data[k] - data_before[k],
                                  link_flits(s, p, 0), link_flits(s, p, 1)));
          end
        end
      end
    endtask

    // timeout limits S, H, R, F and T
    int limit_snoop;
    int limit_hn;
    int limit_home;
    int limit_fifo;
    int limit_trip;

    function bit limits_legal(longint s, longint h, longint r, longint f, longint t);
      return s >= 1 && s < h && h < r && r > f + t + 4 * (s + 2 * h);
    endfunction

    function logic [31:0] limit_word(int addr);
      case (addr)
        REG_TIMEOUT_SNOOP: return 32'(limit_snoop);
        REG_TIMEOUT_HN: return 32'(limit_hn);
        REG_TIMEOUT_HOME: return 32'(limit_home);
        default: return {16'(limit_trip), 16'(limit_fifo)};
      endcase
    endfunction

    task automatic limit_write(int s, int addr, logic [31:0] data, logic [3:0] strobe, inout int refusals);
      logic [31:0] word;
      int next[5];
      bit legal;
      word = merge(limit_word(addr), data, strobe);
      next = '{limit_snoop, limit_hn, limit_home, limit_fifo, limit_trip};
      case (addr)
        REG_TIMEOUT_SNOOP: next[0] = int'(word[15:0]);
        REG_TIMEOUT_HN: next[1] = int'(word[15:0]);
        REG_TIMEOUT_HOME: next[2] = int'(word[15:0]);
        default: begin
          next[3] = int'(word[15:0]);
          next[4] = int'(word[31:16]);
        end
      endcase
      legal = limits_legal(next[0], next[1], next[2], next[3], next[4]);
      reg_write(s, addr, data, !legal, strobe);
      if (legal) begin
        limit_snoop = next[0];
        limit_hn = next[1];
        limit_home = next[2];
        limit_fifo = next[3];
        limit_trip = next[4];
      end else begin
        refusals++;
      end
      reg_expect(s, addr, limit_word(addr), "timeout limit");
    endtask

    task automatic reset_values(int s);
      reg_expect(s, REG_ID, 32'h0ACB_0001, "ID");
      reg_expect(s, REG_CONFIG, config_value(s), "CONFIG");
      reg_expect(s, REG_STATUS, 32'h1, "STATUS");
      reg_expect(s, REG_CTRL, 32'h0, "CTRL");
      reg_expect(s, REG_ROUTE_SHIFT, 32'h0, "ROUTE_SHIFT");
      reg_expect(s, REG_ROUTE_INTLV, intlv_reset(), "ROUTE_INTLV");
      reg_expect(s, REG_TIMEOUT_SNOOP, 16, "TIMEOUT_SNOOP");
      reg_expect(s, REG_TIMEOUT_HN, 64, "TIMEOUT_HN");
      reg_expect(s, REG_TIMEOUT_HOME, 1024, "TIMEOUT_HOME");
      reg_expect(s, REG_TIMEOUT_MARGIN, 32'h0004_0040, "TIMEOUT_MARGIN");
      reg_expect(s, REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
      reg_expect(s, REG_IRQ_ENABLE, 32'hFF, "IRQ_ENABLE");
      reg_expect(s, 'h038, 32'h0, "FENCE");
      reg_expect(s, REG_ERROR_INFO, 32'h0, "ERROR_INFO");
      reg_expect(s, REG_ERROR_ADDR_LO, 32'h0, "ERROR_ADDR_LO");
      reg_expect(s, REG_ERROR_ADDR_HI, 32'h0, "ERROR_ADDR_HI");
      reg_expect(s, REG_ERROR_TXN, 32'h0, "ERROR_TXN");
      reg_expect(s, REG_ERROR_COUNT, 32'h0, "ERROR_COUNT");
      for (int i = 0; i < ROUTE_RANGES; i++) begin
        for (int r = 0; r < 4; r++) reg_expect(s, REG_RANGE + 16 * i + 4 * r, '0, $sformatf("RANGE_%0d word %0d", i, r));
      end
      for (int p = 0; p < n - 1; p++) begin
        reg_expect(s, REG_HT_QUOTA + 8 * p, quota_value(quota_floor(cfg.ht_depth), quota_cap(cfg.ht_depth)),
                   $sformatf("HT_QUOTA_%0d", p));
        reg_expect(s, REG_RT_QUOTA + 8 * p, quota_value(quota_floor(cfg.rt_depth), quota_cap(cfg.rt_depth)),
                   $sformatf("RT_QUOTA_%0d", p));
        reg_expect(s, REG_WEIGHT + 4 * p, 32'h1, $sformatf("WEIGHT_%0d", p));
        foreach (peer_counters[c]) reg_expect(s, peer_counters[c] + 4 * p, 0, $sformatf("counter %h", peer_counters[c]));
      end
      reg_expect(s, REG_ROUTE_ERRS, '0, "ROUTE_ERRS");
      if (die_vif[s].irq !== 1'b0) env.sb.fail($sformatf("s%0d: irq_o %b after reset", s, die_vif[s].irq));
    endtask

    int peer_counters[$] = '{REG_REQUESTS, REG_RETRIES, REG_SNOOPS, REG_EVICTIONS, REG_BACK_INVALIDATIONS,
                             REG_TIMEOUTS, REG_FENCES, REG_POISONED};

    function void unmapped(ref int list[$]);
      list = '{'h018, 'h01C, 'h03C, 'h054, 'h080, 'h0FC, 'h100 + 16 * ROUTE_RANGES, 'h1FC, 'h218, 'h21C, 'h220, 'h24C, 'h250,
               'h300 + 8 * (n - 1), 'h304 + 8 * (n - 1), 'h334, 'h3FC, 'h480, 'h4FC, 'h800, 'hFFC};
      for (int p = n - 1; p < PEERS_MAX + 1; p++) begin
        if (p < PEERS_MAX) begin
          list.push_back(REG_HT_QUOTA + 8 * p);
          list.push_back(REG_RT_QUOTA + 8 * p);
          list.push_back(REG_WEIGHT + 4 * p);
        end
        foreach (peer_counters[c]) list.push_back(peer_counters[c] + 4 * p);
      end
    endfunction

    task automatic registers();
      logic [31:0] flits_before[];
      logic [31:0] data_before[];
      logic [31:0] data;
      int holes[$];
      int read_only[$];
      int refusals;

      // reset values
      open_flit_count();
      env.system_reset();
      env.wait_ready();
      env.wait_cycles(400);
      for (int s = 0; s < n; s++) reset_values(s);
      flits_before = new[n * (n - 1)];
      data_before = new[n * (n - 1)];
      foreach (flits_before[k]) begin
        flits_before[k] = 0;
        data_before[k] = 0;
      end
      check_flit_counters(flits_before, data_before, "after reset");

      read_only = '{REG_ID, REG_CONFIG, REG_STATUS, REG_ERROR_ADDR_LO, REG_ERROR_ADDR_HI, REG_ERROR_TXN,
                    REG_ERROR_COUNT, REG_FLITS, REG_DATA_FLITS, REG_ROUTE_ERRS};
      foreach (peer_counters[c]) read_only.push_back(peer_counters[c]);
      for (int s = 0; s < n; s++) begin
        logic [31:0] value;
        refusals = 0;

        // read-only registers
        foreach (read_only[i]) begin
          logic [31:0] previous;
          reg_read(s, read_only[i], previous);
          reg_write(s, read_only[i], ~previous, 1);
          reg_expect(s, read_only[i], previous, "read-only register after a write");
        end

        // unmapped addresses
        unmapped(holes);
        foreach (holes[i]) begin
          bit err;
          apb_access(s, 0, holes[i], '0, '0, data, err);
          if (!err) env.sb.fail($sformatf("s%0d: read of unmapped %h not refused", s, holes[i]));
          reg_write(s, holes[i], 32'hFFFF_FFFF, 1);
        end

        // recovery flag
        reg_write(s, REG_CTRL, 32'h1, 0, 4'b0000);
        reg_expect(s, REG_CTRL, 32'h0, "CTRL after a write without strobes");
        reg_write(s, REG_CTRL, 32'hFFFF_FFFF, 0, 4'b1111, 3'b111);
        reg_expect(s, REG_CTRL, 32'h1, "CTRL");
        reg_expect(s, REG_STATUS, 32'h3, "STATUS after recovery-done");
        reg_write(s, REG_CTRL, 32'h0, 0, 4'b0001, 3'b101);
        reg_expect(s, REG_STATUS, 32'h1, "STATUS after recovery-done cleared");
        reg_write(s, REG_CTRL, 32'h1, 0);

        // route shift
        reg_write(s, REG_ROUTE_SHIFT, 32'hFFFF_FFE4, 0);
        reg_expect(s, REG_ROUTE_SHIFT, 36, "ROUTE_SHIFT");
        reg_write(s, REG_ROUTE_SHIFT, 37, 1);
        reg_write(s, REG_ROUTE_SHIFT, 63, 1);
        reg_write(s, REG_ROUTE_SHIFT, 37, 0, 4'b1110);
        reg_expect(s, REG_ROUTE_SHIFT, 36, "ROUTE_SHIFT after refused writes");
        reg_write(s, REG_ROUTE_SHIFT, 5, 0, 4'b0001);
        reg_expect(s, REG_ROUTE_SHIFT, 5, "ROUTE_SHIFT");
        reg_write(s, REG_ROUTE_SHIFT, 0, 0);
        refusals += 2;

        // interleave table
        value = '0;
        for (int i = 0; i < ROUTE_INTLV; i++) value[2*i +: 2] = 2'((i * 7 + s) % n);
        reg_write(s, REG_ROUTE_INTLV, value, 0);
        reg_expect(s, REG_ROUTE_INTLV, value, "ROUTE_INTLV");
        if (n < 4) begin
          logic [31:0] bad;
          bad = value;
          bad[2*9 +: 2] = 2'(n);
          reg_write(s, REG_ROUTE_INTLV, bad, 1);
          bad[2*9 +: 2] = 2'd3;
          reg_write(s, REG_ROUTE_INTLV, bad, 1);
          reg_expect(s, REG_ROUTE_INTLV, value, "ROUTE_INTLV after refused writes");
          refusals += 2;

          bad = ~value;
          bad[15:8] = value[31:24];
          reg_write(s, REG_ROUTE_INTLV, bad, 0, 4'b0010);
          reg_expect(s, REG_ROUTE_INTLV, merge(value, bad, 4'b0010), "ROUTE_INTLV after a strobed write");
        end
        reg_write(s, REG_ROUTE_INTLV, intlv_reset(), 0);

        // range entries
        for (int i = 0; i < ROUTE_RANGES; i++) begin
          logic [31:0] base;
          logic [31:0] limit;
          base = $urandom;
          limit = $urandom;
          reg_write(s, REG_RANGE + 16 * i, base, 0);
          reg_write(s, REG_RANGE + 16 * i + 4, limit, 0);
          reg_expect(s, REG_RANGE + 16 * i, base, $sformatf("RANGE_%0d_BASE", i));
          reg_expect(s, REG_RANGE + 16 * i + 4, limit, $sformatf("RANGE_%0d_LIMIT", i));
          for (int b = 0; b < 4; b++) begin
            logic [31:0] next;
            next = $urandom;
            reg_write(s, REG_RANGE + 16 * i, next, 0, 4'(1 << b));
            base = merge(base, next, 4'(1 << b));
            reg_expect(s, REG_RANGE + 16 * i, base, $sformatf("RANGE_%0d_BASE after strobe %0d", i, b));
          end
          reg_write(s, REG_RANGE + 16 * i + 8, 32'hFFFF_FDFD, 0);
          reg_expect(s, REG_RANGE + 16 * i + 8, 32'h0000_0101, $sformatf("RANGE_%0d_HI", i));
          reg_write(s, REG_RANGE + 16 * i + 8, 32'h0000_0202, 0, 4'b0010);
          reg_expect(s, REG_RANGE + 16 * i + 8, 32'h0000_0201, $sformatf("RANGE_%0d_HI after strobe 1", i));

          // a home past the socket count is a routing error, not a refused write
          reg_write(s, REG_RANGE + 16 * i + 12, 32'hFFFF_FFFE, 0);
          reg_expect(s, REG_RANGE + 16 * i + 12, 32'h32, $sformatf("RANGE_%0d_CTRL", i));
          reg_write(s, REG_RANGE + 16 * i + 12, 32'h0000_0000, 0, 4'b1110);
          reg_expect(s, REG_RANGE + 16 * i + 12, 32'h32, $sformatf("RANGE_%0d_CTRL after strobes 3 to 1", i));
          reg_write(s, REG_RANGE + 16 * i + 12, 32'h0000_3320, 0, 4'b0001);
          reg_expect(s, REG_RANGE + 16 * i + 12, 32'h20, $sformatf("RANGE_%0d_CTRL after strobe 0", i));
        end
        for (int i = 0; i < ROUTE_RANGES; i++) begin
          for (int r = 0; r < 4; r++) reg_write(s, REG_RANGE + 16 * i + 4 * r, 0, 0);
        end

        // weights
        for (int p = 0; p < n - 1; p++) begin
          for (int w = 0; w < 16; w++) begin
            reg_write(s, REG_WEIGHT + 4 * p, 32'hFFFF_FFF0 | w, 0);
            reg_expect(s, REG_WEIGHT + 4 * p, w, $sformatf("WEIGHT_%0d", p));
          end
          reg_write(s, REG_WEIGHT + 4 * p, 1, 0);
        end

        // quotas
        quota_checks(s, REG_HT_QUOTA, cfg.ht_depth / NUM_SLICES, "HT_QUOTA", refusals);
        quota_checks(s, REG_RT_QUOTA, cfg.rt_depth / NUM_SLICES, "RT_QUOTA", refusals);

        // timeout limits
        limit_snoop = 16;
        limit_hn = 64;
        limit_home = 1024;
        limit_fifo = 64;
        limit_trip = 4;
        limit_write(s, REG_TIMEOUT_HOME, 452, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_HOME, 32'hABCD_01C5, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_SNOOP, 0, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_SNOOP, 64, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_HN, 453, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_HN, 200, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_HOME, 2000, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_HN, 200, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_MARGIN, 32'h0400_0000, 4'b1000, refusals);
        limit_write(s, REG_TIMEOUT_MARGIN, 32'h0000_0400, 4'b0010, refusals);
        limit_write(s, REG_TIMEOUT_SNOOP, 32'hFFFF_0001, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_HN, 32'h0000_4000, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_HOME, 32'h0000_FFFF, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_HN, 32'h0000_3000, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_SNOOP, 32'h0000_1000, 4'hF, refusals);
        for (int k = 0; k < 60; k++) begin
          int addr;
          logic [31:0] next;
          logic [3:0] strobe;
          addr = REG_TIMEOUT_SNOOP + 4 * ($urandom % 4);
          case ($urandom % 4)
            0: next = $urandom;
            1: next = $urandom % 64;
            2: next = limit_word(addr) + ($urandom % 9) - 4;
            default: next = {16'($urandom % 8), 16'($urandom % 600)};
          endcase
          strobe = chance(70) ? 4'hF : 4'($urandom);
          limit_write(s, addr, next, strobe, refusals);
        end
        for (int r = 0; r < 4; r++) begin
          reg_expect(s, REG_TIMEOUT_SNOOP + 4 * r, limit_word(REG_TIMEOUT_SNOOP + 4 * r), "timeout limit");
        end
        $display("[test] s%0d: limits S %0d H %0d R %0d F %0d T %0d after the random writes", s, limit_snoop,
                 limit_hn, limit_home, limit_fifo, limit_trip);

        // reset limits again, so that the traffic below runs with the containment timers at rest
        limit_write(s, REG_TIMEOUT_HOME, 32'h0000_FFFF, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_SNOOP, 1, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_HN, 64, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_SNOOP, 16, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_MARGIN, 32'h0004_0040, 4'hF, refusals);
        limit_write(s, REG_TIMEOUT_HOME, 1024, 4'hF, refusals);

        // error log of the refused writes
        reg_expect(s, REG_ERROR_INFO, 32'h8000_0000 | ERROR_REFUSED, "ERROR_INFO after refused writes");
        reg_expect(s, REG_ERROR_ADDR_LO, REG_ROUTE_SHIFT, "ERROR_ADDR_LO of the first refused write");
        reg_expect(s, REG_ERROR_COUNT, refusals, "ERROR_COUNT after refused writes");
        reg_expect(s, REG_IRQ_STATUS, 32'h1 << (ERROR_REFUSED - 1), "IRQ_STATUS after refused writes");
      end

      // flit counters under traffic
      env.drain();
      read_flit_counters(flits_before, data_before);
      open_flit_count();
      env.random_lines(32);
      cfg.ops_per_agent = 20;
      env.traffic(cfg.ops_per_agent);
      env.drain();
      check_flit_counters(flits_before, data_before, "after traffic");
    endtask

    task automatic quota_checks(int s, int base, int entries, string what, inout int refusals);
      int floor;
      int cap;
      int first;
      floor = quota_floor(NUM_SLICES * entries);
      cap = quota_cap(NUM_SLICES * entries);
      first = entries - (n - 2) * floor;

      // cap against floor and E
      reg_write(s, base, quota_value(floor, floor), 0);
      reg_expect(s, base, quota_value(floor, floor), $sformatf("%s_0 with cap equal to floor", what));
      reg_write(s, base, 32'hFE00_FE00 | quota_value(floor, entries), 0);
      reg_expect(s, base, quota_value(floor, entries), $sformatf("%s_0 with cap at E", what));
      reg_write(s, base, quota_value(floor + 1, floor), 1);
      reg_write(s, base, quota_value(floor, entries + 1), 1);
      reg_write(s, base, quota_value(0, 0), 1);
      reg_expect(s, base, quota_value(floor, entries), $sformatf("%s_0 after refused writes", what));
      refusals += 3;

      // sum of the floors
      reg_write(s, base, quota_value(first, entries), 0);
      reg_expect(s, base, quota_value(first, entries), $sformatf("%s_0 with the floors summing to E", what));
      if (n > 2) begin
        reg_write(s, base + 8, quota_value(floor + 1, cap), 1);
        reg_expect(s, base + 8, quota_value(floor, cap), $sformatf("%s_1 after a refused floor", what));
      end else begin
        reg_write(s, base, quota_value(entries + 1, entries), 1);
      end
      refusals++;

      // strobed cap byte
      reg_write(s, base, quota_value(0, 1), 1, 4'b0100);
      reg_write(s, base, quota_value(0, first), 0, 4'b0100);
      reg_expect(s, base, quota_value(first, first), $sformatf("%s_0 after a strobed cap", what));
      reg_write(s, base, quota_value(floor, cap), 0);
      reg_expect(s, base, quota_value(floor, cap), $sformatf("%s_0 restored", what));
      refusals++;
    endtask

    task automatic route_error(int s, longint la, int agent, output int txn);
      env.die[s].cd.error_request(agent, OP_RD_SHARED, la);
      txn = last_error_txn[s];
    endtask

    int last_error_txn[SOCKETS_MAX];

    task automatic reg_events();
      int txn;
      int first_txn;
      longint first_line;
      logic [31:0] data;

      clear_port_counts();
      env.system_reset();
      env.wait_ready();
      for (int s = 0; s < n; s++) reset_values(s);
      env.configure();

      // accesses that are not logged
      for (int s = 0; s < n; s++) begin
        reg_write(s, 'h018, 1, 1);
        reg_write(s, REG_ID, 1, 1);
        reg_write(s, REG_ERROR_COUNT, 1, 1);
        reg_expect(s, REG_ERROR_COUNT, 0, "ERROR_COUNT after unmapped and read-only accesses");
        reg_expect(s, REG_IRQ_STATUS, 0, "IRQ_STATUS after unmapped and read-only accesses");
      end

      // routing errors
      for (int s = 0; s < n; s++) begin
        first_line = (longint'(8'hA5 + s) << 32) | line(s, 70);
        route_error(s, first_line, 5 + s, first_txn);
        if (die_vif[s].irq !== 1'b1) env.sb.fail($sformatf("s%0d: irq_o low after a routing error", s));
        route_error(s, line(s, 71), 9, txn);
        reg_expect(s, REG_ERROR_INFO, 32'h8000_0000 | ERROR_ROUTE, "ERROR_INFO after routing errors");
        reg_expect(s, REG_ERROR_ADDR_LO, first_line[31:0], "ERROR_ADDR_LO of a routing error");
        reg_expect(s, REG_ERROR_ADDR_HI, 32'(first_line[39:32]), "ERROR_ADDR_HI of a routing error");
        reg_expect(s, REG_ERROR_TXN, 32'((5 + s) << 16) | 32'(first_txn), "ERROR_TXN of a routing error");
        reg_expect(s, REG_ERROR_COUNT, 2, "ERROR_COUNT after routing errors");
        reg_expect(s, REG_ROUTE_ERRS, 2, "ROUTE_ERRS");
        reg_expect(s, REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after routing errors");

        reg_write(s, REG_ROUTE_SHIFT, 40, 1);
        reg_expect(s, REG_ERROR_INFO, 32'h8000_0000 | ERROR_ROUTE, "ERROR_INFO after a later refused write");
        reg_expect(s, REG_ERROR_COUNT, 3, "ERROR_COUNT after a later refused write");
        reg_expect(s, REG_IRQ_STATUS, 32'h5, "IRQ_STATUS after a later refused write");

        // log clear
        reg_write(s, REG_ERROR_INFO, 32'h8000_0000, 0, 4'b0111);
        reg_write(s, REG_ERROR_INFO, 32'h7FFF_FCF0, 0);
        reg_expect(s, REG_ERROR_INFO, 32'h8000_0000 | ERROR_ROUTE, "ERROR_INFO after writes that do not clear");
        reg_expect(s, REG_ERROR_COUNT, 3, "ERROR_COUNT after writes that do not clear");
        reg_write(s, REG_ERROR_INFO, 32'h8000_0000, 0, 4'b1000);
        reg_expect(s, REG_ERROR_INFO, 0, "ERROR_INFO after the clear");
        reg_expect(s, REG_ERROR_ADDR_LO, 0, "ERROR_ADDR_LO after the clear");
        reg_expect(s, REG_ERROR_ADDR_HI, 0, "ERROR_ADDR_HI after the clear");
        reg_expect(s, REG_ERROR_TXN, 0, "ERROR_TXN after the clear");
        reg_expect(s, REG_ERROR_COUNT, 0, "ERROR_COUNT after the clear");
        reg_expect(s, REG_IRQ_STATUS, 32'h5, "IRQ_STATUS after the log clear");

        reg_write(s, REG_HT_QUOTA, quota_value(2, 1), 1);
        reg_expect(s, REG_ERROR_INFO, 32'h8000_0000 | ERROR_REFUSED, "ERROR_INFO after a refused quota");
        reg_expect(s, REG_ERROR_ADDR_LO, REG_HT_QUOTA, "ERROR_ADDR_LO after a refused quota");
        reg_expect(s, REG_ERROR_COUNT, 1, "ERROR_COUNT after a refused quota");
        reg_write(s, REG_ERROR_INFO, 32'h8000_0000, 0);

        // interrupt enables and status
        if (die_vif[s].irq !== 1'b1) env.sb.fail($sformatf("s%0d: irq_o low with status bits set", s));
        reg_write(s, REG_IRQ_ENABLE, 32'hFFFF_FF00, 0);
        reg_expect(s, REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
        if (die_vif[s].irq !== 1'b0) env.sb.fail($sformatf("s%0d: irq_o high with every source disabled", s));
        reg_write(s, REG_IRQ_ENABLE, 32'h1, 0);
        if (die_vif[s].irq !== 1'b1) env.sb.fail($sformatf("s%0d: irq_o low with the routing source enabled", s));
        reg_write(s, REG_IRQ_STATUS, 32'h1, 0, 4'b0000);
        reg_write(s, REG_IRQ_STATUS, 32'h0000_00FA, 0);
        reg_expect(s, REG_IRQ_STATUS, 32'h5, "IRQ_STATUS after writes of 0 and unstrobed 1");
        reg_write(s, REG_IRQ_STATUS, 32'h1, 0, 4'b0001);
        reg_expect(s, REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after clearing the routing bit");
        if (die_vif[s].irq !== 1'b0) env.sb.fail($sformatf("s%0d: irq_o high after its status bit cleared", s));
        reg_write(s, REG_IRQ_ENABLE, 32'hFF, 0);
        if (die_vif[s].irq !== 1'b1) env.sb.fail($sformatf("s%0d: irq_o low with the refused-write bit enabled", s));
        reg_write(s, REG_IRQ_STATUS, 32'hFFFF_FFFF, 0);
        reg_expect(s, REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing every bit");
        if (die_vif[s].irq !== 1'b0) env.sb.fail($sformatf("s%0d: irq_o high after every status bit cleared", s));
      end

      // event counters under mixed traffic
      for (int s = 0; s < n; s++) begin
        for (int p = 0; p < n - 1; p++) env.apb_write(s, REG_RT_QUOTA + 8 * p, quota_value(1, 2));
      end
      cfg.num_agents = 12;
      cfg.hn_snp_inv_pct = 0;
      env.random_lines(64);
      for (int h = 0; h < n; h++) begin
        for (int k = 0; k < 2 * cfg.sf_ways; k++) begin
          foreach (env.die[s]) env.die[s].cd.lines.push_back(set_line(h, 5, k));
        end
      end
      env.traffic(40);
      env.drain();
      for (int s = 0; s < n; s++) begin
        for (int p = 0; p < n - 1; p++) begin
          reg_expect(s, REG_REQUESTS + 4 * p, requests_in[s][p], $sformatf("REQUESTS_%0d", p));
          reg_expect(s, REG_RETRIES + 4 * p, retries_out[s][p], $sformatf("RETRIES_%0d", p));
          reg_expect(s, REG_SNOOPS + 4 * p, snoops_out[s][p], $sformatf("SNOOPS_%0d", p));
          reg_expect(s, REG_EVICTIONS + 4 * p, evictions_out[s][p], $sformatf("EVICTIONS_%0d", p));
          reg_expect(s, REG_BACK_INVALIDATIONS + 4 * p, back_invalidations_out[s][p],
                     $sformatf("BACK_INVALIDATIONS_%0d", p));
          reg_expect(s, REG_TIMEOUTS + 4 * p, 0, $sformatf("TIMEOUTS_%0d", p));
          reg_expect(s, REG_FENCES + 4 * p, 0, $sformatf("FENCES_%0d", p));
          reg_expect(s, REG_POISONED + 4 * p, 0, $sformatf("POISONED_%0d", p));
          $display("[test] s%0d peer %0d: requests %0d retries %0d snoops %0d evictions %0d back-invalidations %0d", s,
                   p, requests_in[s][p], retries_out[s][p], snoops_out[s][p], evictions_out[s][p],
                   back_invalidations_out[s][p]);
        end
      end
      for (int s = 0; s < n; s++) begin
        for (int p = 0; p < n - 1; p++) env.apb_write(s, REG_RT_QUOTA + 8 * p, quota_value(quota_floor(cfg.rt_depth),
                                                                                            quota_cap(cfg.rt_depth)));
      end
    endtask

    // flood
    int flood_home;
    int flood_peer;
    int flood_limit;
    bit flood_window;
    bit flood_gate;
    int flood_times[SOCKETS_MAX][$];
    int flood_outstanding[SOCKETS_MAX];
    int flood_live;
    int flood_slow;
    longint flood_started[longint];
    bit flood_in_window[longint];
    int flood_offered[SOCKETS_MAX];
    int flood_served[SOCKETS_MAX];
    int flood_latency[SOCKETS_MAX][$];

    // home-side figures of the window: requests to the HN and evictions in flight
    int flood_hn_reads;
    int flood_hn_writebacks;
    int flood_evicting;
    int flood_evicting_max;
    longint flood_evicting_sum;
    longint flood_evicted[longint];
    longint flood_writeback_line[int];

    // HN requests that pass a read of the other peers between its arrival at the home and its issue
    int flood_issued_writebacks;
    int flood_issued_flooder;
    longint flood_arrival[longint];
    int flood_arrival_writebacks[longint];
    int flood_arrival_flooder[longint];
    int flood_waits;
    longint flood_wait_sum;
    longint flood_passed_writebacks;
    longint flood_passed_flooder;
    int flood_wait_max;
    int flood_wait_max_writebacks;
    int flood_wait_max_flooder;

    // Each line is read once, and bits 12:11 pick the slice. The reader and the phase are kept in bits
    // 36:35 and 38:37 so that the home can tell whose read it serves.
    function longint flood_line(int socket, int phase, int count);
      longint la;
      int lows;
      lows = (16 - flood_home + n - 1) / n;
      la = (longint'(1) << 39) | (longint'(phase) << 37) | (longint'(socket) << 35) | (longint'(count / 128) << 13) |
           (longint'(count % 128) << 4) | longint'(flood_home + n * (count % lows));
      la ^= longint'(slice_of(la[LINE_ADDR_W-1:0]) ^ SLICE_W'(count % NUM_SLICES)) << 11;
      return la;
    endfunction

    function void flood_die(int s, bit outbound, int ch, acb_msg_t m);
      longint key;
      key = longint'(s) * 4096 + longint'(m.txn);
      if (s == flood_home) begin
        if (outbound && ch == CH_REQ && m.opcode == OP_RD_SHARED && flood_window) flood_served[int'(m.addr >> 35) % 4]++;
        if (outbound && ch == CH_REQ && m.opcode == OP_RD_SHARED && flood_window) flood_hn_reads++;
        if (outbound && ch == CH_REQ && m.opcode == OP_RD_SHARED) flood_home_issue(longint'(m.addr));
        if (outbound && ch == CH_REQ && m.opcode inside {OP_WB_CLEAN, OP_WB_DIRTY}) begin
          if (flood_window) flood_hn_writebacks++;
          flood_issued_writebacks++;
          flood_eviction_start(longint'(m.addr));
          flood_writeback_line[int'(m.txn)] = longint'(m.addr);
        end
        if (!outbound && ch == CH_RSP && m.opcode == OP_COMP && flood_writeback_line.exists(int'(m.txn))) begin
          if (flood_evicted.exists(flood_writeback_line[int'(m.txn)])) begin
            flood_evicted.delete(flood_writeback_line[int'(m.txn)]);
            flood_evicting--;
          end
          flood_writeback_line.delete(int'(m.txn));
        end
        return;
      end
      if (!outbound && ch == CH_REQ && m.opcode == OP_RD_SHARED && !flood_started.exists(key)) begin
        flood_started[key] = now;
        flood_in_window[key] = flood_window;
        if (flood_window) flood_offered[s]++;
      end else if (outbound && ch == CH_RSP && m.opcode == OP_GRANT && flood_started.exists(key)) begin
        if (flood_in_window[key]) flood_latency[s].push_back(int'(now - flood_started[key]));
        if (now - flood_started[key] > 2000 && flood_slow++ < 12) begin
          $display("[test] flood: s%0d read of %h took %0d cycles, from cycle %0d", s, m.addr, now - flood_started[key],
                   flood_started[key]);
        end
        flood_started.delete(key);
        flood_in_window.delete(key);
      end
    endfunction

    function void flood_home_arrival(longint la);
      flood_arrival[la] = now;
      flood_arrival_writebacks[la] = flood_issued_writebacks;
      flood_arrival_flooder[la] = flood_issued_flooder;
    endfunction

    function void flood_home_issue(longint la);
      int reader;
      int waited;
      int writebacks;
      int flooder;
      reader = int'(la >> 35) % 4;
      if (!flood_arrival.exists(la)) return;
      waited = int'(now - flood_arrival[la]);
      writebacks = flood_issued_writebacks - flood_arrival_writebacks[la];
      flooder = flood_issued_flooder - flood_arrival_flooder[la];
      flood_arrival.delete(la);
      flood_arrival_writebacks.delete(la);
      flood_arrival_flooder.delete(la);
      if (reader == peer(flood_home, flood_peer)) begin
        flood_issued_flooder++;
        return;
      end
      if (!flood_window) return;
      flood_waits++;
      flood_wait_sum += waited;
      flood_passed_writebacks += writebacks;
      flood_passed_flooder += flooder;
      if (waited > flood_wait_max) begin
        flood_wait_max = waited;
        flood_wait_max_writebacks = writebacks;
        flood_wait_max_flooder = flooder;
      end
    endfunction

    // an eviction is counted from its first SNP_INV, or from its writeback when no peer was present
    function void flood_eviction_start(longint la);
      if (flood_evicted.exists(la)) return;
      flood_evicted[la] = now;
      flood_evicting++;
      if (flood_window && flood_evicting > flood_evicting_max) flood_evicting_max = flood_evicting;
    endfunction

    task automatic flood_sample_evictions();
      forever begin
        @(posedge die_vif[0].clk);
        if (flood_window) flood_evicting_sum += flood_evicting;
      end
    endtask

    // The HN returns request credits in one cycle of every gap, so issue to the HN is what peers compete for.
    task automatic flood_throttle(int gap);
      while (flood_gate) begin
        cfg.hold_rx_req = 1;
        repeat (gap - 1) @(posedge die_vif[0].clk);
        cfg.hold_rx_req = 0;
        @(posedge die_vif[0].clk);
      end
      cfg.hold_rx_req = 0;
    endtask

    task automatic flood_source(int s, int phase);
      longint start;
      start = now;
      for (int i = 0; i < flood_times[s].size(); i++) begin
        while (now - start < flood_times[s][i]) @(posedge die_vif[0].clk);
        while (flood_outstanding[s] >= flood_limit) @(posedge die_vif[0].clk);
        flood_outstanding[s]++;
        fork
          automatic int count = i;
          begin
            op(s, OP_LOAD, flood_line(s, phase, count), 1 + count % 16);
            flood_outstanding[s]--;
          end
        join_none
      end
    endtask

    function int percentile(int values[$], int pct);
      int sorted[$];
      int rank;
      if (values.size() == 0) return 0;
      sorted = values;
      sorted.sort();
      rank = (values.size() * pct + 99) / 100;
      return sorted[rank - 1];
    endfunction

    // weighted max-min fair division
    function void fair_shares(real offered[], real weight[], real total, output real share[]);
      bit settled[];
      real left;
      share = new[offered.size()];
      settled = new[offered.size()];
      left = total;
      forever begin
        real weights;
        bit changed;
        weights = 0.0;
        changed = 0;
        foreach (offered[i]) if (!settled[i]) weights += weight[i];
        if (weights == 0.0) break;
        foreach (offered[i]) begin
          if (!settled[i] && offered[i] <= left * weight[i] / weights) begin
            share[i] = offered[i];
            settled[i] = 1;
            left -= offered[i];
            changed = 1;
          end
        end
        if (!changed) begin
          foreach (offered[i]) if (!settled[i]) share[i] = left * weight[i] / weights;
          break;
        end
      end
      foreach (share[i]) share[i] = total > 0.0 ? share[i] / total : 0.0;
    endfunction

    task automatic flood_phase(int phase, bit present, int warmup, int window, int gap, output int p99[SOCKETS_MAX],
                               output real served[SOCKETS_MAX], output real offered[SOCKETS_MAX]);
      flood_started.delete();
      flood_in_window.delete();
      for (int s = 0; s < n; s++) begin
        flood_offered[s] = 0;
        flood_served[s] = 0;
        flood_latency[s].delete();
        flood_outstanding[s] = 0;
      end
      flood_hn_reads = 0;
      flood_hn_writebacks = 0;
      flood_evicting_sum = 0;
      flood_waits = 0;
      flood_wait_sum = 0;
      flood_passed_writebacks = 0;
      flood_passed_flooder = 0;
      flood_wait_max = 0;
      clear_port_counts();
      flood_gate = gap > 1;
      if (flood_gate) begin
        fork
          flood_throttle(gap);
        join_none
      end
      for (int s = 0; s < n; s++) begin
        if (s == flood_home || (s == peer(flood_home, flood_peer) && !present)) continue;
        flood_live++;
        fork
          automatic int source = s;
          begin
            flood_source(source, phase);
            while (flood_outstanding[source] != 0) @(posedge die_vif[0].clk);
            flood_live--;
          end
        join_none
      end
      env.wait_cycles(warmup);
      flood_evicting_max = flood_evicting;
      flood_window = 1;
      env.wait_cycles(window);
      flood_window = 0;
      $display("[test] flood %s: in the window the home sent its HN %0d reads and %0d writebacks (%0.3f per cycle against %0.3f credits), evictions in flight mean %0.1f, most %0d",
               present ? "present" : "absent", flood_hn_reads, flood_hn_writebacks,
               real'(flood_hn_reads + flood_hn_writebacks) / real'(window), real'(n - 1) / real'(gap > 1 ? gap : 1),
               real'(flood_evicting_sum) / real'(window), flood_evicting_max);
      if (flood_waits != 0) begin
        $display("[test] flood %s: reads of the other peers wait %0.1f cycles at the home for the HN, passed by %0.2f writebacks and %0.2f reads of the flooder, at most %0d cycles with %0d and %0d",
                 present ? "present" : "absent", real'(flood_wait_sum) / real'(flood_waits),
                 real'(flood_passed_writebacks) / real'(flood_waits), real'(flood_passed_flooder) / real'(flood_waits),
                 flood_wait_max, flood_wait_max_writebacks, flood_wait_max_flooder);
      end
      while (flood_live != 0) env.wait_cycles(16);
      flood_gate = 0;
      env.drain();
      for (int s = 0; s < n; s++) begin
        if (s == flood_home) continue;
        $display("[test] flood %s: s%0d received %0d RETRYs for the home and %0d back-invalidations from it",
                 present ? "present" : "absent", s, retries_out[s][peer_index(s, flood_home)],
                 evictions_out[flood_home][peer_index(flood_home, s)]);
      end
      for (int s = 0; s < n; s++) begin
        p99[s] = percentile(flood_latency[s], 99);
        served[s] = real'(flood_served[s]);
        offered[s] = real'(flood_offered[s]);
        if (s != flood_home) begin
          $display("[test] flood %s: s%0d offered %0d, served %0d, %0d latencies, median %0d, p99 %0d cycles",
                   present ? "present" : "absent", s, flood_offered[s], flood_served[s], flood_latency[s].size(),
                   percentile(flood_latency[s], 50), p99[s]);
        end
      end
    endtask

    task automatic flood();
      string weights_text;
      int rate;
      int warmup;
      int window;
      int tail;
      int gap;
      int p99_absent[SOCKETS_MAX];
      int p99_present[SOCKETS_MAX];
      real served[SOCKETS_MAX];
      real offered[SOCKETS_MAX];
      real unused[SOCKETS_MAX];
      real demand[];
      real weight[];
      real expected[];
      real total;
      if (!$value$plusargs("HOME=%d", flood_home)) flood_home = 0;
      if (!$value$plusargs("FLOODER=%d", flood_peer)) flood_peer = 0;
      if (!$value$plusargs("RATE=%d", rate)) rate = 50;
      if (!$value$plusargs("WARMUP=%d", warmup)) warmup = 2000;
      if (!$value$plusargs("WINDOW=%d", window)) window = 8000;
      if (!$value$plusargs("HN_GAP=%d", gap)) gap = 12;
      if (!$value$plusargs("WEIGHTS=%s", weights_text)) weights_text = "";
      if (!$value$plusargs("FLOOD_LIMIT=%d", flood_limit)) flood_limit = 192;
      tail = 1000;
      cfg.silent_drop_pct = 100;
      cfg.cache_lines = 1 << 20;

      // weights at the home
      weight = new[n - 1];
      for (int p = 0; p < n - 1; p++) begin
        weight[p] = 1.0;
        if (p < weights_text.len()) begin
          int w;
          w = weights_text[p] - "0";
          env.apb_write(flood_home, REG_WEIGHT + 4 * p, w);
          weight[p] = w == 0 ? 1.0 : real'(w);
        end
      end

      // arrival schedules, the same in both phases
      for (int s = 0; s < n; s++) begin
        int per_mille;
        flood_times[s].delete();
        if (s == flood_home) continue;
        per_mille = s == peer(flood_home, flood_peer) ? 4 * rate : rate;
        for (int c = 0; c < warmup + window + tail; c++) begin
          if ($urandom % 1000 < per_mille) flood_times[s].push_back(c);
        end
      end

      fork
        flood_sample_evictions();
      join_none
      flood_phase(0, 0, warmup, window, gap, p99_absent, unused, unused);
      flood_phase(1, 1, warmup, window, gap, p99_present, served, offered);

      // shares and latency ratios
      demand = new[n - 1];
      total = 0.0;
      for (int p = 0; p < n - 1; p++) begin
        demand[p] = offered[peer(flood_home, p)];
        total += served[peer(flood_home, p)];
      end
      fair_shares(demand, weight, total, expected);
      for (int p = 0; p < n - 1; p++) begin
        int s;
        real share;
        real ratio;
        s = peer(flood_home, p);
        share = total > 0.0 ? served[s] / total : 0.0;
        $display("FIGURE flood share peer %0d %0.3f (expected %0.3f)%s", p, share, expected[p],
                 p == flood_peer ? " flooder" : "");
        if (p == flood_peer) continue;
        ratio = p99_absent[s] > 0 ? real'(p99_present[s]) / real'(p99_absent[s]) : 0.0;
        $display("FIGURE flood p99 peer %0d %0d cycles absent, %0d present, ratio %0.2f", p, p99_absent[s],
                 p99_present[s], ratio);
        if (share < expected[p] * 0.95 || share > expected[p] * 1.05) begin
          env.sb.fail($sformatf("peer %0d: share %0.3f outside 5%% of its weighted share %0.3f", p, share, expected[p]));
        end
        if (p99_absent[s] == 0 || ratio > 1.20) begin
          env.sb.fail($sformatf("peer %0d: 99th-percentile read latency %0d cycles with the flooder, %0d without",
                                p, p99_present[s], p99_absent[s]));
        end
      end
    endtask

    // sequencer rounds at the round home
    localparam int ROUND_READ = 0;
    localparam int ROUND_WRITEBACK = 1;
    localparam int ROUND_EVICTION = 2;

    int round_home;
    longint round_start[$];
    longint round_end[$];
    int round_kind[$];
    int line_rounds[longint][$];
    int open_read[int];
    int open_writeback[longint];
    int open_eviction[longint];
    longint eviction_writeback[int];
    longint arrival[longint];
    longint line_arrival[longint];
    acb_opcode_e arrival_opcode[longint];
    int request_rounds[$];
    longint completed_at[longint][$];
    int worst_rounds;

    function int new_round(longint la, int kind);
      if (line_rounds.exists(la) && line_rounds[la].size() != 0) begin
        int last;
        last = line_rounds[la][line_rounds[la].size()-1];
        if (round_end[last] < 0 || round_end[last] > now) begin
          env.sb.fail($sformatf("line %h: a round starts at cycle %0d while the round begun at %0d is open", la, now,
                                round_start[last]));
        end
      end
      round_start.push_back(now);
      round_end.push_back(-1);
      round_kind.push_back(kind);
      line_rounds[la].push_back(round_start.size() - 1);
      return round_start.size() - 1;
    endfunction

    function void request_done(int requester, int rt_txn, longint la);
      longint key;
      int count;
      key = longint'(requester) * 4096 + rt_txn;
      if (!arrival.exists(key)) begin
        env.sb.fail($sformatf("s%0d completion for %h with no request seen", round_home, la));
        return;
      end
      count = 0;
      if (!line_rounds.exists(la)) line_rounds[la] = {};
      for (int i = 0; i < line_rounds[la].size(); i++) begin
        int id;
        id = line_rounds[la][i];
        if (round_start[id] >= arrival[key] && round_start[id] <= now) count++;
      end
      request_rounds.push_back(count);
      completed_at[la].push_back(now);
      if (count > worst_rounds) worst_rounds = count;
      if (count > n || count == 0) begin
        env.sb.fail($sformatf("%s of %h from s%0d took %0d rounds, from cycle %0d to %0d, bound %0d",
                              arrival_opcode[key].name(), la, requester, count, arrival[key], now, n));
      end
      arrival.delete(key);
      arrival_opcode.delete(key);
    endfunction

    function void rounds_arrival(int src, int dst, acb_msg_t m);
      longint key;
      if (dst != round_home) return;
      key = longint'(src) * 4096 + longint'(m.txn);
      if (is_request(m.opcode)) begin
        arrival[key] = now;
        arrival_opcode[key] = m.opcode;
        line_arrival[longint'(m.addr)] = now;
      end else if (m.opcode == OP_ACK && open_read.exists(int'(m.txn))) begin
        round_end[open_read[int'(m.txn)]] = now;
        open_read.delete(int'(m.txn));
      end
    endfunction

    function void rounds_link(int src, int dst, acb_msg_t m);
      longint key;
      longint la;
      if (src != round_home) return;
      key = longint'(dst) * 4096 + longint'(m.txn);
      la = longint'(m.addr);
      case (m.opcode)
        OP_SNP_INV: if (!open_eviction.exists(la)) open_eviction[la] = new_round(la, ROUND_EVICTION);
        OP_WR_GO: if (!open_writeback.exists(key)) open_writeback[key] = new_round(la, ROUND_WRITEBACK);
        OP_GRANT: request_done(dst, int'(m.txn), la);
        OP_COMP: begin
          if (open_writeback.exists(key)) begin
            round_end[open_writeback[key]] = now;
            open_writeback.delete(key);
          end else if (arrival_opcode.exists(key) && arrival_opcode[key] == OP_WB_CLEAN) begin
            round_end[new_round(la, ROUND_WRITEBACK)] = now;
          end
          request_done(dst, int'(m.txn), la);
        end
        default: ;
      endcase
    endfunction

    function void rounds_die(int s, bit outbound, acb_msg_t m);
      acb_txn_t txn;
      longint la;
      if (s != round_home) return;
      txn = acb_txn_t'(m.txn);
      la = longint'(m.addr);
      if (outbound && m.opcode inside {OP_RD_SHARED, OP_RD_UNIQUE}) begin
        open_read[int'(m.txn)] = new_round(la, ROUND_READ);
      end else if (outbound && m.opcode inside {OP_WB_DIRTY, OP_WB_CLEAN}) begin
        if (open_eviction.exists(la) || txn.unit == UNIT_SNP) begin
          if (!open_eviction.exists(la)) open_eviction[la] = new_round(la, ROUND_EVICTION);
          eviction_writeback[int'(m.txn)] = la;
        end
      end else if (!outbound && m.opcode == OP_COMP && eviction_writeback.exists(int'(m.txn))) begin
        la = eviction_writeback[int'(m.txn)];
        eviction_writeback.delete(int'(m.txn));
        if (open_eviction.exists(la)) begin
          round_end[open_eviction[la]] = now;
          open_eviction.delete(la);
        end
      end
    endfunction

    function void rounds_report();
      int histogram[int];
      foreach (request_rounds[i]) begin
        if (histogram.exists(request_rounds[i])) histogram[request_rounds[i]]++;
        else histogram[request_rounds[i]] = 1;
      end
      foreach (histogram[r]) $display("[test] %0d peer requests completed within %0d rounds", histogram[r], r);
      $display("FIGURE max rounds %0d", worst_rounds);
      if (request_rounds.size() == 0) env.sb.fail("no peer request reached the round home");
      foreach (open_read[txn]) begin
        $display("[test] read round open since cycle %0d, home entry %h", round_start[open_read[txn]], txn);
      end
      if (open_read.size() != 0 || open_writeback.size() != 0 || open_eviction.size() != 0) begin
        env.sb.fail($sformatf("rounds still open: %0d reads, %0d writebacks, %0d evictions", open_read.size(),
                              open_writeback.size(), open_eviction.size()));
      end
    endfunction

    function int eviction_rounds(longint la);
      int count;
      count = 0;
      if (!line_rounds.exists(la)) return 0;
      for (int i = 0; i < line_rounds[la].size(); i++) count += round_kind[line_rounds[la][i]] == ROUND_EVICTION;
      return count;
    endfunction

    // One requester entry per slice toward the home makes the peers retry, and the other lines of the
    // hot line's snoop-filter set evict its record.
    task automatic four_rounds_random();
      longint pool[$];
      longint hot;
      int ops;
      if (!$value$plusargs("HOME=%d", round_home)) round_home = 0;
      ops = cfg.ops_per_agent;
      hot = set_line(round_home, 3, 0);
      for (int k = 0; k < 4; k++) pool.push_back(hot);
      for (int k = 1; k < cfg.sf_ways + 3; k++) pool.push_back(set_line(round_home, 3, k));
      for (int s = 0; s < n; s++) begin
        env.die[s].cd.lines = pool;
        if (s != round_home) env.apb_write(s, REG_RT_QUOTA + 8 * peer_index(s, round_home), quota_value(1, 1));
      end
      // an agent with a retried request sends nothing else to that home and slice, so it has one at a time
      cfg.num_agents = 8;
      cfg.agent_outstanding = 1;
      cfg.store_pct = 40;
      cfg.evict_pct = 15;
      cfg.dev_read_pct = 0;
      cfg.dev_write_pct = 0;
      cfg.silent_drop_pct = 30;
      cfg.hn_exclusive_pct = 50;
      cfg.hn_snp_inv_pct = 30;
      // An owner in O that sends RD_UNIQUE is not snooped and gets the HN's stale data, which the
      // caching domain installs, so owners upgrade with CLEAN_UNIQUE here.
      cfg.rd_unique_upgrade_pct = 0;
      cfg.snoop_delay_max = 8;
      cfg.ack_delay_max = 8;
      env.traffic(ops);
      env.drain();
      rounds_report();
      $display("[test] hot line %h: %0d rounds, %0d of them evictions", hot, line_rounds[hot].size(),
               eviction_rounds(hot));
      if (env.sb.retries == 0) env.sb.fail("no request was retried");
      if (env.sb.hn_snoops == 0) env.sb.fail("no HN snoop of the bridge");
      if (eviction_rounds(hot) == 0) env.sb.fail("the hot line was never evicted");
    endtask

    // B holds X past its grant while C and D park on it, an eviction of X is created behind them and the
    // HN snoops X.
    task automatic dr13();
      if (!$value$plusargs("HOME=%d", round_home)) round_home = 0;
      cfg.silent_drop_pct = 100;
      for (int pass = 0; pass < 6; pass++) begin
        longint x;
        acb_hold ack;
        int b;
        int c;
        int d;
        int done;
        longint parked_done[$];
        x = set_line(round_home, 12 + pass, 0);
        b = peer(round_home, pass % (n - 1));
        c = peer(round_home, (pass + 1) % (n - 1));
        d = peer(round_home, (pass + 2) % (n - 1));
        ack = env.die[b].port.hold(CH_RSP, OP_ACK, x);
        done = 0;
        fork
          begin
            op(b, OP_STORE, x, 2);
            done++;
          end
        join_none
        for (int k = 0; k < 2000 && !ack.caught; k++) env.wait_cycles(1);
        if (!ack.caught) env.sb.fail($sformatf("pass %0d: the ACK of s%0d for %h never came", pass, b, x));

        // parked reads
        fork
          begin
            op(c, pass % 2 == 0 ? OP_STORE : OP_LOAD, x, 3);
            done++;
          end
        join_none
        env.wait_cycles(200);
        if (d != c) begin
          fork
            begin
              op(d, OP_LOAD, x, 4);
              done++;
            end
          join_none
          env.wait_cycles(200);
        end else begin
          done++;
        end

        // eviction and HN snoop
        for (int k = 1; k <= 2 * cfg.sf_ways; k++) op(b, OP_LOAD, set_line(round_home, 12 + pass, k), 5 + k % 8);
        fork
          begin
            op(round_home, OP_STORE, x, 6);
            done++;
          end
        join_none
        env.wait_cycles(300);
        env.die[b].port.release_hold(ack);
        for (int k = 0; k < 20000 && done < 4; k++) env.wait_cycles(1);
        if (done < 4) env.sb.fail($sformatf("pass %0d: requests on %h still open", pass, x));
        env.drain();

        // eviction after the parked reads
        parked_done = completed_at[x];
        for (int i = 0; i < line_rounds[x].size(); i++) begin
          int id;
          id = line_rounds[x][i];
          if (round_kind[id] != ROUND_EVICTION) continue;
          if (parked_done.size() < 3 || round_start[id] < parked_done[1] || round_start[id] < parked_done[2]) begin
            env.sb.fail($sformatf("pass %0d: eviction of %h began at cycle %0d, ahead of a parked read", pass, x,
                                  round_start[id]));
          end
        end
        if (eviction_rounds(x) == 0) env.sb.fail($sformatf("pass %0d: %h was not evicted", pass, x));
        $display("[test] pass %0d: %h had %0d rounds, %0d of them evictions", pass, x, line_rounds[x].size(),
                 eviction_rounds(x));
      end
      rounds_report();
    endtask

    task automatic four_rounds();
      if (name == "dr13") dr13();
      else four_rounds_random();
    endtask

    // requests of the watched lines as each requester's link carried them, and the first
    // requester other than the blocker that each line's next round went to
    int order_home;
    int order_blocker;
    bit order_watch[longint];
    longint order_lines[int][$];
    int round_winner[longint];

    function void slice_order_link(int src, int dst, acb_msg_t m);
      longint la;
      la = longint'(m.addr);
      if (!order_watch.exists(la)) return;
      if (dst == order_home && src != order_blocker && m.opcode == OP_WR_DEVICE) order_lines[src].push_back(la);
      if (src == order_home && dst != order_blocker && m.opcode == OP_WR_GO && !round_winner.exists(la)) begin
        round_winner[la] = dst;
      end
    endfunction

    // Two lines of different slices are each held by a blocker's write at the HN while peers P
    // and Q write both, P first to one line and Q first to the other. Each peer's requests take
    // their stamps in the order of its link, so a peer that loses the line it asked for first
    // cannot win the other.
    task automatic peer_order_slices();
      int home;
      int p;
      int q;
      int crosswise;
      int outcomes[string];
      home = 0;
      p = 1;
      q = 2;
      order_home = home;
      order_blocker = 3;
      crosswise = 0;
      env.add_device_ranges(8);
      env.configure();
      for (int trial = 0; trial < 24; trial++) begin
        longint x;
        longint y;
        longint first;
        longint second;
        acb_hold hold_x;
        acb_hold hold_y;
        int gap;
        int done;
        string outcome;
        x = ord_line(home, 1, trial % 8, 4 * (trial / 8));
        y = x + 1;
        if (slice_of(x[LINE_ADDR_W-1:0]) == slice_of(y[LINE_ADDR_W-1:0])) env.sb.fail("the two lines share a slice");
        order_watch.delete();
        order_lines.delete();
        order_lines[p] = {};
        order_lines[q] = {};
        round_winner.delete();
        order_watch[x] = 1;
        order_watch[y] = 1;
        done = 0;

        // blocker rounds held at the HN
        hold_x = hold_at_hn(home, x);
        hold_y = hold_at_hn(home, y);
        fork
          begin
            op(order_blocker, OP_DEV_WRITE, x, 1);
            done++;
          end
          begin
            op(order_blocker, OP_DEV_WRITE, y, 2);
            done++;
          end
        join_none
        for (int c = 0; c < 2000 && !(hold_x.caught && hold_y.caught); c++) env.wait_cycles(1);
        if (!(hold_x.caught && hold_y.caught)) env.sb.fail($sformatf("trial %0d: blocker writes never reached the HN", trial));

        // P writes x then y, Q writes y then x, Q starting gap cycles after P
        gap = int'($urandom % 17) - 8;
        fork
          automatic longint line_x = x;
          automatic longint line_y = y;
          automatic int p_delay = gap < 0 ? -gap : 0;
          automatic int q_delay = gap > 0 ? gap : 0;
          begin
            env.wait_cycles(p_delay);
            op(p, OP_DEV_WRITE, line_x, 1);
            done++;
          end
          begin
            env.wait_cycles(p_delay + 1);
            op(p, OP_DEV_WRITE, line_y, 2);
            done++;
          end
          begin
            env.wait_cycles(q_delay);
            op(q, OP_DEV_WRITE, line_y, 1);
            done++;
          end
          begin
            env.wait_cycles(q_delay + 1);
            op(q, OP_DEV_WRITE, line_x, 2);
            done++;
          end
        join_none
        for (int c = 0; c < 2000 && (order_lines[p].size() < 2 || order_lines[q].size() < 2); c++) env.wait_cycles(1);
        if (order_lines[p].size() != 2 || order_lines[q].size() != 2) begin
          env.sb.fail($sformatf("trial %0d: %0d and %0d requests of P and Q seen on their links, expected 2 each", trial,
                                order_lines[p].size(), order_lines[q].size()));
          return;
        end

        // every request has reached its sequencer well before the blockers end
        env.wait_cycles(300);
        env.die[home].port.release_hold(hold_x);
        env.die[home].port.release_hold(hold_y);
        for (int c = 0; c < 4000 && done < 6; c++) env.wait_cycles(1);
        if (done < 6) begin
          env.sb.fail($sformatf("trial %0d: %0d of 6 writes done", trial, done));
          return;
        end

        first = order_lines[p][0];
        second = order_lines[p][1];
        if (!round_winner.exists(first) || !round_winner.exists(second)) begin
          env.sb.fail($sformatf("trial %0d: no WR_GO to P or Q seen for both lines", trial));
          continue;
        end
        if (order_lines[q][0] != second || order_lines[q][1] != first) continue;
        crosswise++;
        outcome = {round_winner[first] == p ? "P" : "Q", round_winner[second] == p ? "P" : "Q"};
        if (outcomes.exists(outcome)) outcomes[outcome]++;
        else outcomes[outcome] = 1;
        if (round_winner[first] == q && round_winner[second] == p) begin
          env.sb.fail($sformatf("trial %0d (gap %0d): s%0d sent %h then %h, s%0d sent them the other way, and the home gave %h to s%0d first and %h to s%0d first",
                                trial, gap, p, first, second, q, first, q, second, p));
        end
      end
      foreach (outcomes[o]) $display("[test] crosswise trials with first rounds %s (P's first line, P's second line): %0d", o,
                                     outcomes[o]);
      $display("[test] %0d of 24 trials crosswise on the links", crosswise);
      if (crosswise < 8) env.sb.fail($sformatf("only %0d of 24 trials had the two peers' requests crosswise", crosswise));
    endtask
