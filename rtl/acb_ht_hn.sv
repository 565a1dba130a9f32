module acb_ht_hn
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned ENTRIES = 192,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    parameter int unsigned LINE_W = 8,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned GROUPS = (ENTRIES + 63) / 64
) (
    input logic                                  clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [SOCKET_W-1:0]                   socket_id_i,
    input logic [      NP-1:0][QOS_WEIGHT_W-1:0] weight_i,
    input logic [      NP-1:0]                   within_floor_i,

    // entries
    input  logic        [NP-1:0][ENTRIES-1:0]                  req_want_i,
    input  logic        [    ENTRIES-1:0]                      ack_want_i,
    input  logic        [    ENTRIES-1:0]                      data_want_i,
    input  acb_opcode_e [    ENTRIES-1:0]                      opcode_i,
    input  logic        [    ENTRIES-1:0][   LINE_ADDR_W-1:0] addr_i,
    input  acb_sf_rec_t [    ENTRIES-1:0]                      rec_i,
    input  logic        [    ENTRIES-1:0][        PEER_W-1:0] peer_i,
    input  logic        [    ENTRIES-1:0][       AGENT_W-1:0] hn_agent_i,
    input  logic        [    ENTRIES-1:0][         TXN_W-1:0] hn_txn_i,
    output logic        [    ENTRIES-1:0]                      req_take_o,
    output logic        [    ENTRIES-1:0]                      ack_take_o,
    output logic        [    ENTRIES-1:0]                      data_take_o,

    // home node
    output logic     die_req_valid_o,
    output acb_msg_t die_req_msg_o,
    input  logic     die_req_ready_i,
    output logic     die_rsp_valid_o,
    output acb_msg_t die_rsp_msg_o,
    input  logic     die_rsp_ready_i,

    // eviction writebacks, each charged to a peer
    input  logic                  evict_valid_i,
    input  acb_msg_t              evict_msg_i,
    input  logic     [PEER_W-1:0] evict_peer_i,
    output logic                  evict_ready_o,

    // write data read from the line buffer
    output logic               lb_read_valid_o,
    input  logic               lb_read_ready_i,
    output logic [ LINE_W-1:0] lb_read_line_o,
    output logic [AGENT_W-1:0] lb_read_agent_o,
    output logic [  TXN_W-1:0] lb_read_txn_o
);

  `include "acb_assert.svh"

  typedef struct packed {
    logic [INDEX_W-1:0]     index;
    acb_opcode_e            opcode;
    logic [LINE_ADDR_W-1:0] addr;
    logic                   shared;
  } request_view_t;

  typedef struct packed {
    logic [AGENT_W-1:0]     agent;
    logic [TXN_W-1:0]       txn;
    logic [LINE_ADDR_W-1:0] addr;
  } answer_view_t;

  typedef struct packed {
    logic [AGENT_W-1:0] agent;
    logic [TXN_W-1:0]   txn;
  } data_view_t;

  request_view_t [ENTRIES-1:0] request_view;
  answer_view_t  [ENTRIES-1:0] answer_view;
  data_view_t    [ENTRIES-1:0] data_entry_view;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      request_view[entry] = '{
          index: INDEX_W'(entry),
          opcode: opcode_i[entry],
          addr: addr_i[entry],
          shared: (rec_i[entry].present[NP-1:0] & ~(NP'(1) << peer_i[entry])) != '0
      };
      answer_view[entry]  = '{agent: hn_agent_i[entry], txn: hn_txn_i[entry], addr: addr_i[entry]};
      data_entry_view[entry] = '{agent: hn_agent_i[entry], txn: hn_txn_i[entry]};
    end
  end

  // requests, round robin per peer and weighted among the peers
  logic          [     NP-1:0]              peer_valid;
  logic          [     NP-1:0][ENTRIES-1:0] peer_onehot;
  logic          [     NP-1:0][ENTRIES-1:0] peer_held;
  logic          [     NP-1:0][ GROUPS-1:0] peer_group;
  logic          [     NP-1:0][ GROUPS-1:0] req_group;
  logic          [     NP-1:0]              peer_grant;
  logic          [     NP-1:0]              peer_take;
  logic          [ENTRIES-1:0]              req_pick;
  logic                                     take_req;
  logic                                     req_valid_q;
  acb_msg_t                                 req_msg_q;
  acb_msg_t                                 req_msg;
  request_view_t                            req_view;

  // verilator lint_off PINCONNECTEMPTY
  for (genvar peer = 0; peer < NP; peer++) begin : g_peer
    acb_rr_pick_staged #(
        .N(ENTRIES)
    ) u_req_pick (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .want_i  (req_want_i[peer]),
        .take_i  (peer_take[peer]),
        .valid_o (peer_valid[peer]),
        .index_o (),
        .onehot_o(peer_onehot[peer]),
        .held_o  (peer_held[peer]),
        .group_o (peer_group[peer])
    );

    assign req_group[peer] = peer_group[peer] & {GROUPS{peer_grant[peer]}};
  end
  // verilator lint_on PINCONNECTEMPTY

  // Writebacks enter a register with a skid entry, so the engine's queue pops on a ready that
  // leaves a flop and a writeback can still be taken in every cycle.
  logic                  evict_valid_q;
  acb_msg_t              evict_msg_q;
  logic     [PEER_W-1:0] evict_peer_q;
  logic                  skid_valid_q;
  acb_msg_t              skid_msg_q;
  logic     [PEER_W-1:0] skid_peer_q;
  logic                  evict_room_q;
  logic                  evict_accept;
  logic                  evict_load;
  logic                  take_evict;

  assign evict_accept = evict_valid_i && evict_room_q;
  assign evict_load   = take_evict || !evict_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_valid_q <= 1'b0;
      skid_valid_q  <= 1'b0;
      evict_room_q  <= 1'b1;
    end else begin
      if (evict_load) begin
        evict_valid_q <= skid_valid_q || evict_accept;
        skid_valid_q  <= 1'b0;
        evict_room_q  <= 1'b1;
      end else if (evict_accept) begin
        skid_valid_q <= 1'b1;
        evict_room_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (evict_load) begin
      evict_msg_q  <= skid_valid_q ? skid_msg_q : evict_msg_i;
      evict_peer_q <= skid_valid_q ? skid_peer_q : evict_peer_i;
    end else if (evict_accept) begin
      skid_msg_q  <= evict_msg_i;
      skid_peer_q <= evict_peer_i;
    end
  end

  assign evict_ready_o = evict_room_q;

  // A peer's writeback and its pick of entries take turns while both wait.
  logic [NP-1:0] evict_mine;
  logic [NP-1:0] evict_pick;
  logic [NP-1:0] source_valid;
  logic [NP-1:0] evict_turn_q;

  always_comb begin
    for (int unsigned peer = 0; peer < NP; peer++) begin
      evict_mine[peer] = evict_valid_q && (evict_peer_q == PEER_W'(peer));
    end
  end

  assign evict_pick   = evict_mine & (~peer_valid | evict_turn_q);
  assign source_valid = peer_valid | evict_mine;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_turn_q <= '0;
    end else begin
      for (int unsigned peer = 0; peer < NP; peer++) begin
        if (take_req && peer_grant[peer] && peer_valid[peer] && evict_mine[peer]) begin
          evict_turn_q[peer] <= !evict_pick[peer];
        end
      end
    end
  end

  // Requests of peers within their floor of home entries go ahead of the others, so that a
  // flooding peer's backlog does not take the HN credits ahead of them. A waiting request of a
  // peer above its floor is passed by at most PASS_LIMIT of them in a row.
  localparam int unsigned PASS_LIMIT = 8;
  localparam int unsigned PASS_W = $clog2(PASS_LIMIT + 1);

  logic     [    NP-1:0] floor_valid;
  logic     [    NP-1:0] pool_valid;
  logic     [    NP-1:0] floor_grant;
  logic     [    NP-1:0] pool_grant;
  logic                  pool_waiting;
  logic                  pool_turn;
  logic                  out_free;
  logic                  swap;
  logic                  unpark;
  logic                  take_floor;
  logic                  take_pool;
  logic     [PASS_W-1:0] passed_q;
  logic     [    NP-1:0] req_peer_q;
  logic                  park_valid_q;
  logic     [    NP-1:0] park_peer_q;
  acb_msg_t              park_msg_q;

  // A peer's requests leave in the order they were picked, so a parked peer is not offered
  // among the floor picks.
  assign floor_valid  = source_valid & within_floor_i & ~(park_valid_q ? park_peer_q : '0);
  assign pool_valid   = source_valid & ~within_floor_i;
  assign pool_waiting = (pool_valid != '0) || park_valid_q;
  assign pool_turn    = pool_waiting && ((floor_valid == '0) || (32'(passed_q) >= PASS_LIMIT));
  assign out_free     = !req_valid_q || die_req_ready_i;

  // A waiting request of a peer now above its floor is parked for a floor request, one at a time.
  assign swap   = req_valid_q && !die_req_ready_i && ((req_peer_q & ~within_floor_i) != '0)
                  && !park_valid_q && !pool_turn && (floor_valid != '0);
  assign unpark = out_free && pool_turn && park_valid_q;

  assign take_req   = (out_free && (pool_turn ? !park_valid_q : (floor_valid != '0))) || swap;
  assign take_floor = take_req && !pool_turn;
  assign take_pool  = take_req && pool_turn;
  assign peer_grant = pool_turn ? pool_grant : floor_grant;

  // verilator lint_off PINCONNECTEMPTY
  acb_wrr_arb #(
      .N       (NP),
      .WEIGHT_W(QOS_WEIGHT_W)
  ) u_floor_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (floor_valid),
      .weight_i     (weight_i),
      .grant_o      (floor_grant),
      .grant_index_o(),
      .advance_i    (take_floor)
  );

  acb_wrr_arb #(
      .N       (NP),
      .WEIGHT_W(QOS_WEIGHT_W)
  ) u_pool_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (pool_valid),
      .weight_i     (weight_i),
      .grant_o      (pool_grant),
      .grant_index_o(),
      .advance_i    (take_pool)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (take_floor && (pool_waiting || swap)) begin
      passed_q <= passed_q + 1'b1;
    end else if (!pool_waiting || (out_free && pool_turn)) begin
      passed_q <= '0;
    end
  end

  acb_onehot_mux #(
      .T(logic [ENTRIES-1:0]),
      .N(NP)
  ) u_req_peer_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(peer_grant),
      .data_i  (peer_onehot),
      .data_o  (req_pick)
  );

  assign peer_take     = peer_grant & ~evict_pick & {NP{take_req}};
  assign take_evict    = take_req && ((peer_grant & evict_pick) != '0);

  // the held pick of each peer first, then the peer and its group
  acb_staged_mux #(
      .T   (request_view_t),
      .N   (ENTRIES),
      .SETS(NP)
  ) u_req_mux (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (peer_held),
      .group_i(req_group),
      .data_i (request_view),
      .data_o (req_view)
  );

  always_comb begin
    req_msg            = '0;
    req_msg.txn        = {UNIT_HT, SLICE, TXN_INDEX_W'(req_view.index)};
    req_msg.addr       = req_view.addr;
    req_msg.src_socket = socket_id_i;
    req_msg.dst_socket = socket_id_i;
    req_msg.state      = ST_I;
    case (req_view.opcode)
      OP_RD_SHARED: req_msg.opcode = OP_RD_SHARED;
      OP_RD_UNIQUE, OP_CLEAN_UNIQUE: req_msg.opcode = OP_RD_UNIQUE;
      OP_RD_DEVICE: begin
        req_msg.opcode = OP_RD_DEVICE;
        req_msg.device = 1'b1;
      end
      OP_WR_DEVICE: begin
        req_msg.opcode = OP_WR_DEVICE;
        req_msg.device = 1'b1;
      end
      default: begin
        req_msg.opcode = OP_WB_DIRTY;
        req_msg.dirty  = 1'b1;
        req_msg.state  = req_view.shared ? ST_S : ST_I;
      end
    endcase
  end

  // output and parking registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_peer_q   <= '0;
      park_valid_q <= 1'b0;
      park_peer_q  <= '0;
    end else begin
      if (take_req || unpark) begin
        req_valid_q <= 1'b1;
        req_peer_q  <= unpark ? park_peer_q : peer_grant;
      end else if (die_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      if (swap) begin
        park_valid_q <= 1'b1;
        park_peer_q  <= req_peer_q;
      end else if (unpark) begin
        park_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_req) begin
      req_msg_q <= take_evict ? evict_msg_q : req_msg;
    end else if (unpark) begin
      req_msg_q <= park_msg_q;
    end
    if (swap) begin
      park_msg_q <= req_msg_q;
    end
  end

  assign die_req_valid_o = req_valid_q;
  assign die_req_msg_o   = req_msg_q;
  assign req_take_o      = req_pick & {ENTRIES{take_req && !take_evict}};

  // acknowledgements
  logic                   ack_valid;
  logic     [ENTRIES-1:0] ack_pick;
  logic     [ENTRIES-1:0] ack_held_pick;
  logic     [ GROUPS-1:0] ack_group;
  logic                   take_ack;
  logic                   ack_valid_q;
  acb_msg_t               ack_msg_q;
  acb_msg_t               ack_msg;
  answer_view_t           ack_view;

  // verilator lint_off PINCONNECTEMPTY
  acb_rr_pick_staged #(
      .N(ENTRIES)
  ) u_ack_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (ack_want_i),
      .take_i  (take_ack),
      .valid_o (ack_valid),
      .index_o (),
      .onehot_o(ack_pick),
      .held_o  (ack_held_pick),
      .group_o (ack_group)
  );
  // verilator lint_on PINCONNECTEMPTY

  acb_staged_mux #(
      .T(answer_view_t),
      .N(ENTRIES)
  ) u_ack_mux (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (ack_held_pick),
      .group_i(ack_group),
      .data_i (answer_view),
      .data_o (ack_view)
  );

  always_comb begin
    ack_msg            = '0;
    ack_msg.opcode     = OP_ACK;
    ack_msg.txn        = ack_view.txn;
    ack_msg.agent      = ack_view.agent;
    ack_msg.addr       = ack_view.addr;
    ack_msg.src_socket = socket_id_i;
    ack_msg.dst_socket = socket_id_i;
  end

  assign take_ack = ack_valid && (!ack_valid_q || die_rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
    end else if (take_ack) begin
      ack_valid_q <= 1'b1;
    end else if (die_rsp_ready_i) begin
      ack_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_ack) begin
      ack_msg_q <= ack_msg;
    end
  end

  assign die_rsp_valid_o = ack_valid_q;
  assign die_rsp_msg_o   = ack_msg_q;
  assign ack_take_o      = ack_pick & {ENTRIES{take_ack}};

  // write data
  logic                   data_valid;
  logic     [INDEX_W-1:0] data_index;
  logic     [ENTRIES-1:0] data_pick;
  logic     [ENTRIES-1:0] data_held_pick;
  logic     [ GROUPS-1:0] data_group;
  logic                   take_data;
  data_view_t             data_view;
  logic                   read_valid_q;
  logic     [ LINE_W-1:0] read_line_q;
  data_view_t             read_view_q;

  acb_rr_pick_staged #(
      .N(ENTRIES)
  ) u_data_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (data_want_i),
      .take_i  (take_data),
      .valid_o (data_valid),
      .index_o (data_index),
      .onehot_o(data_pick),
      .held_o  (data_held_pick),
      .group_o (data_group)
  );

  acb_staged_mux #(
      .T(data_view_t),
      .N(ENTRIES)
  ) u_data_mux (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (data_held_pick),
      .group_i(data_group),
      .data_i (data_entry_view),
      .data_o (data_view)
  );

  // the read leaves a register and waits there for the line buffer's room
  assign take_data = data_valid && (!read_valid_q || lb_read_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else if (take_data) begin
      read_valid_q <= 1'b1;
    end else if (lb_read_ready_i) begin
      read_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_data) begin
      read_line_q <= LINE_W'(data_index);
      read_view_q <= data_view;
    end
  end

  assign lb_read_valid_o = read_valid_q;
  assign lb_read_line_o  = read_line_q;
  assign lb_read_agent_o = read_view_q.agent;
  assign lb_read_txn_o   = read_view_q.txn;
  assign data_take_o     = data_pick & {ENTRIES{take_data}};

`ifndef SYNTHESIS
  // every other peer's full weight, and a turn of the peers above their floor after each
  // PASS_LIMIT requests, twice as a peer's writeback and its entries take turns
  localparam int unsigned TURN_BOUND = ((NP - 1) * (1 << QOS_WEIGHT_W) + 1) * (PASS_LIMIT + 1);
  localparam int unsigned PEER_BOUND = 2 * TURN_BOUND + 1;

  logic [NP-1:0][$clog2(PEER_BOUND+2)-1:0] peer_waits_q;
  logic [$clog2(PEER_BOUND+2)-1:0]         evict_waits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_waits_q <= '0;
    end else if (!evict_valid_q || take_evict) begin
      evict_waits_q <= '0;
    end else if (take_req && (32'(evict_waits_q) <= PEER_BOUND)) begin
      evict_waits_q <= evict_waits_q + 1'b1;
    end
  end

  `ACB_ASSERT(evict_wait_bounded, 32'(evict_waits_q) <= PEER_BOUND)
  `ACB_ASSERT(evict_take_valid, take_evict |-> evict_valid_q)
  `ACB_ASSERT(evict_held, evict_valid_q && !take_evict |=> evict_valid_q && $stable(evict_peer_q))
  `ACB_ASSERT(evict_offer_held, evict_valid_i && !evict_ready_o |=> evict_valid_i)
  `ACB_ASSERT(evict_skid_behind, skid_valid_q |-> evict_valid_q)
  `ACB_ASSERT(read_held, lb_read_valid_o && !lb_read_ready_i |=> lb_read_valid_o && $stable(
              lb_read_line_o))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_waits_q <= '0;
    end else begin
      for (int unsigned peer = 0; peer < NP; peer++) begin
        if (!peer_valid[peer] || peer_take[peer]) begin
          peer_waits_q[peer] <= '0;
        end else if (take_req && (32'(peer_waits_q[peer]) <= PEER_BOUND)) begin
          peer_waits_q[peer] <= peer_waits_q[peer] + 1'b1;
        end
      end
    end
  end

  for (genvar peer = 0; peer < NP; peer++) begin : g_peer_check
    `ACB_ASSERT(peer_wait_bounded, 32'(peer_waits_q[peer]) <= PEER_BOUND)
  end

  `ACB_ASSERT(req_held, die_req_valid_o && !die_req_ready_i |=> die_req_valid_o)
  `ACB_ASSERT(ack_held, die_rsp_valid_o && !die_rsp_ready_i |=> die_rsp_valid_o)
  `ACB_ASSERT(req_pick_onehot, $onehot0(req_pick))
  `ACB_ASSERT(pool_passed_bounded, 32'(passed_q) <= PASS_LIMIT)
  `ACB_ASSERT(park_one, swap |-> !park_valid_q)
  `ACB_ASSERT(park_other_peer, swap |-> (req_peer_q & peer_grant) == '0)
  `ACB_ASSERT(take_or_unpark, !(take_req && unpark))

  // a parked request leaves after at most PASS_LIMIT floor requests
  logic [PASS_W:0] park_waits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_waits_q <= '0;
    end else if (!park_valid_q || unpark) begin
      park_waits_q <= '0;
    end else if (take_req && (32'(park_waits_q) <= PASS_LIMIT)) begin
      park_waits_q <= park_waits_q + 1'b1;
    end
  end

  `ACB_ASSERT(park_wait_bounded, 32'(park_waits_q) <= PASS_LIMIT)
`endif

endmodule
