module acb_odp_reject
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // routing errors at the admission checks, and those whose response queue has room
    input logic     [NP-1:0] pending_i,
    input logic     [NP-1:0] request_i,
    // only the logged fields are read
    // verilator lint_off UNUSEDSIGNAL
    input acb_msg_t [NP-1:0] lane_msg_i,
    input acb_msg_t          ord_msg_i,
    // verilator lint_on UNUSEDSIGNAL

    // an ordered write or FENCE with a routing error this cycle
    input logic ord_err_i,

    // COMP taken into the lane's response queue, and errors counted in an earlier cycle
    output logic [NP-1:0] reject_o,
    output logic [NP-1:0] held_o,
    // ordered writes and FENCEs are not shown to the commit buffer this cycle
    output logic          ord_hold_o,

    // routing-error COMPs taken and routing errors arriving, with the first of them
    output logic                   route_err_o,
    output logic [ROUTE_ERR_W-1:0] route_err_new_o,
    output logic [LINE_ADDR_W-1:0] route_err_addr_o,
    output logic [      TXN_W-1:0] route_err_txn_o,
    output logic [    AGENT_W-1:0] route_err_agent_o
);

  `include "acb_assert.svh"

  logic     [         NP-1:0]         reject_grant;
  logic     [         NP-1:0]         reject;
  logic     [         NP-1:0]         reject_held_q;
  logic     [         NP-1:0][NP-1:0] reject_before;
  logic     [         NP-1:0][NP-1:0] reject_before_q;
  logic     [         NP-1:0]         reject_new;
  logic     [ROUTE_ERR_W-1:0]         reject_new_count;
  logic                               lanes_first_q;
  // only the logged fields are read
  // verilator lint_off UNUSEDSIGNAL
  acb_msg_t                           reject_msg;
  // verilator lint_on UNUSEDSIGNAL

  // Routing-error COMPs are taken one per cycle for ROUTE_ERRS, oldest first and lowest lane first
  // among those that reached the check together. An older error whose lane FIFO is full holds back
  // the younger ones to keep that order.
  always_comb begin
    for (int unsigned i = 0; i < NP; i++) begin
      for (int unsigned j = 0; j < NP; j++) begin
        if (reject_held_q[i] && reject_held_q[j]) begin
          reject_before[i][j] = reject_before_q[i][j];
        end else if (reject_held_q[i] != reject_held_q[j]) begin
          reject_before[i][j] = reject_held_q[i];
        end else begin
          reject_before[i][j] = (i < j);
        end
      end
    end

    for (int unsigned l = 0; l < NP; l++) begin
      reject_grant[l] = request_i[l];
      for (int unsigned j = 0; j < NP; j++) begin
        if ((j != l) && pending_i[j] && reject_before[j][l]) begin
          reject_grant[l] = 1'b0;
        end
      end
    end
  end

  assign reject = reject_grant & ~{NP{ord_err_i}};

  // An ordered routing error goes ahead of the lanes, but after it has passed over a lane's COMP
  // the ordered requests wait for a cycle. Without this a stream of ordered errors would hold a
  // lane's COMP for as long as the stream lasts. The hold comes from a flop alone, so the lanes'
  // errors stay off the path into the commit buffer.
  assign ord_hold_o = lanes_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_held_q   <= '0;
      reject_before_q <= '0;
      lanes_first_q   <= 1'b0;
    end else begin
      reject_held_q   <= pending_i & ~reject;
      reject_before_q <= reject_before;
      lanes_first_q   <= ord_err_i && (reject_grant != '0);
    end
  end

  // routing errors for the error log and count, in their arrival cycle
  assign reject_new = pending_i & ~reject_held_q;

  always_comb begin
    reject_new_count = ROUTE_ERR_W'(ord_err_i);
    for (int unsigned l = 0; l < NP; l++) begin
      reject_new_count = reject_new_count + ROUTE_ERR_W'(reject_new[l]);
    end
  end

  // the ordered error first, then the lowest lane
  always_comb begin
    reject_msg = ord_msg_i;
    if (!ord_err_i) begin
      reject_msg = '0;
      for (int unsigned l = NP; l > 0; l--) begin
        if (reject_new[l-1]) begin
          reject_msg = lane_msg_i[l-1];
        end
      end
    end
  end

  assign route_err_o       = (|reject) || ord_err_i;
  assign route_err_new_o   = reject_new_count;
  assign route_err_addr_o  = reject_msg.addr;
  assign route_err_txn_o   = reject_msg.txn;
  assign route_err_agent_o = reject_msg.agent;


  assign reject_o          = reject;
  assign held_o            = reject_held_q;

`ifndef SYNTHESIS
  `ACB_ASSERT(one_reject, $onehot0(reject))
  `ACB_ASSERT(lanes_after_ordered, ord_hold_o |-> !ord_err_i)

  for (genvar l = 0; l < NP; l++) begin : g_lane_checks
    `ACB_ASSERT(counted_reject_waits, reject_held_q[l] |-> pending_i[l])
  end
`endif

endmodule
