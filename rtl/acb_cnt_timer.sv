module acb_cnt_timer
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned N = 192,
    parameter acb_unit_e UNIT = UNIT_HT,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned CLASS_W = $clog2(WAIT_CLASSES)
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [WAIT_CLASSES-1:0]                   step_i,
    input logic [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps_i,

    // the wait of each entry, restarted when it moves on to another
    input logic [N-1:0]                  wait_i,
    input logic [N-1:0][    CLASS_W-1:0] class_i,
    input logic [N-1:0]                  restart_i,
    input logic [N-1:0][         NP-1:0] peers_i,
    input logic [N-1:0][LINE_ADDR_W-1:0] addr_i,

    output logic                   expire_valid_o,
    output logic [         NP-1:0] expire_peers_o,
    output logic [LINE_ADDR_W-1:0] expire_addr_o,
    output logic [      TXN_W-1:0] expire_txn_o,

    // the entry whose expiry is reported, a cycle ahead of the report
    output logic [N-1:0] expire_entry_o
);

  `include "acb_assert.svh"

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0][WAIT_COUNT_W-1:0] count_q;
  logic [N-1:0]                   reported_q;
  logic [N-1:0]                   expired;
  logic                           pick_valid;
  logic [INDEX_W-1:0]             pick_index;
  logic [N-1:0]                   pick_onehot;
  logic                           report;

  // Classes past the last one never step and never expire, so the class index stays in range.
  localparam int unsigned CLASS_SLOTS = 1 << CLASS_W;

  logic [CLASS_SLOTS-1:0]                   class_step;
  logic [CLASS_SLOTS-1:0][WAIT_COUNT_W-1:0] class_steps;

  always_comb begin
    class_step                    = '0;
    class_steps                   = '1;
    class_step[WAIT_CLASSES-1:0]  = step_i;
    class_steps[WAIT_CLASSES-1:0] = steps_i;
  end

  // step boundaries seen since the wait started, a few bits per entry
  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      expired[entry] = wait_i[entry] && !restart_i[entry] && !reported_q[entry]
                       && (count_q[entry] >= class_steps[class_i[entry]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      reported_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        if (!wait_i[entry] || restart_i[entry]) begin
          count_q[entry]    <= '0;
          reported_q[entry] <= 1'b0;
        end else begin
          if (class_step[class_i[entry]] && (count_q[entry] != '1)) begin
            count_q[entry] <= count_q[entry] + 1'b1;
          end
          if (report && pick_onehot[entry]) begin
            reported_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // one expiry reported per cycle
  acb_rr_pick #(
      .N(N)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (expired),
      .take_i  (report),
      .valid_o (pick_valid),
      .index_o (pick_index),
      .onehot_o(pick_onehot)
  );

  assign report = pick_valid && ((expired & pick_onehot) != '0);
  assign expire_entry_o = pick_onehot & {N{report}};

  typedef struct packed {
    logic [NP-1:0]          peers;
    logic [LINE_ADDR_W-1:0] addr;
  } expiry_t;

  expiry_t [N-1:0] expiry;
  expiry_t         picked;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      expiry[entry] = '{peers: peers_i[entry], addr: addr_i[entry]};
    end
  end

  acb_onehot_mux #(
      .T(expiry_t),
      .N(N)
  ) u_expiry_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(pick_onehot),
      .data_i  (expiry),
      .data_o  (picked)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expire_valid_o <= 1'b0;
      expire_peers_o <= '0;
      expire_addr_o  <= '0;
      expire_txn_o   <= '0;
    end else begin
      expire_valid_o <= report;
      expire_peers_o <= picked.peers;
      expire_addr_o  <= picked.addr;
      expire_txn_o   <= {UNIT, SLICE, TXN_INDEX_W'(pick_index)};
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(report_once, report |-> !reported_q[pick_index])

  for (genvar entry = 0; entry < N; entry++) begin : g_class
    `ACB_ASSERT(class_known, wait_i[entry] |-> (32'(class_i[entry]) < WAIT_CLASSES))
  end

  // the fence that follows an expired wait on a peer ends that wait
  for (genvar entry = 0; entry < N; entry++) begin : g_check
    `ACB_ASSERT(peer_wait_ends,
                report && pick_onehot[entry] && (peers_i[entry] != '0)
                |-> ##[1:8] (!wait_i[entry] || restart_i[entry]))
  end
`endif

endmodule
