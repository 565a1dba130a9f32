module acb_rt_link
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned ENTRIES = 192,
    parameter int unsigned SLOT_W = 9,
    parameter int unsigned LINK = 0,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [SOCKET_W-1:0] socket_id_i,

    // entries toward this link's home
    input  logic        [ENTRIES-1:0]                     req_want_i,
    input  logic        [ENTRIES-1:0]                     dat_want_i,
    input  logic        [ENTRIES-1:0]                     ack_want_i,
    input  acb_opcode_e [ENTRIES-1:0]                     opcode_i,
    input  acb_state_e  [ENTRIES-1:0]                     state_i,
    input  logic        [ENTRIES-1:0]                     dirty_i,
    input  logic        [ENTRIES-1:0]                     device_i,
    input  logic        [ENTRIES-1:0][       AGENT_W-1:0] agent_i,
    input  logic        [ENTRIES-1:0]                     ordered_i,
    input  logic        [ENTRIES-1:0][     ORD_SRC_W-1:0] ord_src_i,
    input  logic        [ENTRIES-1:0][     ORD_SEQ_W-1:0] ord_seq_i,
    input  logic        [ENTRIES-1:0][   LINE_ADDR_W-1:0] addr_i,
    input  logic        [ENTRIES-1:0][         TXN_W-1:0] home_txn_i,
    input  logic        [ENTRIES-1:0][BEATS_PER_LINE-1:0] beat_pending_i,
    output logic        [ENTRIES-1:0]                     req_take_o,
    output logic        [ENTRIES-1:0]                     ack_take_o,
    output logic        [ENTRIES-1:0][BEATS_PER_LINE-1:0] beat_take_o,

    // snoop answers for this link
    input  logic                       snoop_rsp_valid_i,
    input  acb_msg_t                   snoop_rsp_msg_i,
    output logic                       snoop_rsp_take_o,
    input  logic                       snoop_dat_valid_i,
    input  logic          [SLOT_W-1:0] snoop_dat_slot_i,
    input  acb_beat_tag_t              snoop_dat_tag_i,
    output logic                       snoop_dat_take_o,

    // line buffer reads for this link's beats
    output logic                       read_valid_o,
    output logic          [SLOT_W-1:0] read_slot_o,
    output acb_beat_tag_t              read_tag_o,
    input  logic                       read_grant_i,

    output logic     req_valid_o,
    output acb_msg_t req_msg_o,
    input  logic     req_ready_i,
    output logic     rsp_valid_o,
    output acb_msg_t rsp_msg_o,
    input  logic     rsp_ready_i
);

  `include "acb_assert.svh"

  // fill levels of the common fifos are not needed here
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned OUT_DEPTH = 2;
  localparam logic [2:0] SOCKETS = 3'(NUM_SOCKETS);
  localparam logic [PEER_W-1:0] HOME_PEER = PEER_W'(LINK);

  function automatic logic [TXN_W-1:0] rt_id(logic [INDEX_W-1:0] index);
    return {UNIT_RT, SLICE, TXN_INDEX_W'(index)};
  endfunction

  typedef struct packed {
    acb_opcode_e            opcode;
    acb_state_e             state;
    logic                   dirty;
    logic                   device;
    logic [AGENT_W-1:0]     agent;
    logic                   ordered;
    logic [ORD_SRC_W-1:0]   ord_src;
    logic [ORD_SEQ_W-1:0]   ord_seq;
    logic [LINE_ADDR_W-1:0] addr;
  } request_view_t;

  typedef struct packed {
    logic [BEATS_PER_LINE-1:0] pending;
    logic [AGENT_W-1:0]        agent;
    logic [TXN_W-1:0]          home_txn;
    logic [LINE_ADDR_W-1:0]    addr;
  } answer_view_t;

  request_view_t [ENTRIES-1:0] request_view;
  answer_view_t  [ENTRIES-1:0] answer_view;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      request_view[entry] = '{
          opcode: opcode_i[entry],
          state: state_i[entry],
          dirty: dirty_i[entry],
          device: device_i[entry],
          agent: agent_i[entry],
          ordered: ordered_i[entry],
          ord_src: ord_src_i[entry],
          ord_seq: ord_seq_i[entry],
          addr: addr_i[entry]
      };
      answer_view[entry] = '{
          pending: beat_pending_i[entry],
          agent: agent_i[entry],
          home_txn: home_txn_i[entry],
          addr: addr_i[entry]
      };
    end
  end

  // requests
  logic                   req_valid;
  logic     [INDEX_W-1:0] req_index;
  logic     [ENTRIES-1:0] req_pick;
  request_view_t          req_view;
  logic                   req_full;
  logic                   req_empty;
  logic                   req_push;
  acb_msg_t               req_msg;

  acb_rr_pick #(
      .N(ENTRIES)
  ) u_req_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (req_want_i),
      .take_i  (req_push),
      .valid_o (req_valid),
      .index_o (req_index),
      .onehot_o(req_pick)
  );

  assign req_push = req_valid && !req_full;

  acb_onehot_mux #(
      .T(request_view_t),
      .N(ENTRIES)
  ) u_req_read (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(req_pick),
      .data_i  (request_view),
      .data_o  (req_view)
  );

  always_comb begin
    req_msg            = '0;
    req_msg.opcode     = req_view.opcode;
    req_msg.state      = req_view.state;
    req_msg.dirty      = req_view.dirty;
    req_msg.device     = req_view.device;
    req_msg.src_socket = socket_id_i;
    req_msg.dst_socket = socket_of(socket_id_i, HOME_PEER, SOCKETS);
    req_msg.agent      = req_view.agent;
    req_msg.ordered    = req_view.ordered;
    req_msg.ord_src    = req_view.ord_src;
    req_msg.ord_seq    = req_view.ord_seq;
    req_msg.txn        = rt_id(req_index);
    req_msg.addr       = req_view.addr;
  end

  acb_fifo #(
      .T    (acb_msg_t),
      .DEPTH(OUT_DEPTH)
  ) u_req_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (req_push),
      .data_i (req_msg),
      .full_o (req_full),
      .pop_i  (req_valid_o && req_ready_i),
      .data_o (req_msg_o),
      .empty_o(req_empty),
      .count_o()
  );

  assign req_valid_o = !req_empty;

  // write beats
  logic               dat_valid;
  logic [INDEX_W-1:0] dat_index;
  logic [ENTRIES-1:0] dat_pick;
  // verilator lint_off UNUSEDSIGNAL
  // the line address is not read for a beat
  answer_view_t       dat_view;
  // verilator lint_on UNUSEDSIGNAL
  logic               dat_beat;
  logic               dat_take;
  logic               prefer_snoop_dat_q;
  logic               use_snoop_dat;
  logic [ SLOT_W-1:0] dat_slot;

  acb_rr_pick #(
      .N(ENTRIES)
  ) u_dat_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (dat_want_i),
      .take_i  (dat_take),
      .valid_o (dat_valid),
      .index_o (dat_index),
      .onehot_o(dat_pick)
  );

  acb_onehot_mux #(
      .T(answer_view_t),
      .N(ENTRIES)
  ) u_dat_read (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(dat_pick),
      .data_i  (answer_view),
      .data_o  (dat_view)
  );

  assign dat_beat         = !dat_view.pending[0];
  assign use_snoop_dat    = snoop_dat_valid_i && (prefer_snoop_dat_q || !dat_valid);
  assign dat_take         = read_grant_i && !use_snoop_dat;
  assign snoop_dat_take_o = read_grant_i && use_snoop_dat;
  assign read_valid_o     = dat_valid || snoop_dat_valid_i;

  always_comb begin
    dat_slot            = '0;
    dat_slot[INDEX_W:0] = {dat_index, dat_beat};
    read_slot_o         = use_snoop_dat ? snoop_dat_slot_i : dat_slot;
    read_tag_o          = snoop_dat_tag_i;
    if (!use_snoop_dat) begin
      read_tag_o       = '0;
      read_tag_o.agent = dat_view.agent;
      read_tag_o.txn   = dat_view.home_txn;
      read_tag_o.beat  = dat_beat;
    end
  end

  // acks and snoop answers
  logic                   ack_valid;
  logic     [INDEX_W-1:0] ack_index;
  logic     [ENTRIES-1:0] ack_pick;
  // verilator lint_off UNUSEDSIGNAL
  // the beats are not read for an ack
  answer_view_t           ack_view;
  // verilator lint_on UNUSEDSIGNAL
  logic                   ack_push;
  logic                   prefer_snoop_rsp_q;
  logic                   use_snoop_rsp;
  logic                   rsp_full;
  logic                   rsp_empty;
  acb_msg_t               ack_msg;

  acb_rr_pick #(
      .N(ENTRIES)
  ) u_ack_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (ack_want_i),
      .take_i  (ack_push),
      .valid_o (ack_valid),
      .index_o (ack_index),
      .onehot_o(ack_pick)
  );

  assign use_snoop_rsp    = snoop_rsp_valid_i && (prefer_snoop_rsp_q || !ack_valid);
  assign ack_push         = ack_valid && !use_snoop_rsp && !rsp_full;
  assign snoop_rsp_take_o = use_snoop_rsp && !rsp_full;

  acb_onehot_mux #(
      .T(answer_view_t),
      .N(ENTRIES)
  ) u_ack_read (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(ack_pick),
      .data_i  (answer_view),
      .data_o  (ack_view)
  );

  always_comb begin
    ack_msg            = '0;
    ack_msg.opcode     = OP_ACK;
    ack_msg.src_socket = socket_id_i;
    ack_msg.dst_socket = socket_of(socket_id_i, HOME_PEER, SOCKETS);
    ack_msg.agent      = ack_view.agent;
    ack_msg.txn        = ack_view.home_txn;
    ack_msg.rtxn       = rt_id(ack_index);
    ack_msg.addr       = ack_view.addr;
  end

  acb_fifo #(
      .T    (acb_msg_t),
      .DEPTH(OUT_DEPTH)
  ) u_rsp_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ack_push || snoop_rsp_take_o),
      .data_i (use_snoop_rsp ? snoop_rsp_msg_i : ack_msg),
      .full_o (rsp_full),
      .pop_i  (rsp_valid_o && rsp_ready_i),
      .data_o (rsp_msg_o),
      .empty_o(rsp_empty),
      .count_o()
  );

  assign rsp_valid_o = !rsp_empty;

  // alternate between snoop traffic and the link's own entries when both wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_snoop_dat_q <= 1'b0;
      prefer_snoop_rsp_q <= 1'b0;
    end else begin
      if (read_grant_i && dat_valid && snoop_dat_valid_i) begin
        prefer_snoop_dat_q <= !use_snoop_dat;
      end
      if (!rsp_full && ack_valid && snoop_rsp_valid_i) begin
        prefer_snoop_rsp_q <= !use_snoop_rsp;
      end
    end
  end

  // entries taken this cycle
  always_comb begin
    req_take_o = req_pick & {ENTRIES{req_push}};
    ack_take_o = ack_pick & {ENTRIES{ack_push}};
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      beat_take_o[entry] = {dat_take && dat_pick[entry] && dat_beat,
                            dat_take && dat_pick[entry] && !dat_beat};
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(req_hold, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_msg_o))
  `ACB_ASSERT(rsp_hold, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_msg_o))
  `ACB_ASSERT(grant_when_asked, read_grant_i |-> read_valid_o)
`endif

  // verilator lint_on PINCONNECTEMPTY

endmodule
