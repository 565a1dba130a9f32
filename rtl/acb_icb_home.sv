module acb_icb_home
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned PORTS = NUM_SLICES,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // an ordered write that could go to the HN, one per port
    input  logic [PORTS-1:0]                check_valid_i,
    input  logic [PORTS-1:0][   PEER_W-1:0] check_peer_i,
    input  logic [PORTS-1:0][ORD_SRC_W-1:0] check_src_i,
    input  logic [PORTS-1:0][ORD_SEQ_W-1:0] check_seq_i,
    output logic [PORTS-1:0]                check_turn_o,

    // the write went to the HN
    input logic [PORTS-1:0] issue_i
);

  `include "acb_assert.svh"

  localparam int unsigned SOURCES = 1 << ORD_SRC_W;

  logic [NP-1:0][SOURCES-1:0][ORD_SEQ_W-1:0] expect_q;

  // A write goes only when its number is the next of its peer and source. Two ports can never
  // both match one source, because their numbers differ.
  always_comb begin
    for (int unsigned k = 0; k < PORTS; k++) begin
      check_turn_o[k] = 1'b0;
      for (int unsigned p = 0; p < NP; p++) begin
        if (32'(check_peer_i[k]) == p) begin
          check_turn_o[k] = check_valid_i[k] && (check_seq_i[k] == expect_q[p][check_src_i[k]]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      for (int unsigned k = 0; k < PORTS; k++) begin
        for (int unsigned p = 0; p < NP; p++) begin
          if (issue_i[k] && (32'(check_peer_i[k]) == p)) begin
            expect_q[p][check_src_i[k]] <= check_seq_i[k] + 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar k = 0; k < PORTS; k++) begin : g_port_checks
    `ACB_ASSERT(issue_in_turn, issue_i[k] |-> check_turn_o[k])
    `ACB_ASSERT(peer_in_range, check_valid_i[k] |-> 32'(check_peer_i[k]) < NP)

    for (genvar j = k + 1; j < PORTS; j++) begin : g_pair_checks
      `ACB_ASSERT(one_issue_per_source,
                  !(issue_i[k] && issue_i[j] && (check_peer_i[k] == check_peer_i[j])
                    && (check_src_i[k] == check_src_i[j])))
    end
  end

  // issues counted per home and source, apart from the expected numbers
  logic [NP-1:0][SOURCES-1:0][ORD_SEQ_W-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      for (int unsigned k = 0; k < PORTS; k++) begin
        for (int unsigned p = 0; p < NP; p++) begin
          if (issue_i[k] && (32'(check_peer_i[k]) == p)) begin
            issued_q[p][check_src_i[k]] <= issued_q[p][check_src_i[k]] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar k = 0; k < PORTS; k++) begin : g_order_checks
    logic [ORD_SEQ_W-1:0] issued;

    always_comb begin
      issued = '0;
      for (int unsigned p = 0; p < NP; p++) begin
        if (32'(check_peer_i[k]) == p) begin
          issued = issued_q[p][check_src_i[k]];
        end
      end
    end

    `ACB_ASSERT(turn_in_number_order, check_turn_o[k] |-> (check_seq_i[k] == issued))
  end
`endif

endmodule
