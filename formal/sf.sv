module fv_sf
  import acb_pkg::*;
#(
    parameter int unsigned SF_ENTRIES = 64,
    parameter int unsigned SF_WAYS = 4,
    parameter int unsigned VB_DEPTH = 2,
    // lines used, all in one bank and set
    parameter int unsigned LINES = 6,
    // 1: requests may come during the sweep after reset
    parameter bit EARLY = 0,
    localparam int unsigned PORTS = 2,
    localparam int unsigned LINE_W = $clog2(LINES)
) (
    input logic                                clk_i,
    input logic        [PORTS-1:0]             req_valid_i,
    input acb_sf_op_e  [PORTS-1:0]             req_op_i,
    input logic        [PORTS-1:0][LINE_W-1:0] req_line_i,
    input acb_sf_rec_t [PORTS-1:0]             req_rec_i,
    // the engine's lookup or free of a buffered line comes under the eviction's id
    input logic        [PORTS-1:0]             req_evict_i
);

  localparam int unsigned SETS = SF_ENTRIES / (SF_BANKS * SF_WAYS);
  localparam int unsigned LOW_W = SLICE_W + $clog2(SF_BANKS_PER_SLICE) + $clog2(SETS);

  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) reset_q <= 1'b0;
  assign rst_ni = !reset_q;

  // line i: tag bit 0 from i[0], upper tag bits from the rest, bank and set 0
  function automatic logic [LINE_ADDR_W-1:0] line_addr(input logic [LINE_W-1:0] line);
    return (LINE_ADDR_W'(line >> 1) << LOW_W) | LINE_ADDR_W'(line[0]);
  endfunction

  logic        [PORTS-1:0]                  ready;
  logic        [PORTS-1:0][LINE_ADDR_W-1:0] req_addr;
  logic        [PORTS-1:0][    SF_ID_W-1:0] req_id;
  logic        [PORTS-1:0]                  rsp_valid;
  logic        [PORTS-1:0][    SF_ID_W-1:0] rsp_id;
  logic        [PORTS-1:0]                  rsp_hit;
  logic        [PORTS-1:0]                  rsp_retry;
  logic                                     evict_valid;
  logic        [LINE_ADDR_W-1:0]            evict_addr;
  logic        [       $clog2(VB_DEPTH)-1:0] evict_index;

  // ids below LINES name a line, and LINES + k the eviction of buffer entry k
  logic [LINES-1:0][$clog2(VB_DEPTH)-1:0] line_entry_q;
  logic [VB_DEPTH-1:0][LINE_W-1:0]        entry_line_q;
  logic [PORTS-1:0][LINE_W-1:0]           rsp_line;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      req_addr[port] = line_addr(req_line_i[port]);
      req_id[port]   = req_evict_i[port] ? SF_ID_W'(LINES + 32'(line_entry_q[req_line_i[port]]))
                                         : SF_ID_W'(req_line_i[port]);
      rsp_line[port] = (32'(rsp_id[port]) >= LINES) ? entry_line_q[32'(rsp_id[port]) - LINES]
                                                    : LINE_W'(rsp_id[port]);
    end
  end

  acb_sf #(
      .NUM_SOCKETS(2),
      .SF_ENTRIES (SF_ENTRIES),
      .SF_WAYS    (SF_WAYS),
      .VB_DEPTH   (VB_DEPTH),
      .PORTS        (PORTS),
      .PIN_IDS      (LINES),
      .EVICT_ID_BASE(LINES)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sweep_done_o    (),
      .hold_i          ('0),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (ready),
      .req_op_i        (req_op_i),
      .req_addr_i      (req_addr),
      .req_rec_i       (req_rec_i),
      .req_id_i        (req_id),
      .rsp_valid_o     (rsp_valid),
      .rsp_id_o        (rsp_id),
      .rsp_hit_o       (rsp_hit),
      .rsp_retry_o     (rsp_retry),
      .rsp_rec_o       (),
      .evict_valid_o   (evict_valid),
      .evict_addr_o    (evict_addr),
      .evict_rec_o     (),
      .evict_vb_index_o(evict_index),
      .vb_busy_o       ()
  );

  // Reference: a line has a record from its allocation to its victim-buffer free. A port-0
  // allocation pins its line unless the set would have no unpinned way left, and the port-0 update
  // of the line clears the pin. No other update reaches a pinned line.
  logic       [LINES-1:0]             recorded_q;
  logic       [LINES-1:0]             pinned_q;
  logic       [LINES-1:0]             pinned_d;
  logic       [LINES-1:0]             buffered_q;
  logic       [LINES-1:0]             busy_q;
  logic       [LINES-1:0]             emptying_q;
  acb_sf_op_e [LINES-1:0]             op_q;
  logic       [PORTS-1:0]             accept;
  logic       [PORTS-1:0]             waiting_q;
  acb_sf_op_e [PORTS-1:0]             waiting_op_q;
  logic       [PORTS-1:0][LINE_W-1:0] waiting_line_q;
  logic       [PORTS-1:0]             waiting_evict_q;

  assign accept = req_valid_i & ready;

  function automatic int unsigned pin_count(input logic [LINES-1:0] pins);
    int unsigned count;
    count = 0;
    for (int unsigned line = 0; line < LINES; line++) begin
      count += 32'(pins[line]);
    end
    return count;
  endfunction

  // every line shares one set, so at most one response comes per cycle
  always_comb begin
    pinned_d = pinned_q;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (rsp_valid[port] && (32'(rsp_id[port]) < LINES) && (port == 0)) begin
        if ((op_q[rsp_line[port]] == SF_OP_ALLOC) && !rsp_retry[port]
            && (pin_count(pinned_q) < SF_WAYS - 1)) begin
          pinned_d[rsp_line[port]] = 1'b1;
        end
        if (op_q[rsp_line[port]] == SF_OP_UPDATE) begin
          pinned_d[rsp_line[port]] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      recorded_q <= '0;
      pinned_q   <= '0;
      buffered_q <= '0;
      busy_q     <= '0;
      waiting_q  <= '0;
    end else begin
      waiting_q      <= req_valid_i & ~ready;
      pinned_q       <= pinned_d;
      waiting_op_q   <= req_op_i;
      waiting_line_q <= req_line_i;
      waiting_evict_q <= req_evict_i;
      if (evict_valid) begin
        for (int unsigned line = 0; line < LINES; line++) begin
          if (evict_addr == line_addr(LINE_W'(line))) begin
            buffered_q[line]          <= 1'b1;
            line_entry_q[line]        <= evict_index;
            entry_line_q[evict_index] <= LINE_W'(line);
          end
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (rsp_valid[port]) begin
          busy_q[rsp_line[port]] <= 1'b0;
          if ((op_q[rsp_line[port]] == SF_OP_ALLOC) && !rsp_retry[port]) begin
            recorded_q[rsp_line[port]] <= 1'b1;
          end
          // an update to an empty record drops it from its way, but a buffered one stays
          if ((op_q[rsp_line[port]] == SF_OP_UPDATE) && emptying_q[rsp_line[port]]
              && !buffered_q[rsp_line[port]] && (!pinned_q[rsp_line[port]] || (port == 0))) begin
            recorded_q[rsp_line[port]] <= 1'b0;
          end
          if (op_q[rsp_line[port]] == SF_OP_VB_FREE) begin
            recorded_q[rsp_line[port]] <= 1'b0;
            buffered_q[rsp_line[port]] <= 1'b0;
          end
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (accept[port]) begin
          busy_q[req_line_i[port]]     <= 1'b1;
          op_q[req_line_i[port]]       <= req_op_i[port];
          emptying_q[req_line_i[port]] <= (req_rec_i[port].present == '0)
                                        && (req_rec_i[port].bridge_state == ST_I);
        end
      end
    end
  end

  // stage-2 hits of every port
  logic [PORTS-1:0][ SF_WAYS-1:0] way_hit;
  logic [PORTS-1:0][VB_DEPTH-1:0] vb_hit;
  logic [PORTS-1:0]               found_vb;

  assign way_hit[0]  = u_dut.gen_port[0].u_port.s2_way_hit;
  assign vb_hit[0]   = u_dut.gen_port[0].u_port.s2_vb_hit;
  assign found_vb[0] = u_dut.gen_port[0].u_port.s2_found_vb;
  assign way_hit[1]  = u_dut.gen_port[1].u_port.s2_way_hit;
  assign vb_hit[1]   = u_dut.gen_port[1].u_port.s2_vb_hit;
  assign found_vb[1] = u_dut.gen_port[1].u_port.s2_found_vb;

  always_comb begin
    if (rst_ni) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (req_valid_i[port]) begin
          assume (32'(req_line_i[port]) < LINES);
          assume (!busy_q[req_line_i[port]]);
          assume ((req_op_i[port] != SF_OP_ALLOC)
                  || ((port == 0) && !recorded_q[req_line_i[port]]));
          assume ((req_op_i[port] != SF_OP_UPDATE) || recorded_q[req_line_i[port]]);
          assume ((req_op_i[port] != SF_OP_VB_FREE) || buffered_q[req_line_i[port]]);
          assume ((port == 0) || (req_op_i[port] != SF_OP_UPDATE) || !pinned_q[req_line_i[port]]);
          assume (!req_evict_i[port] || ((port != 0) && buffered_q[req_line_i[port]]
                  && (req_op_i[port] inside {SF_OP_LOOKUP, SF_OP_VB_FREE})));
        end
        if (waiting_q[port]) begin
          assume (req_valid_i[port] && (req_op_i[port] == waiting_op_q[port])
                  && (req_line_i[port] == waiting_line_q[port])
                  && (req_evict_i[port] == waiting_evict_q[port]));
        end
      end
      assume (!(req_valid_i[0] && req_valid_i[1] && (req_line_i[0] == req_line_i[1])));
      assume (EARLY || u_dut.sweep_done_q || (req_valid_i == '0));

      // a record sits in exactly one place: a lookup finds it once, and only while it exists
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (rsp_valid[port] && (op_q[rsp_line[port]] == SF_OP_LOOKUP)) begin
          assert (rsp_hit[port] == recorded_q[rsp_line[port]]);
        end
      end
      // a pin is never a victim, a set keeps an unpinned way, and the pin table matches
      if (evict_valid) begin
        for (int unsigned line = 0; line < LINES; line++) begin
          if (evict_addr == line_addr(LINE_W'(line))) begin
            assert (!pinned_q[line]);
          end
        end
      end
      assert (pin_count(pinned_q) < SF_WAYS);
      for (int unsigned line = 0; line < LINES; line++) begin
        if (!busy_q[line]) begin
          assert (u_dut.pin_valid_q[line] == pinned_q[line]);
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (u_dut.s2_valid[port]) begin
          assert ((way_hit[port] == '0) || !found_vb[port]);
          assert ((way_hit[port] & (way_hit[port] - 1'b1)) == '0);
          assert ((vb_hit[port] & (vb_hit[port] - 1'b1)) == '0);
          assert (found_vb[port] == (vb_hit[port] != '0));
        end
      end
    end
  end

  // the depth reaches a lookup that finds an evicted record, a read's update without a read and an
  // eviction's lookup without a read
  logic evicted_found_q;
  logic blind_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      blind_seen_q <= 1'b0;
    end else if (u_dut.gen_port[0].u_port.s2_valid_q && u_dut.gen_port[0].u_port.s2_pin_q) begin
      blind_seen_q <= 1'b1;
    end
  end


  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evicted_found_q <= 1'b0;
    end else if (rsp_valid[1] && rsp_hit[1] && buffered_q[rsp_line[1]]) begin
      evicted_found_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (evicted_found_q);
      cover (blind_seen_q);
      cover (accept[1] && req_evict_i[1] && (req_op_i[1] == SF_OP_LOOKUP));
    end
  end

endmodule
