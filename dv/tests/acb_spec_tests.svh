    task automatic spec_test();
      case (name)
        "registers": registers();
        "flood": flood();
        "four_rounds", "dr13": four_rounds();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

    // register map
    localparam int REG_ID = 'h000;
    localparam int REG_CONFIG = 'h004;
    localparam int REG_STATUS = 'h008;
    localparam int REG_CTRL = 'h00C;
    localparam int REG_ROUTE_SHIFT = 'h010;
    localparam int REG_ROUTE_INTLV = 'h014;
    localparam int REG_RANGE = 'h100;
    localparam int REG_HT_QUOTA = 'h200;
    localparam int REG_RT_QUOTA = 'h204;
    localparam int REG_WEIGHT = 'h240;
    localparam int REG_FLITS = 'h300;
    localparam int REG_DATA_FLITS = 'h304;
    localparam int REG_ROUTE_ERRS = 'h330;

    // one APB4 access with its own strobes and protection, checked for one wait state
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

    task automatic reg_expect(int s, int addr, logic [31:0] mask, logic [31:0] want, string what);
      logic [31:0] data;
      reg_read(s, addr, data);
      if ((data & mask) !== (want & mask)) begin
        env.sb.fail($sformatf("s%0d %s (%h): read %h, expected %h under mask %h", s, what, addr, data, want, mask));
      end
    endtask

    // a write that must be taken, or refused with pslverr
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
      return depth / 2 / (2 * (n - 1));
    endfunction

    function int quota_cap(int depth);
      return depth / 2 - (n - 2) * quota_floor(depth);
    endfunction

    // flits each port has sent since the link windows opened, as seen by the link model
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

    task automatic check_flit_counters(logic [31:0] flits_before[], logic [31:0] data_before[], string step);
      for (int s = 0; s < n; s++) begin
        for (int p = 0; p < n - 1; p++) begin
          logic [31:0] flits;
          logic [31:0] data;
          reg_read(s, REG_FLITS + 8 * p, flits);
          reg_read(s, REG_DATA_FLITS + 8 * p, data);
          if (flits - flits_before[s*(n-1)+p] != 32'(link_flits(s, p, 0)) ||
              data - data_before[s*(n-1)+p] != 32'(link_flits(s, p, 1))) begin
            env.sb.fail($sformatf("%s: s%0d link %0d counted %0d flits and %0d data flits, the link saw %0d and %0d",
                                  step, s, p, flits - flits_before[s*(n-1)+p], data - data_before[s*(n-1)+p],
                                  link_flits(s, p, 0), link_flits(s, p, 1)));
          end
          $display("[test] %s: s%0d link %0d sent %0d flits, %0d of them data", step, s, p,
                   flits - flits_before[s*(n-1)+p], data - data_before[s*(n-1)+p]);
        end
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

    task automatic reset_values(int s);
      reg_expect(s, REG_ID, '1, 32'h0ACB_0001, "ID");
      reg_expect(s, REG_CONFIG, '1, config_value(s), "CONFIG");
      reg_expect(s, REG_STATUS, 32'h3, 32'h1, "STATUS");
      reg_expect(s, REG_CTRL, 32'h1, 32'h0, "CTRL");
      reg_expect(s, REG_ROUTE_SHIFT, 32'h3F, 32'h0, "ROUTE_SHIFT");
      reg_expect(s, REG_ROUTE_INTLV, '1, intlv_reset(), "ROUTE_INTLV");
      for (int i = 0; i < ROUTE_RANGES; i++) begin
        reg_expect(s, REG_RANGE + 16 * i, '1, '0, $sformatf("RANGE_%0d_BASE", i));
        reg_expect(s, REG_RANGE + 16 * i + 4, '1, '0, $sformatf("RANGE_%0d_LIMIT", i));
        reg_expect(s, REG_RANGE + 16 * i + 8, 32'h303, '0, $sformatf("RANGE_%0d_HI", i));
        reg_expect(s, REG_RANGE + 16 * i + 12, 32'h33, '0, $sformatf("RANGE_%0d_CTRL", i));
      end
      for (int p = 0; p < n - 1; p++) begin
        reg_expect(s, REG_HT_QUOTA + 8 * p, 32'h01FF_01FF, quota_value(quota_floor(cfg.ht_depth), quota_cap(cfg.ht_depth)),
                   $sformatf("HT_QUOTA_%0d", p));
        reg_expect(s, REG_RT_QUOTA + 8 * p, 32'h01FF_01FF, quota_value(quota_floor(cfg.rt_depth), quota_cap(cfg.rt_depth)),
                   $sformatf("RT_QUOTA_%0d", p));
        reg_expect(s, REG_WEIGHT + 4 * p, 32'hF, 32'h1, $sformatf("WEIGHT_%0d", p));
      end
      reg_expect(s, REG_ROUTE_ERRS, '1, '0, "ROUTE_ERRS");
      if (die_vif[s].irq !== 1'b0) env.sb.fail($sformatf("s%0d: irq_o %b after reset", s, die_vif[s].irq));
    endtask

    // addresses no register answers at, for this socket count
    function void unmapped(ref int list[$]);
      list = '{'h018, 'h020, 'h0FC, 'h100 + 16 * ROUTE_RANGES, 'h1FC, 'h200 + 8 * (n - 1), 'h204 + 8 * (n - 1), 'h220,
               'h240 + 4 * (n - 1), 'h250, 'h300 + 8 * (n - 1), 'h304 + 8 * (n - 1), 'h334, 'h400, 'h800, 'hFFC};
    endfunction

    task automatic registers();
      logic [31:0] flits_before[];
      logic [31:0] data_before[];
      logic [31:0] data;
      int holes[$];
      int read_only[$];
      int errors_made;

      // reset values, with the flits of the credit advertisement counted from reset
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

      read_only = '{REG_ID, REG_CONFIG, REG_STATUS, REG_FLITS, REG_DATA_FLITS, REG_ROUTE_ERRS};
      for (int s = 0; s < n; s++) begin
        int e_ht;
        int e_rt;
        logic [31:0] value;
        e_ht = cfg.ht_depth / 2;
        e_rt = cfg.rt_depth / 2;

        // read-only registers refuse writes and keep their value
        foreach (read_only[i]) begin
          int addr;
          logic [31:0] previous;
          addr = read_only[i];
          reg_read(s, addr, previous);
          reg_write(s, addr, ~previous, 1);
          reg_expect(s, addr, '1, previous, "read-only register after a write");
        end

        // unmapped addresses
        unmapped(holes);
        foreach (holes[i]) begin
          bit err;
          apb_access(s, 0, holes[i], '0, '0, data, err);
          if (!err) env.sb.fail($sformatf("s%0d: read of unmapped %h not refused", s, holes[i]));
          reg_write(s, holes[i], 32'hFFFF_FFFF, 1);
        end

        // CTRL and the recovery flag in STATUS
        reg_write(s, REG_CTRL, 32'h1, 0, 4'b0000);
        reg_expect(s, REG_CTRL, 32'h1, 32'h0, "CTRL after a write without strobes");
        reg_write(s, REG_CTRL, 32'h1, 0, 4'b0001, 3'b111);
        reg_expect(s, REG_CTRL, 32'h1, 32'h1, "CTRL");
        reg_expect(s, REG_STATUS, 32'h3, 32'h3, "STATUS after recovery-done");
        reg_write(s, REG_CTRL, 32'h0, 0);
        reg_expect(s, REG_STATUS, 32'h3, 32'h1, "STATUS after recovery-done cleared");
        reg_write(s, REG_CTRL, 32'h1, 0);

        // route shift: 36 is the largest value taken, and the check sees the merged value
        reg_write(s, REG_ROUTE_SHIFT, 36, 0);
        reg_expect(s, REG_ROUTE_SHIFT, 32'h3F, 36, "ROUTE_SHIFT");
        reg_write(s, REG_ROUTE_SHIFT, 37, 1);
        reg_write(s, REG_ROUTE_SHIFT, 63, 1);
        reg_write(s, REG_ROUTE_SHIFT, 37, 0, 4'b0000);
        reg_expect(s, REG_ROUTE_SHIFT, 32'h3F, 36, "ROUTE_SHIFT after refused writes");
        reg_write(s, REG_ROUTE_SHIFT, 5, 0, 4'b0001);
        reg_expect(s, REG_ROUTE_SHIFT, 32'h3F, 5, "ROUTE_SHIFT");
        reg_write(s, REG_ROUTE_SHIFT, 0, 0);

        // interleave table: entries at or above the socket count are refused
        value = '0;
        for (int i = 0; i < ROUTE_INTLV; i++) value[2*i +: 2] = 2'((i * 7 + s) % n);
        reg_write(s, REG_ROUTE_INTLV, value, 0);
        reg_expect(s, REG_ROUTE_INTLV, '1, value, "ROUTE_INTLV");
        if (n < 4) begin
          logic [31:0] bad;
          bad = value;
          bad[2*9 +: 2] = 2'(n);
          reg_write(s, REG_ROUTE_INTLV, bad, 1);
          bad[2*9 +: 2] = 2'd3;
          reg_write(s, REG_ROUTE_INTLV, bad, 1);
          reg_expect(s, REG_ROUTE_INTLV, '1, value, "ROUTE_INTLV after refused writes");

          // the bad byte is masked off by its strobe, so the merged value is legal
          bad = ~value;
          bad[15:8] = 8'h00;
          reg_write(s, REG_ROUTE_INTLV, bad, 0, 4'b0010);
          reg_expect(s, REG_ROUTE_INTLV, '1, merge(value, bad, 4'b0010), "ROUTE_INTLV after a strobed write");
        end
        reg_write(s, REG_ROUTE_INTLV, intlv_reset(), 0);

        // range entries, every byte lane on its own
        for (int i = 0; i < ROUTE_RANGES; i++) begin
          logic [31:0] base;
          logic [31:0] limit;
          base = $urandom;
          limit = $urandom;
          reg_write(s, REG_RANGE + 16 * i, base, 0);
          reg_write(s, REG_RANGE + 16 * i + 4, limit, 0);
          reg_expect(s, REG_RANGE + 16 * i, '1, base, $sformatf("RANGE_%0d_BASE", i));
          reg_expect(s, REG_RANGE + 16 * i + 4, '1, limit, $sformatf("RANGE_%0d_LIMIT", i));
          for (int b = 0; b < 4; b++) begin
            logic [31:0] next;
            next = $urandom;
            reg_write(s, REG_RANGE + 16 * i, next, 0, 4'(1 << b));
            base = merge(base, next, 4'(1 << b));
            reg_expect(s, REG_RANGE + 16 * i, '1, base, $sformatf("RANGE_%0d_BASE after strobe %0d", i, b));
          end
          reg_write(s, REG_RANGE + 16 * i + 8, 32'h0000_0201, 0);
          reg_expect(s, REG_RANGE + 16 * i + 8, 32'h303, 32'h201, $sformatf("RANGE_%0d_HI", i));
          reg_write(s, REG_RANGE + 16 * i + 8, 32'h0000_0102, 0, 4'b0010);
          reg_expect(s, REG_RANGE + 16 * i + 8, 32'h303, 32'h101, $sformatf("RANGE_%0d_HI after strobe 1", i));

          // an invalid entry with a home past the socket count is still taken
          reg_write(s, REG_RANGE + 16 * i + 12, 32'h0000_0032, 0);
          reg_expect(s, REG_RANGE + 16 * i + 12, 32'h33, 32'h32, $sformatf("RANGE_%0d_CTRL", i));
          reg_write(s, REG_RANGE + 16 * i + 12, 32'h0000_0000, 0, 4'b1110);
          reg_expect(s, REG_RANGE + 16 * i + 12, 32'h33, 32'h32, $sformatf("RANGE_%0d_CTRL after strobes 3 to 1", i));
          reg_write(s, REG_RANGE + 16 * i + 12, 32'h0000_3320, 0, 4'b0001);
          reg_expect(s, REG_RANGE + 16 * i + 12, 32'h33, 32'h20, $sformatf("RANGE_%0d_CTRL after strobe 0", i));
        end
        for (int i = 0; i < ROUTE_RANGES; i++) begin
          for (int r = 0; r < 4; r++) reg_write(s, REG_RANGE + 16 * i + 4 * r, 0, 0);
        end

        // weights keep all four bits
        for (int p = 0; p < n - 1; p++) begin
          for (int w = 0; w < 16; w++) begin
            reg_write(s, REG_WEIGHT + 4 * p, w, 0);
            reg_expect(s, REG_WEIGHT + 4 * p, 32'hF, w, $sformatf("WEIGHT_%0d", p));
          end
          reg_write(s, REG_WEIGHT + 4 * p, 1, 0);
        end

        // quotas of both sides
        quota_checks(s, REG_HT_QUOTA, e_ht, "HT_QUOTA");
        quota_checks(s, REG_RT_QUOTA, e_rt, "RT_QUOTA");
      end

      // flit counters over known traffic, and again after a drain
      env.drain();
      read_flit_counters(flits_before, data_before);
      open_flit_count();
      env.random_lines(32);
      cfg.ops_per_agent = 20;
      env.traffic(cfg.ops_per_agent);
      env.drain();
      check_flit_counters(flits_before, data_before, "after traffic");

      // routing errors count one each and raise the interrupt
      errors_made = 0;
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < n; s++) begin
          reg_expect(s, REG_ROUTE_ERRS, '1, k, "ROUTE_ERRS");
          if (die_vif[s].irq !== (k != 0)) env.sb.fail($sformatf("s%0d: irq_o %b with %0d routing errors", s,
                                                                  die_vif[s].irq, k));
          env.die[s].cd.error_request(3, OP_RD_SHARED, line(s, 70 + k));
        end
        errors_made++;
      end
      for (int s = 0; s < n; s++) begin
        reg_expect(s, REG_ROUTE_ERRS, '1, errors_made, "ROUTE_ERRS");
        reg_write(s, REG_ROUTE_ERRS, 0, 1);
        reg_write(s, REG_CTRL, 1, 0);
        if (die_vif[s].irq !== 1'b1) env.sb.fail($sformatf("s%0d: irq_o cleared by a write", s));
      end

      // only a reset clears the count and the interrupt
      env.system_reset();
      env.wait_ready();
      for (int s = 0; s < n; s++) begin
        reg_expect(s, REG_ROUTE_ERRS, '1, 0, "ROUTE_ERRS after reset");
        if (die_vif[s].irq !== 1'b0) env.sb.fail($sformatf("s%0d: irq_o %b after reset", s, die_vif[s].irq));
      end
      env.configure();
    endtask

    task automatic quota_checks(int s, int base, int entries, string what);
      int floor;
      int cap;
      int addr;
      floor = quota_floor(base == REG_HT_QUOTA ? cfg.ht_depth : cfg.rt_depth);
      cap = quota_cap(base == REG_HT_QUOTA ? cfg.ht_depth : cfg.rt_depth);
      addr = base;

      // legal corners of peer 0, then the three refusals
      reg_write(s, addr, quota_value(floor, floor), 0);
      reg_expect(s, addr, 32'h01FF_01FF, quota_value(floor, floor), $sformatf("%s_0 with cap equal to floor", what));
      reg_write(s, addr, quota_value(floor, entries), 0);
      reg_expect(s, addr, 32'h01FF_01FF, quota_value(floor, entries), $sformatf("%s_0 with cap at E", what));
      reg_write(s, addr, quota_value(floor + 1, floor), 1);
      reg_write(s, addr, quota_value(floor, entries + 1), 1);
      reg_expect(s, addr, 32'h01FF_01FF, quota_value(floor, entries), $sformatf("%s_0 after refused writes", what));

      // the floors may sum to E exactly and not beyond
      reg_write(s, addr, quota_value(entries - (n - 2) * floor, entries), 0);
      reg_expect(s, addr, 32'h01FF_01FF, quota_value(entries - (n - 2) * floor, entries),
                 $sformatf("%s_0 with the floors summing to E", what));
      if (n > 2) begin
        reg_write(s, base + 8, quota_value(floor + 1, cap), 1);
        reg_expect(s, base + 8, 32'h01FF_01FF, quota_value(floor, cap), $sformatf("%s_1 after a refused floor", what));
      end else begin
        reg_write(s, addr, quota_value(entries + 1, entries), 1);
      end

      // the strobed cap byte alone would put the cap below the floor
      reg_write(s, addr, quota_value(0, 1), 1, 4'b0100);
      reg_write(s, addr, quota_value(0, entries - (n - 2) * floor), 0, 4'b0100);
      reg_expect(s, addr, 32'h01FF_01FF, quota_value(entries - (n - 2) * floor, entries - (n - 2) * floor),
                 $sformatf("%s_0 after a strobed cap", what));
      reg_write(s, addr, quota_value(floor, cap), 0);
      reg_expect(s, addr, 32'h01FF_01FF, quota_value(floor, cap), $sformatf("%s_0 restored", what));
    endtask

    task automatic flood();
    endtask

    task automatic four_rounds();
    endtask
