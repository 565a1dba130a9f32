module acb_snp_hold
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_ENTRIES = DEF_HT_DEPTH / NUM_SLICES,
    parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned HT_INDEX_W = $clog2(HT_ENTRIES),
    localparam int unsigned VB_W = $clog2(VB_DEPTH)
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic [NP-1:0] fence_hold_i,

    // a snoop set aside, with the peers and transactions whose hold it waits for
    input  logic                         push_valid_i,
    output logic                         room_o,
    input  acb_opcode_e                  push_opcode_i,
    input  logic        [     TXN_W-1:0] push_txn_i,
    input  logic        [   AGENT_W-1:0] push_agent_i,
    input  logic        [LINE_ADDR_W-1:0] push_addr_i,
    input  logic        [        NP-1:0] push_hold_set_i,
    input  logic        [        NP-1:0] push_wait_peers_i,
    input  logic        [HT_ENTRIES-1:0] push_ht_match_i,
    input  logic        [  VB_DEPTH-1:0] push_evict_match_i,

    // a snoop whose hold has ended, back to the intake
    output logic                         pop_valid_o,
    input  logic                         pop_ready_i,
    output acb_opcode_e                  pop_opcode_o,
    output logic        [     TXN_W-1:0] pop_txn_o,
    output logic        [   AGENT_W-1:0] pop_agent_o,
    output logic        [LINE_ADDR_W-1:0] pop_addr_o,
    output logic        [        NP-1:0] pop_hold_set_o,

    // transactions of the same line, tracked as they come and go
    input logic                   ht_alloc_valid_i,
    input logic [ HT_INDEX_W-1:0] ht_alloc_index_i,
    input logic [LINE_ADDR_W-1:0] ht_alloc_addr_i,
    input logic                   ht_free_valid_i,
    input logic [ HT_INDEX_W-1:0] ht_free_index_i,
    input logic [ HT_ENTRIES-1:0] ht_held_i,
    input logic                   evict_created_i,
    input logic [       VB_W-1:0] evict_index_i,
    input logic [LINE_ADDR_W-1:0] evict_addr_i,
    input logic [   VB_DEPTH-1:0] evict_held_i,

    // new home entries and evictions, a cycle after they are made, with their hold sets
    input logic                   new_alloc_valid_i,
    input logic [LINE_ADDR_W-1:0] new_alloc_addr_i,
    input logic [         NP-1:0] new_alloc_set_i,
    input logic                   new_evict_valid_i,
    input logic [LINE_ADDR_W-1:0] new_evict_addr_i,
    input logic [         NP-1:0] new_evict_set_i,

    // lines with a snoop set aside
    output logic [HT_ENTRIES-1:0] ht_line_held_o,
    output logic [  VB_DEPTH-1:0] evict_line_held_o
);

  `include "acb_assert.svh"

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic        [DEPTH-1:0]                  valid_q;
  logic        [DEPTH-1:0]                  ready_q;
  acb_opcode_e [DEPTH-1:0]                  opcode_q;
  logic        [DEPTH-1:0][      TXN_W-1:0] txn_q;
  logic        [DEPTH-1:0][    AGENT_W-1:0] agent_q;
  logic        [DEPTH-1:0][LINE_ADDR_W-1:0] addr_q;
  logic        [DEPTH-1:0][         NP-1:0] hold_set_q;
  logic        [DEPTH-1:0][         NP-1:0] wait_peers_q;
  logic        [DEPTH-1:0][ HT_ENTRIES-1:0] ht_match_q;
  logic        [DEPTH-1:0][   VB_DEPTH-1:0] evict_match_q;

  // free place and released snoop
  logic               free_found;
  logic [  DEPTH-1:0] free_onehot;
  logic               out_found;
  logic [INDEX_W-1:0] out_index;
  logic [  DEPTH-1:0] out_onehot;
  logic               out_valid_q;
  logic               out_take;

  // unused outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  acb_find_first #(
      .N(DEPTH)
  ) u_free (
      .req_i   (~valid_q),
      .found_o (free_found),
      .index_o (),
      .onehot_o(free_onehot)
  );
  // verilator lint_on PINCONNECTEMPTY

  acb_find_first #(
      .N(DEPTH)
  ) u_out (
      .req_i   (valid_q & ready_q),
      .found_o (out_found),
      .index_o (out_index),
      .onehot_o(out_onehot)
  );

  assign room_o     = free_found;
  assign out_take   = out_found && (!out_valid_q || pop_ready_i);

  // tracker and eviction updates of this cycle
  logic [HT_ENTRIES-1:0] ht_free_mask;
  logic [HT_ENTRIES-1:0] ht_alloc_mask;
  logic [  VB_DEPTH-1:0] evict_mask;

  always_comb begin
    for (int unsigned entry = 0; entry < HT_ENTRIES; entry++) begin
      ht_free_mask[entry]  = ht_free_valid_i && (ht_free_index_i == HT_INDEX_W'(entry));
      ht_alloc_mask[entry] = ht_alloc_valid_i && (ht_alloc_index_i == HT_INDEX_W'(entry));
    end
    for (int unsigned evict = 0; evict < VB_DEPTH; evict++) begin
      evict_mask[evict] = evict_created_i && (evict_index_i == VB_W'(evict));
    end
  end

  // A snoop keeps only the peers that every new transaction of its line also holds for, and
  // one pushed in this cycle is narrowed on its way in.
  logic [DEPTH-1:0][NP-1:0] slot_keep;
  logic [   NP-1:0]         push_keep;

  always_comb begin
    push_keep = '1;
    if (new_alloc_valid_i && (new_alloc_addr_i == push_addr_i)) begin
      push_keep = push_keep & new_alloc_set_i;
    end
    if (new_evict_valid_i && (new_evict_addr_i == push_addr_i)) begin
      push_keep = push_keep & new_evict_set_i;
    end
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      slot_keep[slot] = '1;
      if (new_alloc_valid_i && (new_alloc_addr_i == addr_q[slot])) begin
        slot_keep[slot] = slot_keep[slot] & new_alloc_set_i;
      end
      if (new_evict_valid_i && (new_evict_addr_i == addr_q[slot])) begin
        slot_keep[slot] = slot_keep[slot] & new_evict_set_i;
      end
    end
  end

  // A snoop is released once its own peers are no longer held and no transaction of its line
  // is held. The check is registered, so a release may come a cycle late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        ready_q[slot] <= valid_q[slot] && ((wait_peers_q[slot] & fence_hold_i) == '0)
                         && ((ht_match_q[slot] & ht_held_i) == '0)
                         && ((evict_match_q[slot] & evict_held_i) == '0);
        if (out_take && out_onehot[slot]) begin
          valid_q[slot] <= 1'b0;
          ready_q[slot] <= 1'b0;
        end
        if (push_valid_i && free_onehot[slot]) begin
          valid_q[slot] <= 1'b1;
          ready_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (push_valid_i && free_onehot[slot]) begin
        opcode_q[slot]      <= push_opcode_i;
        txn_q[slot]         <= push_txn_i;
        agent_q[slot]       <= push_agent_i;
        addr_q[slot]        <= push_addr_i;
        hold_set_q[slot]    <= push_hold_set_i & push_keep;
        wait_peers_q[slot]  <= push_wait_peers_i & push_keep;
        ht_match_q[slot]    <= (push_ht_match_i & ~ht_free_mask & ~ht_alloc_mask)
                               | (ht_alloc_mask & {HT_ENTRIES{ht_alloc_addr_i == push_addr_i}});
        evict_match_q[slot] <= (push_evict_match_i & ~evict_mask)
                               | (evict_mask & {VB_DEPTH{evict_addr_i == push_addr_i}});
      end else begin
        hold_set_q[slot]    <= hold_set_q[slot] & slot_keep[slot];
        wait_peers_q[slot]  <= wait_peers_q[slot] & slot_keep[slot];
        ht_match_q[slot]    <= (ht_match_q[slot] & ~ht_free_mask & ~ht_alloc_mask)
                               | (ht_alloc_mask & {HT_ENTRIES{ht_alloc_addr_i == addr_q[slot]}});
        evict_match_q[slot] <= (evict_match_q[slot] & ~evict_mask)
                               | (evict_mask & {VB_DEPTH{evict_addr_i == addr_q[slot]}});
      end
    end
  end

  // output register toward the intake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_take) begin
      out_valid_q <= 1'b1;
    end else if (pop_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_take) begin
      pop_opcode_o   <= opcode_q[out_index];
      pop_txn_o      <= txn_q[out_index];
      pop_agent_o    <= agent_q[out_index];
      pop_addr_o     <= addr_q[out_index];
      pop_hold_set_o <= hold_set_q[out_index];
    end
  end

  assign pop_valid_o = out_valid_q;

  always_comb begin
    ht_line_held_o    = '0;
    evict_line_held_o = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      ht_line_held_o    = ht_line_held_o | (ht_match_q[slot] & {HT_ENTRIES{valid_q[slot]}});
      evict_line_held_o = evict_line_held_o | (evict_match_q[slot] & {VB_DEPTH{valid_q[slot]}});
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(push_with_room, push_valid_i |-> free_found)
  `ACB_ASSERT(pop_held, pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_addr_o))
  `ACB_ASSERT(ready_only_valid, (ready_q & ~valid_q) == '0)
`endif

endmodule
