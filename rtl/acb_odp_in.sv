module acb_odp_in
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
    input logic start_i,

    // die lanes toward the bridge
    input  logic      [NP-1:0]                        die_req_valid_i,
    input  acb_msg_t  [NP-1:0]                        die_req_msg_i,
    output logic      [NP-1:0]                        die_req_credit_o,
    input  logic      [NP-1:0]                        die_snp_valid_i,
    input  acb_msg_t  [NP-1:0]                        die_snp_msg_i,
    output logic      [NP-1:0]                        die_snp_credit_o,
    input  logic      [NP-1:0][   DIE_RSP_SLOTS-1:0] die_rsp_valid_i,
    input  acb_msg_t  [NP-1:0][   DIE_RSP_SLOTS-1:0] die_rsp_msg_i,
    output logic      [NP-1:0][DIE_RSP_CREDIT_W-1:0] die_rsp_credit_o,
    input  logic      [NP-1:0]                        die_dat_valid_i,
    input  acb_beat_t [NP-1:0]                        die_dat_beat_i,
    output logic      [NP-1:0]                        die_dat_credit_o,

    // request FIFO heads, taken by the request pipelines
    input  logic     [NP-1:0] req_pop_i,
    output logic     [NP-1:0] req_empty_o,
    output acb_msg_t [NP-1:0] req_head_o,

    // snoops, to the snoop engine of their slice
    output logic     [NUM_SLICES-1:0] snp_valid_o,
    output acb_msg_t [NUM_SLICES-1:0] snp_msg_o,
    input  logic     [NUM_SLICES-1:0] snp_ready_i,

    // responses, one port per lane at each slice, and lane heads of the data staging
    output logic      [NUM_SLICES-1:0][NP-1:0]      rsp_valid_o,
    output acb_msg_t  [NUM_SLICES-1:0][NP-1:0]      rsp_msg_o,
    output logic      [NUM_SLICES-1:0][NP-1:0]      dat_valid_o,
    output acb_beat_t [        NP-1:0]              dat_beat_o,
    input  logic      [NUM_SLICES-1:0][NP-1:0][1:0] dat_written_i
);

  `include "acb_assert.svh"

  logic      [        NP-1:0]         snp_pop;
  logic      [        NP-1:0]         snp_empty;
  acb_msg_t  [        NP-1:0]         snp_head;
  logic      [NUM_SLICES-1:0][NP-1:0] snp_request;
  logic      [NUM_SLICES-1:0][NP-1:0] snp_grant;
  logic      [NUM_SLICES-1:0]         snp_locked_q;
  logic      [NUM_SLICES-1:0][NP-1:0] snp_locked_grant_q;
  logic      [        NP-1:0]         dat_empty;
  logic      [        NP-1:0]         dat_taken;
  acb_beat_t [        NP-1:0]         dat_head;

  // fill levels and pending counts are not needed here
  // verilator lint_off PINCONNECTEMPTY
  for (genvar l = 0; l < NP; l++) begin : g_lane_in
    acb_fifo #(
        .T    (acb_msg_t),
        .DEPTH(ODP_CREDITS_REQ)
    ) u_req_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (die_req_valid_i[l]),
        .data_i (die_req_msg_i[l]),
        .full_o (),
        .pop_i  (req_pop_i[l]),
        .data_o (req_head_o[l]),
        .empty_o(req_empty_o[l]),
        .count_o()
    );

    acb_credit_return #(
        .INIT(ODP_CREDITS_REQ)
    ) u_req_credit (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (start_i),
        .free_i   (req_pop_i[l]),
        .return_o (die_req_credit_o[l]),
        .pending_o()
    );

    acb_fifo #(
        .T    (acb_msg_t),
        .DEPTH(ODP_CREDITS_SNP)
    ) u_snp_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (die_snp_valid_i[l]),
        .data_i (die_snp_msg_i[l]),
        .full_o (),
        .pop_i  (snp_pop[l]),
        .data_o (snp_head[l]),
        .empty_o(snp_empty[l]),
        .count_o()
    );

    acb_credit_return #(
        .INIT(ODP_CREDITS_SNP)
    ) u_snp_credit (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (start_i),
        .free_i   (snp_pop[l]),
        .return_o (die_snp_credit_o[l]),
        .pending_o()
    );

    // The head beat waits for the bank of its slice and side, and frees its credit when the
    // bank takes it.
    acb_fifo_ram #(
        .WIDTH($bits(acb_beat_t)),
        .DEPTH(ODP_CREDITS_DAT)
    ) u_dat_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (die_dat_valid_i[l]),
        .data_i (die_dat_beat_i[l]),
        .full_o (),
        .pop_i  (dat_taken[l]),
        .data_o (dat_head[l]),
        .empty_o(dat_empty[l]),
        .count_o()
    );

    always_comb begin
      dat_taken[l] = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        dat_taken[l] = dat_taken[l] || (dat_written_i[s][l] != '0);
      end
    end

    acb_credit_return #(
        .INIT(ODP_CREDITS_DAT)
    ) u_dat_credit (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (start_i),
        .free_i   (dat_taken[l]),
        .return_o (die_dat_credit_o[l]),
        .pending_o()
    );
  end
  // verilator lint_on PINCONNECTEMPTY

  // responses, two slots per lane
  acb_odp_rsp_in #(
      .LANES(NP),
      .DEPTH(ODP_CREDITS_RSP)
  ) u_rsp_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .die_valid_i (die_rsp_valid_i),
      .die_msg_i   (die_rsp_msg_i),
      .die_credit_o(die_rsp_credit_o),
      .rsp_valid_o (rsp_valid_o),
      .rsp_msg_o   (rsp_msg_o)
  );

  // lane heads by txn slice
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned l = 0; l < NP; l++) begin
        dat_valid_o[s][l] = !dat_empty[l] && (txn_unpack(dat_head[l].tag.txn).slice == SLICE_W'(s));
      end
    end
  end

  assign dat_beat_o = dat_head;

  // snoops by address slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_snp_slice
    logic [NP-1:0] ready_heads;

    always_comb begin
      for (int unsigned l = 0; l < NP; l++) begin
        ready_heads[l] = !snp_empty[l] && (slice_of(snp_head[l].addr) == SLICE_W'(s));
      end
    end

    // keep the offered snoop until the engine takes it
    assign snp_request[s] = snp_locked_q[s] ? snp_locked_grant_q[s] : ready_heads;

    // verilator lint_off PINCONNECTEMPTY
    acb_rr_arb #(
        .N(NP)
    ) u_snp_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (snp_request[s]),
        .grant_o      (snp_grant[s]),
        .grant_index_o(),
        .advance_i    (snp_ready_i[s])
    );
    // verilator lint_on PINCONNECTEMPTY

    assign snp_valid_o[s] = (snp_request[s] != '0);

    always_comb begin
      snp_msg_o[s] = '0;
      for (int unsigned l = 0; l < NP; l++) begin
        snp_msg_o[s] = snp_msg_o[s] | ({MSG_W{snp_grant[s][l]}} & snp_head[l]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snp_locked_q[s]       <= 1'b0;
        snp_locked_grant_q[s] <= '0;
      end else begin
        snp_locked_q[s]       <= snp_valid_o[s] && !snp_ready_i[s];
        snp_locked_grant_q[s] <= snp_grant[s];
      end
    end
  end

  always_comb begin
    snp_pop = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (snp_valid_o[s] && snp_ready_i[s]) begin
        snp_pop = snp_pop | snp_grant[s];
      end
    end
  end

`ifndef SYNTHESIS
  // credits the die holds per lane and channel
  logic [NP-1:0][ODP_CREDIT_W:0] die_req_held_q;
  logic [NP-1:0][ODP_CREDIT_W:0] die_snp_held_q;
  logic [NP-1:0][ODP_CREDIT_W:0] die_dat_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      die_req_held_q <= '0;
      die_snp_held_q <= '0;
      die_dat_held_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NP; l++) begin
        die_req_held_q[l] <= die_req_held_q[l] + die_req_credit_o[l] - die_req_valid_i[l];
        die_snp_held_q[l] <= die_snp_held_q[l] + die_snp_credit_o[l] - die_snp_valid_i[l];
        die_dat_held_q[l] <= die_dat_held_q[l] + die_dat_credit_o[l] - die_dat_valid_i[l];
      end
    end
  end

  // the banks that took each lane's head
  logic [NP-1:0][NUM_SLICES-1:0][1:0] dat_written_lane;

  always_comb begin
    for (int unsigned l = 0; l < NP; l++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        dat_written_lane[l][s] = dat_written_i[s][l];
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_checks
    `ACB_ASSERT(snp_held_until_taken,
                snp_valid_o[s] && !snp_ready_i[s] |=> snp_valid_o[s] && $stable(snp_msg_o[s]))
  end

  for (genvar l = 0; l < NP; l++) begin : g_lane_checks
    `ACB_ASSERT(die_req_within_credit, die_req_valid_i[l] |-> die_req_held_q[l] != '0)
    `ACB_ASSERT(die_snp_within_credit, die_snp_valid_i[l] |-> die_snp_held_q[l] != '0)
    `ACB_ASSERT(die_dat_within_credit, die_dat_valid_i[l] |-> die_dat_held_q[l] != '0)
    `ACB_ASSERT(die_req_credit_bound, 32'(die_req_held_q[l]) <= ODP_CREDITS_REQ)
    `ACB_ASSERT(die_snp_credit_bound, 32'(die_snp_held_q[l]) <= ODP_CREDITS_SNP)
    `ACB_ASSERT(die_dat_credit_bound, 32'(die_dat_held_q[l]) <= ODP_CREDITS_DAT)
    `ACB_ASSERT(die_dat_written_once, $countones(dat_written_lane[l]) <= 1)
    `ACB_ASSERT(die_dat_written_head, dat_taken[l] |-> !dat_empty[l])
  end

`endif

endmodule
