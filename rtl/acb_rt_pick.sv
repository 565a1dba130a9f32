module acb_rt_pick #(
    parameter int unsigned N = 192,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // A want must stay set until its entry is taken here, because the wide picker works from the
    // wants of the previous cycle.
    input  logic [      N-1:0] want_i,
    input  logic               take_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o
);

  `include "acb_assert.svh"

  // fill levels and one-hot picks of the common blocks are not needed here
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned NARROW_MAX = 64;

  if (N <= NARROW_MAX) begin : g_narrow

    acb_find_first #(
        .N(N)
    ) u_first (
        .req_i   (want_i),
        .found_o (valid_o),
        .index_o (index_o),
        .onehot_o()
    );

  end else begin : g_wide

    logic [      N-1:0] want_reversed;
    logic               first_found;
    logic [INDEX_W-1:0] first_index;
    logic               last_found;
    logic [INDEX_W-1:0] last_reversed;
    logic [INDEX_W-1:0] last_index;
    logic               taken_q;
    logic [INDEX_W-1:0] taken_index_q;
    logic               first_stale;
    logic               last_stale;

    always_comb begin
      for (int unsigned i = 0; i < N; i++) begin
        want_reversed[i] = want_i[N-1-i];
      end
    end

    // lowest and highest want of the previous cycle
    acb_find_first_pipe #(
        .N(N)
    ) u_first (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (want_i),
        .found_o(first_found),
        .index_o(first_index)
    );

    acb_find_first_pipe #(
        .N(N)
    ) u_last (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (want_reversed),
        .found_o(last_found),
        .index_o(last_reversed)
    );

    assign last_index = INDEX_W'(N - 1) - last_reversed;

    // The entry taken last cycle is the only one whose want may have dropped since, so either end
    // that differs from it is still wanted.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        taken_q       <= 1'b0;
        taken_index_q <= '0;
      end else begin
        taken_q       <= take_i;
        taken_index_q <= index_o;
      end
    end

    assign first_stale = taken_q && (first_index == taken_index_q);
    assign last_stale  = taken_q && (last_index == taken_index_q);
    assign valid_o     = (first_found && !first_stale) || (last_found && !last_stale);
    assign index_o     = (first_found && !first_stale) ? first_index : last_index;

  end

`ifndef SYNTHESIS
  `ACB_ASSERT(take_when_valid, take_i |-> valid_o)
  `ACB_ASSERT(pick_is_wanted, valid_o |-> want_i[index_o])
`endif

  // verilator lint_on PINCONNECTEMPTY

endmodule
