module acb_seq
  import acb_pkg::*;
#(
    parameter int unsigned ENTRIES = 192,
    parameter int unsigned LOOKUPS = 1,
    // most rounds a transaction may see, 0 where the traffic gives no bound
    parameter int unsigned ROUND_LIMIT = 0,
    // lookup ports whose transactions the limit applies to
    parameter logic [LOOKUPS-1:0] ROUND_PORTS = '1,
    localparam int unsigned ID_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // new transactions ask for their lines, one per port per cycle
    input logic [LOOKUPS-1:0]                  lookup_valid_i,
    input logic [LOOKUPS-1:0][       ID_W-1:0] lookup_id_i,
    input logic [LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_addr_i,

    // lookup results, a fixed number of cycles later, in lookup order per port
    output logic [LOOKUPS-1:0]           result_valid_o,
    output logic [LOOKUPS-1:0][ID_W-1:0] result_id_o,
    output logic [LOOKUPS-1:0]           result_owner_o,

    // the owner gives the line up
    input logic            release_valid_i,
    input logic [ID_W-1:0] release_id_i,

    // owners whose round has begun at the ports, for the checks only
    input logic [ENTRIES-1:0] round_started_i,

    // the oldest parked transaction on a released line now owns it
    output logic            wake_valid_o,
    output logic [ID_W-1:0] wake_id_o
);

  `include "acb_assert.svh"

  // entries: a line's members form a chain from its owner to its tail
  logic [ENTRIES-1:0]                  valid_q;
  logic [ENTRIES-1:0]                  owner_q;
  logic [ENTRIES-1:0]                  linked_q;
  logic [ENTRIES-1:0][       ID_W-1:0] next_q;
  logic [ENTRIES-1:0][LINE_ADDR_W-1:0] addr_q;

  // compare stage
  logic [LOOKUPS-1:0][    ENTRIES-1:0] match;
  logic [LOOKUPS-1:0]                  forward;
  logic [LOOKUPS-1:0][       ID_W-1:0] forward_id;

  // reduce stage
  logic [LOOKUPS-1:0]                  reduce_valid_q;
  logic [LOOKUPS-1:0][       ID_W-1:0] reduce_id_q;
  logic [LOOKUPS-1:0][LINE_ADDR_W-1:0] reduce_addr_q;
  logic [LOOKUPS-1:0][    ENTRIES-1:0] reduce_match_q;
  logic [LOOKUPS-1:0]                  reduce_forward_q;
  logic [LOOKUPS-1:0][       ID_W-1:0] reduce_forward_id_q;
  logic [LOOKUPS-1:0][    ENTRIES-1:0] tail_match;
  logic [LOOKUPS-1:0]                  hit;
  logic [LOOKUPS-1:0][       ID_W-1:0] tail_id;

  logic                                wake_valid_q;
  logic [   ID_W-1:0]                  wake_id_q;
  logic [LOOKUPS-1:0]                  result_valid_q;
  logic [LOOKUPS-1:0][       ID_W-1:0] result_id_q;
  logic [LOOKUPS-1:0]                  result_owner_q;

  // cam compare
  always_comb begin
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        match[port][entry] = valid_q[entry] && (addr_q[entry] == lookup_addr_i[port]);
      end
    end
  end

  // Lookups one stage ahead, and lower ports of the same cycle, are not in the cam yet. The
  // youngest of them on the same line becomes the tail, so later candidates override earlier ones.
  always_comb begin
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      forward[port]    = 1'b0;
      forward_id[port] = '0;
      for (int unsigned older = 0; older < LOOKUPS; older++) begin
        if (reduce_valid_q[older] && (reduce_addr_q[older] == lookup_addr_i[port])) begin
          forward[port]    = 1'b1;
          forward_id[port] = reduce_id_q[older];
        end
      end
      for (int unsigned older = 0; older < port; older++) begin
        if (lookup_valid_i[older] && (lookup_addr_i[older] == lookup_addr_i[port])) begin
          forward[port]    = 1'b1;
          forward_id[port] = lookup_id_i[older];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reduce_valid_q <= '0;
    end else begin
      reduce_valid_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    reduce_id_q         <= lookup_id_i;
    reduce_addr_q       <= lookup_addr_i;
    reduce_match_q      <= match;
    reduce_forward_q    <= forward;
    reduce_forward_id_q <= forward_id;
  end

  // Only a tail that is still valid and unlinked counts. A tail released in this very cycle
  // leaves the line free, so the lookup becomes the owner instead of linking to it.
  always_comb begin
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      tail_match[port] = reduce_match_q[port] & valid_q & ~linked_q;
      tail_id[port]    = '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        tail_id[port] = tail_id[port] | ({ID_W{tail_match[port][entry]}} & ID_W'(entry));
      end
      hit[port] = |tail_match[port];
      if (reduce_forward_q[port]) begin
        tail_id[port] = reduce_forward_id_q[port];
        hit[port]     = 1'b1;
      end
      if (release_valid_i && (release_id_i == tail_id[port])) begin
        hit[port] = 1'b0;
      end
    end
  end

  // The released entry's link is read through copies padded to a power of two, so an index past
  // the last entry reads as unlinked.
  localparam int unsigned SLOTS = 1 << ID_W;

  logic [SLOTS-1:0]           linked_pad;
  logic [SLOTS-1:0][ID_W-1:0] next_pad;
  logic                       release_linked;
  logic [ ID_W-1:0]           release_next;

  always_comb begin
    linked_pad              = '0;
    next_pad                = '0;
    linked_pad[ENTRIES-1:0] = linked_q;
    next_pad[ENTRIES-1:0]   = next_q;
  end

  assign release_linked = linked_pad[release_id_i];
  assign release_next   = next_pad[release_id_i];

  // entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      owner_q  <= '0;
      linked_q <= '0;
    end else begin
      if (release_valid_i) begin
        valid_q[release_id_i]  <= 1'b0;
        owner_q[release_id_i]  <= 1'b0;
        linked_q[release_id_i] <= 1'b0;
        if (release_linked) begin
          owner_q[release_next] <= 1'b1;
        end
      end
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        if (reduce_valid_q[port]) begin
          valid_q[reduce_id_q[port]]  <= 1'b1;
          owner_q[reduce_id_q[port]]  <= !hit[port];
          linked_q[reduce_id_q[port]] <= 1'b0;
        end
      end
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        if (reduce_valid_q[port] && hit[port]) begin
          linked_q[tail_id[port]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      if (reduce_valid_q[port]) begin
        addr_q[reduce_id_q[port]] <= reduce_addr_q[port];
        if (hit[port]) begin
          next_q[tail_id[port]] <= reduce_id_q[port];
        end
      end
    end
  end

  // results and wake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= '0;
      result_owner_q <= '0;
      result_id_q    <= '0;
      wake_valid_q   <= 1'b0;
      wake_id_q      <= '0;
    end else begin
      result_valid_q <= reduce_valid_q;
      result_owner_q <= ~hit;
      result_id_q    <= reduce_id_q;
      wake_valid_q   <= release_valid_i && release_linked;
      wake_id_q      <= release_next;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_id_o    = result_id_q;
  assign result_owner_o = result_owner_q & result_valid_q;
  assign wake_valid_o   = wake_valid_q;
  assign wake_id_o      = wake_id_q;

`ifndef SYNTHESIS
  logic [LOOKUPS-1:0] owner_clash;
  logic               wake_clash;
  logic [   ID_W-1:0] woken;

  assign woken = next_q[release_id_i];

  // a new owner must be alone on its line
  always_comb begin
    wake_clash = 1'b0;
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      owner_clash[port] = 1'b0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (reduce_valid_q[port] && !hit[port] && valid_q[entry] && owner_q[entry]
            && (addr_q[entry] == reduce_addr_q[port])
            && !(release_valid_i && (release_id_i == ID_W'(entry)))) begin
          owner_clash[port] = 1'b1;
        end
      end
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (release_valid_i && linked_q[release_id_i] && valid_q[entry] && owner_q[entry]
          && (ID_W'(entry) != release_id_i) && (addr_q[entry] == addr_q[woken])) begin
        wake_clash = 1'b1;
      end
    end
  end

  for (genvar port = 0; port < LOOKUPS; port++) begin : g_check
    `ACB_ASSERT(lookup_id_idle, lookup_valid_i[port] |-> !valid_q[lookup_id_i[port]])
    if (ENTRIES < (2 ** ID_W)) begin : g_range
      `ACB_ASSERT(lookup_id_range, lookup_valid_i[port] |-> (lookup_id_i[port] < ID_W'(ENTRIES)))
    end
    `ACB_ASSERT(one_owner_per_line, !owner_clash[port])
  end

  `ACB_ASSERT(release_of_owner,
              release_valid_i |-> (valid_q[release_id_i] && owner_q[release_id_i]))
  `ACB_ASSERT(wake_of_parked,
              release_valid_i && linked_q[release_id_i] |-> (valid_q[woken] && !owner_q[woken]))
  `ACB_ASSERT(wake_alone_on_line, !wake_clash)
  `ACB_ASSERT(wake_owner_set, wake_valid_o |-> (valid_q[wake_id_o] && owner_q[wake_id_o]))
  `ACB_ASSERT(round_started_of_owner, (round_started_i & ~(valid_q & owner_q)) == '0)

  // Stamps exist only here. The chains hold each line in stamp order, and these checks keep an
  // independent stamp per entry to show it. A newcomer takes the youngest stamp on its line plus
  // one, so the stamps of one line never span more than ENTRIES and compare correctly modulo
  // 2**STAMP_W. A transaction that finds its line free takes the free-running count.
  localparam int unsigned STAMP_W = ID_W + 2;

  typedef logic [STAMP_W-1:0] stamp_t;

  stamp_t      [ENTRIES-1:0] stamp_q;
  stamp_t                    count_q;
  stamp_t      [LOOKUPS-1:0] new_stamp;
  logic        [LOOKUPS-1:0] line_busy;
  int unsigned               rounds_q    [ENTRIES];
  logic        [ENTRIES-1:0] started_q;
  logic        [ENTRIES-1:0] round_start;
  logic        [LOOKUPS-1:0] start_at_compare;
  logic        [LOOKUPS-1:0] start_at_compare_q;
  logic        [LOOKUPS-1:0] start_at_reduce;
  logic                      wake_not_oldest;
  logic                      left_parked;

  function automatic logic stamp_before(input stamp_t first, input stamp_t second);
    stamp_t difference;
    difference = first - second;
    return difference[STAMP_W-1];
  endfunction

  // stamps of this cycle's newcomers, lower ports first
  always_comb begin
    new_stamp = '0;
    line_busy = '0;
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      automatic stamp_t youngest = '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (valid_q[entry] && (addr_q[entry] == reduce_addr_q[port])
            && !(release_valid_i && (release_id_i == ID_W'(entry)))) begin
          if (!line_busy[port] || stamp_before(youngest, stamp_q[entry])) begin
            youngest = stamp_q[entry];
          end
          line_busy[port] = 1'b1;
        end
      end
      for (int unsigned earlier = 0; earlier < port; earlier++) begin
        if (reduce_valid_q[earlier] && (reduce_addr_q[earlier] == reduce_addr_q[port])) begin
          youngest        = new_stamp[earlier];
          line_busy[port] = 1'b1;
        end
      end
      new_stamp[port] = line_busy[port] ? youngest + 1'b1 : count_q + stamp_t'(port);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + stamp_t'(LOOKUPS);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      if (reduce_valid_q[port]) begin
        stamp_q[reduce_id_q[port]] <= new_stamp[port];
      end
    end
  end

  // the woken entry is the oldest parked one, and a line is never left with only parked entries
  always_comb begin
    wake_not_oldest = 1'b0;
    left_parked     = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (release_valid_i && valid_q[entry] && (ID_W'(entry) != release_id_i)
          && (addr_q[entry] == addr_q[release_id_i])) begin
        if (!linked_q[release_id_i]) begin
          left_parked = 1'b1;
        end else if ((ID_W'(entry) != woken) && !stamp_before(stamp_q[woken], stamp_q[entry])) begin
          wake_not_oldest = 1'b1;
        end
      end
    end
  end

  // An entry counts the rounds of its line that start in or after its lookup cycle, its own
  // included. A round that began before the lookup is left out even if it has not ended, because
  // a peer's next request can look up before the home takes the ACK of its last one. Starts in
  // the compare and reduce cycles are caught before the entry is valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q          <= '0;
      start_at_compare_q <= '0;
    end else begin
      started_q          <= round_started_i;
      start_at_compare_q <= start_at_compare;
    end
  end

  always_comb begin
    round_start = round_started_i & ~started_q & valid_q & owner_q;
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      start_at_compare[port] = 1'b0;
      start_at_reduce[port]  = 1'b0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (round_start[entry] && (addr_q[entry] == lookup_addr_i[port])) begin
          start_at_compare[port] = 1'b1;
        end
        if (round_start[entry] && (addr_q[entry] == reduce_addr_q[port])) begin
          start_at_reduce[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (round_start[entry]) begin
        for (int unsigned other = 0; other < ENTRIES; other++) begin
          if (valid_q[other] && (addr_q[other] == addr_q[entry])) begin
            rounds_q[other] <= rounds_q[other] + 1;
          end
        end
      end
    end
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      if (reduce_valid_q[port]) begin
        rounds_q[reduce_id_q[port]] <= int'(start_at_compare_q[port]) + int'(start_at_reduce[port]);
      end
    end
  end

  for (genvar port = 0; port < LOOKUPS; port++) begin : g_stamp_check
    `ACB_ASSERT(park_when_line_busy, reduce_valid_q[port] |-> (hit[port] == line_busy[port]))
  end

  `ACB_ASSERT(wake_oldest_parked, !wake_not_oldest)
  `ACB_ASSERT(no_parked_left_alone, !left_parked)

  if (ROUND_LIMIT != 0) begin : g_round_check
    logic [ENTRIES-1:0] bounded_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        if (reduce_valid_q[port]) begin
          bounded_q[reduce_id_q[port]] <= ROUND_PORTS[port];
        end
      end
    end

    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      `ACB_ASSERT(rounds_within_limit,
                  valid_q[entry] && bounded_q[entry] |-> (rounds_q[entry] <= ROUND_LIMIT))
    end
  end
`endif

endmodule
