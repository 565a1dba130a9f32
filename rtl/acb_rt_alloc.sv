module acb_rt_alloc #(
    parameter int unsigned N = 192,
    parameter int unsigned READY_DEPTH = 4,
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [      N-1:0] free_i,
    input  logic               take_i,
    output logic               ready_o,
    output logic [INDEX_W-1:0] index_o
);

  `include "acb_assert.svh"

  logic [      N-1:0] reserved_q;
  logic [      N-1:0] available;
  logic               pick_valid;
  logic [INDEX_W-1:0] pick_index;
  logic               push;
  logic               full;

  assign available = free_i & ~reserved_q;

  // verilator lint_off PINCONNECTEMPTY
  acb_rr_pick #(
      .N(N)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (available),
      .take_i  (push),
      .valid_o (pick_valid),
      .index_o (pick_index),
      .onehot_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign push = pick_valid && !full;

  // Entries picked ahead of demand. The list leaves reset holding the first entries, so a request
  // in the first cycle after reset finds one.
  localparam int unsigned COUNT_W = $clog2(READY_DEPTH + 1);
  localparam logic [N-1:0] RESERVED_AT_RESET = {{(N - READY_DEPTH) {1'b0}}, {READY_DEPTH{1'b1}}};

  logic [READY_DEPTH-1:0][INDEX_W-1:0] ready_q;
  logic [READY_DEPTH-1:0][INDEX_W-1:0] ready_d;
  logic [    COUNT_W-1:0]              count_q;
  logic [    COUNT_W-1:0]              count_d;

  assign full    = (count_q == COUNT_W'(READY_DEPTH));
  assign ready_o = (count_q != '0);
  assign index_o = ready_q[0];

  always_comb begin
    ready_d = ready_q;
    count_d = count_q;
    if (take_i) begin
      for (int unsigned slot = 0; slot + 1 < READY_DEPTH; slot++) begin
        ready_d[slot] = ready_q[slot+1];
      end
      count_d = count_d - 1'b1;
    end
    if (push) begin
      ready_d[count_d[COUNT_W-2:0]] = pick_index;
      count_d = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < READY_DEPTH; slot++) begin
        ready_q[slot] <= INDEX_W'(slot);
      end
      count_q    <= COUNT_W'(READY_DEPTH);
      reserved_q <= RESERVED_AT_RESET;
    end else begin
      ready_q <= ready_d;
      count_q <= count_d;
      if (push) begin
        reserved_q[pick_index] <= 1'b1;
      end
      if (take_i) begin
        reserved_q[index_o] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(take_when_ready, take_i |-> ready_o)
  `ACB_ASSERT(ready_entry_free, ready_o |-> free_i[index_o] && reserved_q[index_o])
  `ACB_ASSERT(count_in_range, count_q <= COUNT_W'(READY_DEPTH))
`endif

endmodule
