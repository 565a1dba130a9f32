module acb_wrr_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                             clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [      N-1:0]               req_i,
    input  logic [      N-1:0][WEIGHT_W-1:0] weight_i,
    output logic [      N-1:0]               grant_o,
    output logic [INDEX_W-1:0]               grant_index_o,
    input  logic                             advance_i
);

  `include "acb_assert.svh"

  logic [       N-1:0] mask_q;
  logic [ INDEX_W-1:0] holder_q;
  logic [WEIGHT_W-1:0] used_q;
  logic [WEIGHT_W-1:0] used;
  logic [WEIGHT_W-1:0] granted;
  logic [WEIGHT_W-1:0] weight;
  logic                masked_found;
  logic [ INDEX_W-1:0] masked_index;
  logic [       N-1:0] masked_grant;
  logic [ INDEX_W-1:0] plain_index;
  logic [       N-1:0] plain_grant;

  acb_find_first #(
      .N(N)
  ) u_masked (
      .req_i   (req_i & mask_q),
      .found_o (masked_found),
      .index_o (masked_index),
      .onehot_o(masked_grant)
  );

  // verilator lint_off PINCONNECTEMPTY
  acb_find_first #(
      .N(N)
  ) u_plain (
      .req_i   (req_i),
      .found_o (),
      .index_o (plain_index),
      .onehot_o(plain_grant)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign grant_o       = masked_found ? masked_grant : plain_grant;
  assign grant_index_o = masked_found ? masked_index : plain_index;

  // weight of the grant, 0 counts as 1
  acb_onehot_mux #(
      .T(logic [WEIGHT_W-1:0]),
      .N(N)
  ) u_weight (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(grant_o),
      .data_i  (weight_i),
      .data_o  (granted)
  );

  assign weight = (granted == '0) ? WEIGHT_W'(1) : granted;

  // grants used by the current holder, counting this one
  assign used   = (grant_index_o == holder_q) ? used_q + 1'b1 : WEIGHT_W'(1);

  // the pointer stays on the holder until its weight is used up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q   <= '1;
      holder_q <= '0;
      used_q   <= '0;
    end else if (advance_i && (req_i != '0)) begin
      holder_q <= grant_index_o;
      if (used >= weight) begin
        mask_q <= ~N'({grant_o, 1'b0} - 1'b1);
        used_q <= '0;
      end else begin
        mask_q <= ~(grant_o - 1'b1);
        used_q <= used;
      end
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(grant_onehot, $onehot0(grant_o))
  `ACB_ASSERT(grant_requested, (grant_o & ~req_i) == '0)
  `ACB_ASSERT(grant_when_request, (req_i != '0) |-> (grant_o != '0))

  // a requester that keeps asking sees at most a full run of every other requester
  localparam int unsigned WAIT_BOUND = (N - 1) * ((1 << WEIGHT_W) - 1);
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  logic [N-1:0][WAIT_W-1:0] waits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waits_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        if (!req_i[entry] || (advance_i && grant_o[entry])) begin
          waits_q[entry] <= '0;
        end else if (advance_i && (waits_q[entry] <= WAIT_W'(WAIT_BOUND))) begin
          waits_q[entry] <= waits_q[entry] + 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < N; entry++) begin : g_wait_check
    `ACB_ASSERT(wait_bounded, waits_q[entry] <= WAIT_W'(WAIT_BOUND))
  end
`endif

endmodule
