module acb_snp_prune
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_ENTRIES = DEF_HT_DEPTH / NUM_SLICES,
    parameter int unsigned DIE_ENTRIES = 4,
    parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned HT_INDEX_W = $clog2(HT_ENTRIES),
    localparam int unsigned VB_W = $clog2(VB_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // new home entries and evictions
    input logic                   ht_alloc_valid_i,
    input logic [ HT_INDEX_W-1:0] ht_alloc_index_i,
    input logic [LINE_ADDR_W-1:0] ht_alloc_addr_i,
    input logic                   evict_created_i,
    input logic [       VB_W-1:0] evict_index_i,
    input logic [LINE_ADDR_W-1:0] evict_line_i,
    input logic [         NP-1:0] evict_hold_set_i,

    // transactions already at the home
    input logic [ HT_ENTRIES-1:0][LINE_ADDR_W-1:0] ht_addr_i,
    input logic [ HT_ENTRIES-1:0][         NP-1:0] ht_hold_set_i,
    input logic [   VB_DEPTH-1:0][LINE_ADDR_W-1:0] evict_addr_i,
    input logic [DIE_ENTRIES-1:0][LINE_ADDR_W-1:0] die_addr_i,

    // peers that each transaction keeps in its hold set this cycle
    output logic [ HT_ENTRIES-1:0][NP-1:0] ht_keep_o,
    output logic [   VB_DEPTH-1:0][NP-1:0] evict_keep_o,
    output logic [DIE_ENTRIES-1:0][NP-1:0] die_keep_o,

    // the same events for the hold store, which compares its own lines
    output logic                   alloc_valid_o,
    output logic [LINE_ADDR_W-1:0] alloc_addr_o,
    output logic [         NP-1:0] alloc_hold_set_o,
    output logic                   evict_valid_o,
    output logic [LINE_ADDR_W-1:0] evict_addr_o,
    output logic [         NP-1:0] evict_hold_set_o
);

  `include "acb_assert.svh"

  // events registered, so the compares start from flops
  logic                   alloc_valid_q;
  logic [ HT_INDEX_W-1:0] alloc_index_q;
  logic [LINE_ADDR_W-1:0] alloc_addr_q;
  logic                   evict_valid_q;
  logic [       VB_W-1:0] evict_index_q;
  logic [LINE_ADDR_W-1:0] evict_addr_q;
  logic [         NP-1:0] evict_set_q;
  logic [         NP-1:0] alloc_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      evict_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= ht_alloc_valid_i;
      evict_valid_q <= evict_created_i;
    end
  end

  always_ff @(posedge clk_i) begin
    alloc_index_q <= ht_alloc_index_i;
    alloc_addr_q  <= ht_alloc_addr_i;
    evict_index_q <= evict_index_i;
    evict_addr_q  <= evict_line_i;
    evict_set_q   <= evict_hold_set_i;
  end

  // the new entry has taken its set by now
  logic [HT_ENTRIES-1:0] alloc_select;

  assign alloc_select = HT_ENTRIES'(1) << alloc_index_q;

  acb_onehot_mux #(
      .T(logic [NP-1:0]),
      .N(HT_ENTRIES)
  ) u_alloc_set (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(alloc_select),
      .data_i  (ht_hold_set_i),
      .data_o  (alloc_set)
  );

  // An eviction created in the allocation cycle looks up behind the new entry, so that entry never
  // waits for it and leaves its set alone.
  always_comb begin
    for (int unsigned entry = 0; entry < HT_ENTRIES; entry++) begin
      ht_keep_o[entry] = '1;
      if (alloc_valid_q && (ht_addr_i[entry] == alloc_addr_q)) begin
        ht_keep_o[entry] = ht_keep_o[entry] & alloc_set;
      end
      if (evict_valid_q && (ht_addr_i[entry] == evict_addr_q)) begin
        ht_keep_o[entry] = ht_keep_o[entry] & evict_set_q;
      end
    end
    for (int unsigned evict = 0; evict < VB_DEPTH; evict++) begin
      evict_keep_o[evict] = '1;
      if (alloc_valid_q && (evict_addr_i[evict] == alloc_addr_q)
          && !(evict_valid_q && (evict_index_q == VB_W'(evict)))) begin
        evict_keep_o[evict] = evict_keep_o[evict] & alloc_set;
      end
      if (evict_valid_q && (evict_addr_i[evict] == evict_addr_q)) begin
        evict_keep_o[evict] = evict_keep_o[evict] & evict_set_q;
      end
    end
    for (int unsigned die = 0; die < DIE_ENTRIES; die++) begin
      die_keep_o[die] = '1;
      if (alloc_valid_q && (die_addr_i[die] == alloc_addr_q)) begin
        die_keep_o[die] = die_keep_o[die] & alloc_set;
      end
      if (evict_valid_q && (die_addr_i[die] == evict_addr_q)) begin
        die_keep_o[die] = die_keep_o[die] & evict_set_q;
      end
    end
  end

  assign alloc_valid_o    = alloc_valid_q;
  assign alloc_addr_o     = alloc_addr_q;
  assign alloc_hold_set_o = alloc_set;
  assign evict_valid_o    = evict_valid_q;
  assign evict_addr_o     = evict_addr_q;
  assign evict_hold_set_o = evict_set_q;

`ifndef SYNTHESIS
  // events
  `ACB_ASSERT(alloc_out, ht_alloc_valid_i |=> alloc_valid_o)
  `ACB_ASSERT(alloc_addr_out, ht_alloc_valid_i |=> alloc_addr_o == $past(ht_alloc_addr_i))
  `ACB_ASSERT(evict_out, evict_created_i |=> evict_valid_o && evict_addr_o == $past(evict_line_i))
  `ACB_ASSERT(evict_set_out, evict_created_i |=> evict_hold_set_o == $past(evict_hold_set_i))
  `ACB_ASSERT(alloc_names_entry, alloc_valid_q |-> $onehot(alloc_select))
  `ACB_ASSERT(evict_names_record, evict_valid_q |-> 32'(evict_index_q) < VB_DEPTH)

  // keep masks
  for (genvar entry = 0; entry < HT_ENTRIES; entry++) begin : g_ht_check
    logic alloc_line;
    logic evict_line;

    assign alloc_line = alloc_valid_q && (ht_addr_i[entry] == alloc_addr_q);
    assign evict_line = evict_valid_q && (ht_addr_i[entry] == evict_addr_q);

    `ACB_ASSERT(other_line_kept, !alloc_line && !evict_line |-> ht_keep_o[entry] == '1)
    `ACB_ASSERT(
        narrowed_to_event_sets,
        ((alloc_line ? alloc_set : '1) & (evict_line ? evict_set_q : '1) & ~ht_keep_o[entry]) == '0)
    `ACB_ASSERT(new_entry_on_line,
                alloc_valid_q && alloc_select[entry] |-> ht_addr_i[entry] == alloc_addr_q)
  end

  for (genvar evict = 0; evict < VB_DEPTH; evict++) begin : g_evict_check
    logic alloc_line;
    logic evict_line;

    assign alloc_line = alloc_valid_q && (evict_addr_i[evict] == alloc_addr_q);
    assign evict_line = evict_valid_q && (evict_addr_i[evict] == evict_addr_q);

    `ACB_ASSERT(other_line_kept, !alloc_line && !evict_line |-> evict_keep_o[evict] == '1)
    `ACB_ASSERT(narrowed_to_event_sets,
                ((alloc_line ? alloc_set : '1) & (evict_line ? evict_set_q : '1)
                 & ~evict_keep_o[evict]) == '0)
    `ACB_ASSERT(new_evict_keeps_own_set,
                evict_valid_q && (evict_index_q == VB_W'(evict))
                |-> (evict_set_q & ~evict_keep_o[evict]) == '0)
  end

  for (genvar die = 0; die < DIE_ENTRIES; die++) begin : g_die_check
    logic alloc_line;
    logic evict_line;

    assign alloc_line = alloc_valid_q && (die_addr_i[die] == alloc_addr_q);
    assign evict_line = evict_valid_q && (die_addr_i[die] == evict_addr_q);

    `ACB_ASSERT(other_line_kept, !alloc_line && !evict_line |-> die_keep_o[die] == '1)
    `ACB_ASSERT(
        narrowed_to_event_sets,
        ((alloc_line ? alloc_set : '1) & (evict_line ? evict_set_q : '1) & ~die_keep_o[die]) == '0)
  end
`endif

endmodule
