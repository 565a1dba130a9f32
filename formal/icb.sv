module fv_icb
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 2,
    parameter int unsigned DEPTH = 4,
    // sources driven, the others stay idle
    parameter int unsigned USED_SOURCES = 2,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned SENT_PORTS = NP * FLIT_SLOTS,
    localparam int unsigned SLOT_W = $clog2(DEPTH),
    localparam int unsigned SOURCES = 1 << ORD_SRC_W
) (
    input logic                                 clk_i,
    input logic                                 req_valid_i,
    input logic                                 req_fence_i,
    input logic                                 req_error_i,
    input logic [   PEER_W-1:0]                 req_peer_i,
    input logic                                 req_slice_i,
    input logic [ORD_SRC_W-1:0]                 req_src_i,
    input logic [ORD_SEQ_W-1:0]                 req_seq_i,
    input logic                                 req_granted_i,
    input logic                                 req_entry_ok_i,
    input logic [NUM_SLICES-1:0][NP-1:0]        can_alloc_i,
    input logic                                 grant_room_i,
    input logic                                 comp_valid_i,
    input logic [   SLOT_W-1:0]                 comp_slot_i,
    input logic                                 comp_error_i,
    input logic [SENT_PORTS-1:0]                sent_valid_i,
    input logic [SENT_PORTS-1:0][ORD_SRC_W-1:0] sent_src_i,
    input logic                                 rel_ready_i,
    input logic [ORD_SRC_W-1:0]                 watch_src_i
);

  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) reset_q <= 1'b0;
  assign rst_ni = !reset_q;

  logic              accept;
  logic [SLOT_W-1:0] slot;
  logic              rel_valid;
  acb_msg_t          rel_msg;

  acb_icb #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .DEPTH      (DEPTH),
      .SENT_PORTS (SENT_PORTS)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_fence_i      (req_fence_i),
      .req_error_i      (req_error_i),
      .req_peer_i       (req_peer_i),
      .req_slice_i      (req_slice_i),
      .req_agent_i      ('0),
      .req_src_i        (req_src_i),
      .req_seq_i        (req_seq_i),
      .req_txn_i        ('0),
      .req_granted_i    (req_granted_i),
      .req_entry_ok_i   (req_entry_ok_i),
      .req_accept_o     (accept),
      .req_order_retry_o(),
      .req_entry_retry_o(),
      .req_stale_o      (),
      .req_hold_o       (),
      .req_slot_o       (slot),
      .req_number_o     (),
      .wait_valid_i     ('0),
      .wait_src_i       ('0),
      .wait_seq_i       ('0),
      .wait_peer_i      ('0),
      .wait_slice_i     ('0),
      .wait_retry_o     (),
      .can_alloc_i      (can_alloc_i),
      .grant_room_i     (grant_room_i),
      .grant_valid_o    (),
      .grant_write_o    (),
      .grant_agent_o    (),
      .grant_src_o      (),
      .grant_seq_o      (),
      .grant_peer_o     (),
      .grant_slice_o    (),
      .grant_entry_o    (),
      .slot_only_o      (),
      .comp_valid_i     (comp_valid_i),
      .comp_slot_i      (comp_slot_i),
      .comp_error_i     (comp_error_i),
      .lookup_slot_i    ('0),
      .lookup_txn_o     (),
      .lookup_agent_o   (),
      .lookup_src_o     (),
      .lookup_seq_o     (),
      .sent_valid_i     (sent_valid_i),
      .sent_src_i       (sent_src_i),
      .rel_valid_o      (rel_valid),
      .rel_msg_o        (rel_msg),
      .rel_ready_i      (rel_ready_i),
      .rel_route_err_o  ()
  );

  // slots of accepted writes wait for their completion, and accepted writes for their send
  logic [    DEPTH-1:0] waiting_q;
  logic [  SOURCES-1:0] unsent_q;
  logic [ORD_SRC_W-1:0] watch_q;
  logic [ORD_SEQ_W-1:0] released_q;
  logic                 write;

  assign write = !req_fence_i && !req_error_i;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_src_i;
    if (!rst_ni) begin
      waiting_q  <= '0;
      unsent_q   <= '0;
      released_q <= '0;
    end else begin
      if (comp_valid_i) begin
        waiting_q[comp_slot_i] <= 1'b0;
      end
      for (int unsigned k = 0; k < SENT_PORTS; k++) begin
        if (sent_valid_i[k]) begin
          unsent_q[sent_src_i[k]] <= 1'b0;
        end
      end
      if (req_valid_i && accept && write) begin
        waiting_q[slot]     <= 1'b1;
        unsent_q[req_src_i] <= 1'b1;
      end
      if (rel_valid && rel_ready_i && (rel_msg.ord_src == watch_src_i)) begin
        released_q <= released_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (watch_src_i == watch_q);
      assume (32'(req_src_i) < USED_SOURCES);
      assume (!req_valid_i || (32'(req_peer_i) < NP));
      assume (!comp_valid_i || waiting_q[comp_slot_i]);
      for (int unsigned k = 0; k < SENT_PORTS; k++) begin
        assume (!sent_valid_i[k] || unsent_q[sent_src_i[k]]);
      end

      // completions of a source leave in stamp order
      assert (!(rel_valid && (rel_msg.ord_src == watch_src_i)) || (rel_msg.ord_seq == released_q));

      // the depth reaches a source's second completion
      cover (rel_valid && (rel_msg.ord_src == watch_src_i) && (released_q == ORD_SEQ_W'(1)));
    end
  end

endmodule
