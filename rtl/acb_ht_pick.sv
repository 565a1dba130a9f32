module acb_ht_pick #(
    parameter int unsigned N = 192,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [      N-1:0] want_i,
    input  logic               take_i,
    output logic               pick_valid_o,
    output logic [INDEX_W-1:0] pick_index_o
);

  `include "acb_assert.svh"

  logic [      N-1:0] taken;
  logic               found;
  logic [INDEX_W-1:0] index;

  // The search result is one cycle old, so the entry taken now is masked from the next search.
  // A want bit may drop only when its entry is taken, which keeps the old result valid.
  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      taken[entry] = take_i && (index == INDEX_W'(entry));
    end
  end

  acb_find_first_pipe #(
      .N    (N),
      .GROUP(64)
  ) u_find (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (want_i & ~taken),
      .found_o(found),
      .index_o(index)
  );

  assign pick_valid_o = found;
  assign pick_index_o = index;

`ifndef SYNTHESIS
  `ACB_ASSERT(take_of_pick, take_i |-> pick_valid_o)
  `ACB_ASSERT(pick_still_wanted, found |-> want_i[index])
`endif

endmodule
