module acb_odp_rsp_in
  import acb_pkg::*;
#(
    parameter int unsigned LANES = 3,
    parameter int unsigned DEPTH = ODP_CREDITS_RSP
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic start_i,

    // die response lanes, two slots each
    input  logic     [LANES-1:0][   DIE_RSP_SLOTS-1:0] die_valid_i,
    input  acb_msg_t [LANES-1:0][   DIE_RSP_SLOTS-1:0] die_msg_i,
    output logic     [LANES-1:0][DIE_RSP_CREDIT_W-1:0] die_credit_o,

    // one port per lane at every slice, never refused
    output logic     [NUM_SLICES-1:0][LANES-1:0] rsp_valid_o,
    output acb_msg_t [NUM_SLICES-1:0][LANES-1:0] rsp_msg_o
);

  `include "acb_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TAKE_W = $clog2(DIE_RSP_SLOTS + 1);

  typedef logic [LANES-1:0] ports_t;

  logic     [     LANES-1:0][PTR_W-1:0]             write_ptr_q;
  logic     [     LANES-1:0][PTR_W-1:0]             read_ptr_q;
  logic     [     LANES-1:0][COUNT_W-1:0]           count_q;
  logic     [     LANES-1:0][TAKE_W-1:0]            pushed;
  logic     [     LANES-1:0][TAKE_W-1:0]            popped;
  logic     [     LANES-1:0]                        first_valid;
  logic     [     LANES-1:0]                        second_valid;
  acb_msg_t [     LANES-1:0]                        first_msg;
  acb_msg_t [     LANES-1:0]                        second_msg;
  logic     [     LANES-1:0][SLICE_W-1:0]           first_slice;
  logic     [     LANES-1:0][SLICE_W-1:0]           second_slice;
  ports_t   [NUM_SLICES-1:0]                        first_used;
  ports_t   [NUM_SLICES-1:0][LANES:0]               used;
  logic     [     LANES-1:0]                        second_go;
  ports_t   [     LANES-1:0]                        second_port;
  logic     [NUM_SLICES-1:0][LANES-1:0]             out_valid;
  acb_msg_t [NUM_SLICES-1:0][LANES-1:0]             out_msg;
  logic     [NUM_SLICES-1:0][LANES-1:0]             rsp_valid_q;
  acb_msg_t [NUM_SLICES-1:0][LANES-1:0]             rsp_msg_q;

  // lane FIFOs, two pushes and two pops per cycle, slot 0 first
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    // flops with two write ports, so kept out of memory inference
    acb_msg_t [DEPTH-1:0] mem_q;

    assign pushed[l] = TAKE_W'(die_valid_i[l][0]) + TAKE_W'(die_valid_i[l][1]);

    always_ff @(posedge clk_i) begin
      if (die_valid_i[l][0]) begin
        mem_q[write_ptr_q[l]] <= die_msg_i[l][0];
      end
      if (die_valid_i[l][1]) begin
        mem_q[PTR_W'(write_ptr_q[l]+PTR_W'(die_valid_i[l][0]))] <= die_msg_i[l][1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q[l] <= '0;
        read_ptr_q[l]  <= '0;
        count_q[l]     <= '0;
      end else begin
        write_ptr_q[l] <= write_ptr_q[l] + PTR_W'(pushed[l]);
        read_ptr_q[l]  <= read_ptr_q[l] + PTR_W'(popped[l]);
        count_q[l]     <= count_q[l] + COUNT_W'(pushed[l]) - COUNT_W'(popped[l]);
      end
    end

    assign first_valid[l]  = (count_q[l] != '0);
    assign second_valid[l] = (count_q[l] > COUNT_W'(1));
    assign first_msg[l]    = mem_q[read_ptr_q[l]];
    assign second_msg[l]   = mem_q[PTR_W'(read_ptr_q[l]+1'b1)];
    assign first_slice[l]  = txn_unpack(first_msg[l].txn).slice;
    assign second_slice[l] = txn_unpack(second_msg[l].txn).slice;

    // credits return as the messages leave for the slices
    // verilator lint_off PINCONNECTEMPTY
    acb_credit_return #(
        .INIT         (DEPTH),
        .RET_W        (DIE_RSP_CREDIT_W),
        .MAX_PER_CYCLE(DIE_RSP_SLOTS),
        .FREE_W       (TAKE_W)
    ) u_credit (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (start_i),
        .free_i   (popped[l]),
        .return_o (die_credit_o[l]),
        .pending_o()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // Every lane's first message goes to port l of its slice at once. A second message takes a free
  // port of its slice, lanes in order, and otherwise leads its lane in the next cycle.
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        first_used[s][l] = first_valid[l] && (first_slice[l] == SLICE_W'(s));
      end
      used[s][0] = first_used[s];
    end

    for (int unsigned l = 0; l < LANES; l++) begin
      ports_t free;
      free           = ~used[second_slice[l]][l];
      second_go[l]   = second_valid[l] && (free != '0);
      second_port[l] = free & (~free + 1'b1);
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        used[s][l+1] = used[s][l];
        if (second_go[l] && (second_slice[l] == SLICE_W'(s))) begin
          used[s][l+1] = used[s][l] | second_port[l];
        end
      end
    end

    for (int unsigned l = 0; l < LANES; l++) begin
      popped[l] = TAKE_W'(first_valid[l]) + TAKE_W'(second_go[l]);
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned port = 0; port < LANES; port++) begin
        out_valid[s][port] = first_used[s][port];
        out_msg[s][port]   = first_msg[port];
        for (int unsigned l = 0; l < LANES; l++) begin
          if (second_go[l] && (second_slice[l] == SLICE_W'(s)) && second_port[l][port]) begin
            out_valid[s][port] = 1'b1;
            out_msg[s][port]   = second_msg[l];
          end
        end
      end
    end
  end

  // registered toward the slices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_msg_q <= out_msg;
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_msg_o   = rsp_msg_q;

`ifndef SYNTHESIS
  // credits the die holds per lane
  logic [LANES-1:0][COUNT_W:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        held_q[l] <= held_q[l] + (COUNT_W + 1)'(die_credit_o[l]) - (COUNT_W + 1)'(pushed[l]);
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    `ACB_ASSERT(within_credit, 32'(pushed[l]) <= 32'(held_q[l]))
    `ACB_ASSERT(credit_bound, 32'(held_q[l]) <= DEPTH)
    `ACB_ASSERT(fifo_within_depth, 32'(count_q[l]) <= DEPTH)
    `ACB_ASSERT(credit_count_in_range, 32'(die_credit_o[l]) <= DIE_RSP_SLOTS)
    // the lane's head always leaves, so every message reaches its slice behind at most those queued
    // ahead of it
    `ACB_ASSERT(head_taken, first_valid[l] |-> popped[l] != '0)
  end

  // messages steered to each port of each slice
  int unsigned port_load[NUM_SLICES][LANES];

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned port = 0; port < LANES; port++) begin
        port_load[s][port] = 32'(first_used[s][port]);
        for (int unsigned l = 0; l < LANES; l++) begin
          port_load[s][port] += 32'(second_go[l] && (second_slice[l] == SLICE_W'(s))
                                    && second_port[l][port]);
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_checks
    for (genvar port = 0; port < LANES; port++) begin : g_port_checks
      `ACB_ASSERT(one_message_per_port, port_load[s][port] <= 1)
    end
  end
`endif

endmodule
