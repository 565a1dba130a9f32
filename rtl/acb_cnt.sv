module acb_cnt
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned SOURCES = 2,
    parameter int unsigned POISON_SRC = 2,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic start_i,

    // fencing causes
    input logic [NP-1:0] link_up_i,
    input logic [NP-1:0] proto_err_i,
    input logic [NP-1:0] sw_fence_i,

    // timeout limits in ticks
    input logic [TIMEOUT_W-1:0] limit_snoop_i,
    input logic [TIMEOUT_W-1:0] limit_hn_i,
    input logic [TIMEOUT_W-1:0] limit_home_i,
    input logic [TIMEOUT_W-1:0] fifo_wait_i,
    input logic [TIMEOUT_W-1:0] round_trip_i,

    // time base for the entry timers
    output logic [WAIT_CLASSES-1:0]                   step_o,
    output logic [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps_o,

    // expired waits, one per source and cycle, no peer for a wait on the HN
    input logic [SOURCES-1:0]                  expire_valid_i,
    input logic [SOURCES-1:0][         NP-1:0] expire_peers_i,
    input logic [SOURCES-1:0][LINE_ADDR_W-1:0] expire_addr_i,
    input logic [SOURCES-1:0][      TXN_W-1:0] expire_txn_i,

    // lines poisoned for a fenced owner, one per source and cycle
    input logic [POISON_SRC-1:0]                  poison_valid_i,
    input logic [POISON_SRC-1:0][     PEER_W-1:0] poison_peer_i,
    input logic [POISON_SRC-1:0][LINE_ADDR_W-1:0] poison_addr_i,

    output logic [        NP-1:0]         fenced_o,
    output logic [        NP-1:0]         hold_o,
    output logic [NUM_SLICES-1:0][NP-1:0] slice_hold_o,

    // register events, registered
    output logic                   timeout_log_o,
    output logic [     PEER_W-1:0] timeout_peer_o,
    output logic [LINE_ADDR_W-1:0] timeout_addr_o,
    output logic [      TXN_W-1:0] timeout_txn_o,
    output logic [         NP-1:0] link_down_log_o,
    output logic [         NP-1:0] sw_fence_log_o,
    output logic                   poison_log_o,
    output logic [     PEER_W-1:0] poison_peer_o,
    output logic [LINE_ADDR_W-1:0] poison_addr_o,
    output logic [         NP-1:0] count_timeout_o,
    output logic [         NP-1:0] count_fence_o,
    output logic [         NP-1:0] count_poison_o
);

  `include "acb_assert.svh"

  localparam int unsigned TICK_W = TIMEOUT_TICK_W;
  localparam int unsigned BOUND_W = TIMEOUT_W + 4;
  localparam logic [PEER_W-1:0] HN_PEER = PEER_W'(PEERS_MAX);

  // tick every 1024 cycles
  // The tick is registered, a cycle ahead of the count it marks, which is exact because start_i
  // stays high once set.
  logic [TICK_W-1:0] cycle_q;
  logic              tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      tick_q  <= 1'b0;
    end else begin
      if (start_i) begin
        cycle_q <= cycle_q + 1'b1;
      end
      tick_q <= start_i && (cycle_q == TICK_W'({TICK_W{1'b1}} - 1'b1));
    end
  end

  // Snoop and HN waits end by their limit, so their steps round down. Remote-home waits must not
  // end before their limit, because the home side may legitimately use all of it.
  logic [WAIT_CLASSES-1:0][TIMEOUT_W-1:0]    step_len_q;
  logic [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps_q;
  logic [WAIT_CLASSES-1:0][TIMEOUT_W-1:0]    step_ticks_q;
  logic [WAIT_CLASSES-1:0]                   step_q;

  function automatic logic [TIMEOUT_W-1:0] step_down(logic [TIMEOUT_W-1:0] limit);
    return (limit >= TIMEOUT_W'(8)) ? (limit >> 3) : TIMEOUT_W'(1);
  endfunction

  function automatic logic [WAIT_COUNT_W-1:0] steps_down(logic [TIMEOUT_W-1:0] limit);
    return (limit >= TIMEOUT_W'(8)) ? WAIT_COUNT_W'(8) : WAIT_COUNT_W'(limit);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_len_q <= '0;
      steps_q    <= '0;
    end else begin
      step_len_q[WAIT_SNOOP] <= step_down(limit_snoop_i);
      steps_q[WAIT_SNOOP]    <= steps_down(limit_snoop_i);
      step_len_q[WAIT_HN]    <= step_down(limit_hn_i);
      steps_q[WAIT_HN]       <= steps_down(limit_hn_i);
      step_len_q[WAIT_HOME]  <= TIMEOUT_W'((BOUND_W'(limit_home_i) + BOUND_W'(7)) >> 3);
      steps_q[WAIT_HOME]     <= WAIT_COUNT_W'(9);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_ticks_q <= '0;
      step_q       <= '0;
    end else begin
      step_q <= '0;
      for (int unsigned c = 0; c < WAIT_CLASSES; c++) begin
        if (tick_q) begin
          if (step_ticks_q[c] + 1'b1 >= step_len_q[c]) begin
            step_ticks_q[c] <= '0;
            step_q[c]       <= 1'b1;
          end else begin
            step_ticks_q[c] <= step_ticks_q[c] + 1'b1;
          end
        end
      end
    end
  end

  assign step_o  = step_q;
  assign steps_o = steps_q;

  // fence causes
  logic [NP-1:0] link_seen_q;
  logic [NP-1:0] fenced_q;
  logic [NP-1:0] link_drop;
  logic [NP-1:0] timed_out;
  logic [NP-1:0] fence_new;

  always_comb begin
    timed_out = '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      if (expire_valid_i[s]) begin
        timed_out = timed_out | expire_peers_i[s];
      end
    end
    link_drop = link_seen_q & ~link_up_i;
    fence_new = ~fenced_q & {NP{start_i}} & (link_drop | proto_err_i | sw_fence_i | timed_out);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_seen_q <= '0;
      fenced_q    <= '0;
    end else begin
      if (start_i) begin
        link_seen_q <= link_seen_q | link_up_i;
      end
      fenced_q <= fenced_q | fence_new;
    end
  end

  assign fenced_o = fenced_q;

  // Lines a fenced peer may hold are held back for the slack of the remote-home limit, so a
  // requester elsewhere still gets its answer within that limit.
  // The bound is summed from registered limits over two cycles. The tick_q count is loaded in the
  // cycle after the fence, from registers alone, and a tick_q in that cycle is taken off as it is
  // loaded.
  logic [BOUND_W-1:0]            home_side_q;
  logic [TIMEOUT_W-1:0]          limit_home_q;
  logic [BOUND_W-1:0]            hold_len;
  logic [BOUND_W-1:0]            hold_len_q;
  logic [TIMEOUT_W-1:0]          hold_len_less_q;
  logic [NP-1:0]                 hold_load_q;
  logic [NP-1:0]                 hold_d;
  logic [NP-1:0]                 hold_q;
  logic [NP-1:0][TIMEOUT_W-1:0]  hold_ticks_q;

  // Every slice reads the hold in many entries, so the slices get separate copies to split that
  // load. keep stops synthesis from merging the equal registers.
  (* keep *)logic [NUM_SLICES-1:0][NP-1:0] slice_hold_q;

  always_comb begin
    hold_len = BOUND_W'(limit_home_q) - home_side_q - 1'b1;
    if (BOUND_W'(limit_home_q) <= home_side_q) begin
      hold_len = '0;
    end
  end

  always_comb begin
    hold_d = hold_q;
    for (int unsigned p = 0; p < NP; p++) begin
      if (fence_new[p]) begin
        hold_d[p] = (hold_len_q != '0);
      end else if (tick_q && (hold_load_q[p] ? (hold_len_q == BOUND_W'(1))
                                           : (hold_q[p] && (hold_ticks_q[p] == TIMEOUT_W'(1))))) begin
        hold_d[p] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_side_q     <= '0;
      limit_home_q    <= '0;
      hold_len_q      <= '0;
      hold_len_less_q <= '0;
      hold_load_q     <= '0;
      hold_q          <= '0;
      slice_hold_q    <= '0;
      hold_ticks_q    <= '0;
    end else begin
      home_side_q     <= BOUND_W'(fifo_wait_i) + BOUND_W'(round_trip_i)
                         + (BOUND_W'(limit_snoop_i) << 2) + (BOUND_W'(limit_hn_i) << 3);
      limit_home_q    <= limit_home_i;
      hold_len_q      <= hold_len;
      hold_len_less_q <= TIMEOUT_W'(hold_len) - 1'b1;
      hold_load_q     <= fence_new & {NP{hold_len_q != '0}};
      hold_q          <= hold_d;
      slice_hold_q    <= {NUM_SLICES{hold_d}};
      // a peer not yet fenced holds nothing, so its count is left alone in the fence cycle
      for (int unsigned p = 0; p < NP; p++) begin
        if (hold_load_q[p]) begin
          hold_ticks_q[p] <= tick_q ? hold_len_less_q : TIMEOUT_W'(hold_len_q);
        end else if (tick_q && hold_q[p]) begin
          hold_ticks_q[p] <= hold_ticks_q[p] - 1'b1;
        end
      end
    end
  end

  assign hold_o       = hold_q;
  assign slice_hold_o = slice_hold_q;

  // log events, lowest code first: protocol, timeout, link-down, software
  logic                   expire_log;
  logic [PEER_W-1:0]      expire_peer;
  logic [LINE_ADDR_W-1:0] expire_addr;
  logic [TXN_W-1:0]       expire_txn;

  // Of the expiries of one cycle, the lowest peer newly fenced is logged, and a wait on the HN
  // counts as peer 3. A wait on a peer already fenced is not logged again. Ties go to the lowest
  // source. That peer is also the lowest fresh peer of every source that names it, so the first
  // source of each peer is found from the inputs alone, beside the fence state, and the peer pick
  // only chooses among them.
  logic [NP:0][SOURCES-1:0] by_peer;
  logic [NP:0][SOURCES-1:0] source_first;
  logic [NP-1:0]            fence_open;
  logic [NP:0]              peer_any;
  logic [NP:0]              peer_pick;
  logic [SOURCES-1:0]       source_pick;

  // first source per peer
  always_comb begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      for (int unsigned p = 0; p < NP; p++) begin
        by_peer[p][s] = expire_valid_i[s] && expire_peers_i[s][p];
      end
      by_peer[NP][s] = expire_valid_i[s] && (expire_peers_i[s] == '0);
    end
    for (int unsigned p = 0; p <= NP; p++) begin
      source_first[p] = by_peer[p] & (~by_peer[p] + 1'b1);
    end
  end

  // a named peer is newly fenced now unless fenced before or by a protocol error
  always_comb begin
    fence_open = ~fenced_q & {NP{start_i}} & ~proto_err_i;
    for (int unsigned p = 0; p < NP; p++) begin
      peer_any[p] = fence_open[p] && (by_peer[p] != '0);
    end
    peer_any[NP] = (by_peer[NP] != '0);
    peer_pick    = peer_any & (~peer_any + 1'b1);
    source_pick  = '0;
    for (int unsigned p = 0; p <= NP; p++) begin
      source_pick = source_pick | ({SOURCES{peer_pick[p]}} & source_first[p]);
    end
  end

  always_comb begin
    expire_log  = (peer_any != '0);
    expire_peer = HN_PEER;
    for (int unsigned p = 0; p < NP; p++) begin
      if (peer_pick[p]) begin
        expire_peer = PEER_W'(p);
      end
    end
    expire_addr = '0;
    expire_txn  = '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      expire_addr = expire_addr | ({LINE_ADDR_W{source_pick[s]}} & expire_addr_i[s]);
      expire_txn  = expire_txn | ({TXN_W{source_pick[s]}} & expire_txn_i[s]);
    end
  end

  logic                   poison_any;
  logic [PEER_W-1:0]      poison_peer;
  logic [LINE_ADDR_W-1:0] poison_addr;
  logic [NP-1:0]          poison_count;

  always_comb begin
    poison_any   = 1'b0;
    poison_peer  = '0;
    poison_addr  = '0;
    poison_count = '0;
    for (int unsigned s = POISON_SRC; s > 0; s--) begin
      if (poison_valid_i[s-1]) begin
        poison_any  = 1'b1;
        poison_peer = poison_peer_i[s-1];
        poison_addr = poison_addr_i[s-1];
      end
    end
    for (int unsigned s = 0; s < POISON_SRC; s++) begin
      for (int unsigned p = 0; p < NP; p++) begin
        if (poison_valid_i[s] && (poison_peer_i[s] == PEER_W'(p))) begin
          poison_count[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_log_o   <= 1'b0;
      timeout_peer_o  <= '0;
      timeout_addr_o  <= '0;
      timeout_txn_o   <= '0;
      link_down_log_o <= '0;
      sw_fence_log_o  <= '0;
      poison_log_o    <= 1'b0;
      poison_peer_o   <= '0;
      poison_addr_o   <= '0;
      count_timeout_o <= '0;
      count_fence_o   <= '0;
      count_poison_o  <= '0;
    end else begin
      timeout_log_o   <= expire_log;
      timeout_peer_o  <= expire_peer;
      timeout_addr_o  <= expire_addr;
      timeout_txn_o   <= expire_txn;
      link_down_log_o <= fence_new & link_drop & ~proto_err_i & ~timed_out;
      sw_fence_log_o  <= fence_new & sw_fence_i & ~link_drop & ~proto_err_i & ~timed_out;
      poison_log_o    <= poison_any;
      poison_peer_o   <= poison_peer;
      poison_addr_o   <= poison_addr;
      count_timeout_o <= fence_new & timed_out & ~proto_err_i;
      count_fence_o   <= fence_new;
      count_poison_o  <= poison_count;
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(start_stays, $past(start_i) |-> start_i)
  `ACB_ASSERT(tick_at_count_end, tick_q == (start_i && (cycle_q == '1)))
  `ACB_ASSERT(fence_sticky, $past(start_i) |-> (fenced_q & $past(fenced_q)) == $past(fenced_q))
  `ACB_ASSERT(no_fence_before_start, !start_i |=> fenced_q == $past(fenced_q))
  `ACB_ASSERT(hold_only_fenced, (hold_q & ~fenced_q) == '0)
  `ACB_ASSERT(slice_hold_copies, slice_hold_q == {NUM_SLICES{hold_q}})
  `ACB_ASSERT(steps_in_range, steps_q[WAIT_SNOOP] <= WAIT_COUNT_W'(8)
                              && steps_q[WAIT_HN] <= WAIT_COUNT_W'(8))
`endif

endmodule
