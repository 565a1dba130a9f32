module acb_sf_vb
  import acb_pkg::*;
#(
    parameter  int unsigned DEPTH   = SF_VB_DEPTH,
    parameter  int unsigned PORTS   = 2,
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // writes of stage 3, at most one port per entry
    input logic        [PORTS-1:0]                  write_i,
    input logic        [PORTS-1:0]                  write_insert_i,
    input logic        [PORTS-1:0][      DEPTH-1:0] write_target_i,
    input logic        [PORTS-1:0]                  write_valid_i,
    input logic        [PORTS-1:0][LINE_ADDR_W-1:0] write_addr_i,
    input acb_sf_rec_t [PORTS-1:0]                  write_rec_i,
    // an insertion whose record lists a held peer
    input logic        [PORTS-1:0]                  write_held_i,

    // entries that hold each request's line once this cycle's writes are done
    input  logic [PORTS-1:0][LINE_ADDR_W-1:0] lookup_addr_i,
    output logic [PORTS-1:0][      DEPTH-1:0] lookup_hit_o,

    // free entry of the buffer as it is in this cycle
    output logic                      room_o,
    output logic        [INDEX_W-1:0] free_index_o,
    output logic        [  DEPTH-1:0] free_onehot_o,
    output logic        [  DEPTH-1:0] valid_o,
    output acb_sf_rec_t [  DEPTH-1:0] rec_o,

    // records of held evictions fill their share, as of the writes of the last cycle
    output logic share_full_o
);

  `include "acb_assert.svh"

  logic        [DEPTH-1:0]                  valid_q;
  logic        [DEPTH-1:0][LINE_ADDR_W-1:0] addr_q;
  acb_sf_rec_t [DEPTH-1:0]                  rec_q;
  logic        [DEPTH-1:0]                  written;
  logic        [DEPTH-1:0]                  valid_d;

  always_comb begin
    written = '0;
    valid_d = valid_q;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (write_i[port]) begin
        written = written | write_target_i[port];
      end
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (write_i[port] && write_target_i[port][entry]) begin
          valid_d[entry] = write_valid_i[port];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (write_i[port] && write_target_i[port][entry]) begin
          addr_q[entry] <= write_addr_i[port];
          rec_q[entry]  <= write_rec_i[port];
        end
      end
    end
  end

  assign valid_o = valid_q;
  assign rec_o   = rec_q;

  // held records, counted up as they enter and down as their evictions free them
  localparam int unsigned HELD_W = $clog2(DEPTH + 1);

  logic [ DEPTH-1:0] held_q;
  logic [ DEPTH-1:0] held_d;
  logic [HELD_W-1:0] held_count_q;
  logic [HELD_W-1:0] held_count_d;
  logic              share_full_q;

  always_comb begin
    held_d       = held_q;
    held_count_d = held_count_q;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (write_i[port] && write_target_i[port][entry]) begin
          if (write_insert_i[port]) begin
            held_d[entry] = write_held_i[port];
          end else if (!write_valid_i[port]) begin
            held_d[entry] = 1'b0;
          end
        end
      end
      if (write_i[port] && write_insert_i[port] && write_held_i[port]) begin
        held_count_d = held_count_d + 1'b1;
      end
      if (write_i[port] && !write_insert_i[port] && !write_valid_i[port]
          && ((write_target_i[port] & held_q) != '0)) begin
        held_count_d = held_count_d - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_count_q <= '0;
      share_full_q <= 1'b0;
    end else begin
      held_q       <= held_d;
      held_count_q <= held_count_d;
      share_full_q <= (held_count_d >= HELD_W'(SF_VB_HELD));
    end
  end

  assign share_full_o = share_full_q;

  // The free entry is searched in the next state of the valid bits, one find-first per group of
  // 64, and the group is picked from registers in the cycle that uses it.
  logic [INDEX_W-1:0] free_index;

  acb_find_first_pipe #(
      .N    (DEPTH),
      .GROUP(64)
  ) u_free (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (~valid_d),
      .found_o(room_o),
      .index_o(free_index)
  );

  assign free_index_o  = free_index;
  assign free_onehot_o = room_o ? (DEPTH'(1) << free_index) : '0;

  // one compare per entry and per write, merged per entry
  logic [PORTS-1:0][DEPTH-1:0] match;
  logic [PORTS-1:0][PORTS-1:0] write_hit;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        match[port][entry] = valid_q[entry] && (addr_q[entry] == lookup_addr_i[port]);
      end
      for (int unsigned other = 0; other < PORTS; other++) begin
        write_hit[port][other] = write_valid_i[other]
                                 && (write_addr_i[other] == lookup_addr_i[port]);
      end
      lookup_hit_o[port] = match[port] & ~written;
      for (int unsigned other = 0; other < PORTS; other++) begin
        if (write_i[other] && write_hit[port][other]) begin
          lookup_hit_o[port] = lookup_hit_o[port] | write_target_i[other];
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic vb_clash;
  logic write_clash;
  logic started_q;

  // the free search takes one cycle after reset to see the empty buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // Lines stay distinct when every insertion brings a new line and other writes keep theirs,
  // which costs one compare per entry instead of one per pair.
  always_comb begin
    vb_clash = 1'b0;
    write_clash = 1'b0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (write_i[port] && write_insert_i[port] && valid_q[entry]
            && (addr_q[entry] == write_addr_i[port])) begin
          vb_clash = 1'b1;
        end
        if (write_i[port] && !write_insert_i[port] && write_target_i[port][entry]
            && write_valid_i[port] && (addr_q[entry] != write_addr_i[port])) begin
          vb_clash = 1'b1;
        end
      end
      for (int unsigned other = port + 1; other < PORTS; other++) begin
        if (write_i[port] && write_i[other]
            && ((write_target_i[port] & write_target_i[other]) != '0)) begin
          write_clash = 1'b1;
        end
      end
    end
  end

  `ACB_ASSERT(vb_lines_distinct, !vb_clash)
  `ACB_ASSERT(vb_writes_disjoint, !write_clash)
  `ACB_ASSERT(insert_into_free_entry,
              (write_i & write_insert_i) != '0 |-> room_o && !valid_q[free_index])
  `ACB_ASSERT(room_exact, started_q |-> room_o == (valid_q != '1))
  `ACB_ASSERT(held_only_valid, (held_q & ~valid_q) == '0)
  `ACB_ASSERT(held_count_exact, held_count_q == HELD_W'($countones(held_q)))
  `ACB_ASSERT(held_within_share, held_count_q <= HELD_W'(SF_VB_HELD))
  `ACB_ASSERT(held_insert_with_room,
              (write_i & write_insert_i & write_held_i) != '0 |-> !share_full_q)
`endif

endmodule
