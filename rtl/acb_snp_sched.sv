module acb_snp_sched
  import acb_pkg::*;
#(
    parameter int unsigned HT_ENTRIES = DEF_HT_DEPTH / NUM_SLICES,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    parameter int unsigned DIE_ENTRIES = 4,
    parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
    parameter int unsigned SEQ_ID_W = 8,
    parameter int unsigned LINE_W = 8,
    localparam int unsigned OWN = DIE_ENTRIES + VB_DEPTH,
    localparam int unsigned OWN_W = $clog2(OWN),
    localparam int unsigned VB_W = $clog2(VB_DEPTH)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [SOCKET_W-1:0] socket_id_i,

    // requests of the own entries, on-die snoops first and evictions after them
    input logic [OWN-1:0]                  want_sf_i,
    input logic [OWN-1:0]                  want_resp_i,
    input logic [OWN-1:0]                  want_hn_req_i,
    input logic [OWN-1:0]                  want_hn_data_i,
    input logic [OWN-1:0]                  lookup_i,
    input logic [OWN-1:0][LINE_ADDR_W-1:0] own_addr_i,

    // picks, and what the entries read back from them
    output logic             take_sf_o,
    output logic [OWN_W-1:0] pick_sf_o,
    output logic             take_resp_o,
    output logic [OWN_W-1:0] pick_resp_o,
    output logic             take_hn_req_o,
    output logic [OWN_W-1:0] pick_hn_req_o,
    output logic             take_hn_data_o,
    output logic [OWN_W-1:0] pick_hn_data_o,
    output logic             sf_release_o,
    output logic [OWN_W-1:0] sf_index_o,

    // record write and answer of the picked on-die snoop
    input acb_sf_rec_t              record_i,
    input acb_msg_t                 resp_msg_i,
    input logic                     resp_data_i,
    input logic        [LINE_W-1:0] resp_line_i,
    input logic                     resp_poison_i,

    // fields of the evictions
    input logic [VB_DEPTH-1:0]                  evict_dirty_i,
    input logic [VB_DEPTH-1:0]                  evict_poison_i,
    input logic [VB_DEPTH-1:0][LINE_ADDR_W-1:0] evict_addr_i,
    input logic [VB_DEPTH-1:0][    AGENT_W-1:0] evict_hn_agent_i,
    input logic [VB_DEPTH-1:0][      TXN_W-1:0] evict_hn_txn_i,
    input logic [VB_DEPTH-1:0][     PEER_W-1:0] evict_peer_i,

    // snoop filter and sequencer release
    output logic                          sf_req_valid_o,
    input  logic                          sf_req_ready_i,
    output acb_sf_op_e                    sf_req_op_o,
    output logic        [LINE_ADDR_W-1:0] sf_req_addr_o,
    output acb_sf_rec_t                   sf_req_rec_o,
    output logic        [      OWN_W-1:0] sf_req_index_o,
    output logic                          seq_release_valid_o,
    output logic        [   SEQ_ID_W-1:0] seq_release_id_o,

    // home node and line buffer
    output logic                   die_req_valid_o,
    output acb_msg_t               die_req_msg_o,
    output logic     [ PEER_W-1:0] die_req_peer_o,
    input  logic                   die_req_ready_i,
    output logic                   die_rsp_valid_o,
    output acb_msg_t               die_rsp_msg_o,
    input  logic                   die_rsp_ready_i,
    output logic                   lb_read_valid_o,
    input  logic                   lb_read_ready_i,
    output logic     [ LINE_W-1:0] lb_read_line_o,
    output logic     [AGENT_W-1:0] lb_read_agent_o,
    output logic     [  TXN_W-1:0] lb_read_txn_o,
    output logic                   lb_read_poison_o
);

  `include "acb_assert.svh"

  localparam int unsigned DIE_BASE = HT_ENTRIES;
  localparam int unsigned EVICT_BASE = HT_ENTRIES + DIE_ENTRIES;
  localparam int unsigned SELECT_SIZE = (OWN < 64) ? OWN : 64;
  localparam int unsigned SELECT_GROUPS = (OWN + SELECT_SIZE - 1) / SELECT_SIZE;

  logic             pick_sf_valid;
  logic [OWN_W-1:0] pick_sf;
  logic             pick_resp_valid;
  logic [OWN_W-1:0] pick_resp;
  logic             pick_hn_req_valid;
  logic [OWN_W-1:0] pick_hn_req;
  logic             pick_hn_data_valid;
  logic [OWN_W-1:0] pick_hn_data;
  logic             take_sf;
  logic             take_resp;
  logic             take_hn_req;
  logic             take_hn_data;
  logic             resp_data;

  logic [  OWN-1:0] grant_sf;
  logic [  OWN-1:0] grant_resp;
  logic [  OWN-1:0] grant_hn_req;
  logic [  OWN-1:0] grant_hn_data;
  logic [  OWN-1:0] held_sf;
  logic [  OWN-1:0] held_hn_req;
  logic [  OWN-1:0] held_hn_data;
  logic [SELECT_GROUPS-1:0] group_sf;
  logic [SELECT_GROUPS-1:0] group_hn_req;
  logic [SELECT_GROUPS-1:0] group_hn_data;

  assign resp_data      = resp_data_i;
  assign take_sf_o      = take_sf;
  assign pick_sf_o      = pick_sf;
  assign take_resp_o    = take_resp;
  assign pick_resp_o    = pick_resp;
  assign take_hn_req_o  = take_hn_req;
  assign pick_hn_req_o  = pick_hn_req;
  assign take_hn_data_o = take_hn_data;
  assign pick_hn_data_o = pick_hn_data;

  acb_rr_pick_staged #(
      .N(OWN)
  ) u_sf_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_sf_i),
      .take_i  (take_sf),
      .valid_o (pick_sf_valid),
      .index_o (pick_sf),
      .onehot_o(grant_sf),
      .held_o  (held_sf),
      .group_o (group_sf)
  );

  acb_rr_pick #(
      .N(OWN)
  ) u_resp_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_resp_i),
      .take_i  (take_resp),
      .valid_o (pick_resp_valid),
      .index_o (pick_resp),
      .onehot_o(grant_resp)
  );

  acb_rr_pick_staged #(
      .N(OWN)
  ) u_hn_req_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_hn_req_i),
      .take_i  (take_hn_req),
      .valid_o (pick_hn_req_valid),
      .index_o (pick_hn_req),
      .onehot_o(grant_hn_req),
      .held_o  (held_hn_req),
      .group_o (group_hn_req)
  );

  acb_rr_pick_staged #(
      .N(OWN)
  ) u_hn_data_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (want_hn_data_i),
      .take_i  (take_hn_data),
      .valid_o (pick_hn_data_valid),
      .index_o (pick_hn_data),
      .onehot_o(grant_hn_data),
      .held_o  (held_hn_data),
      .group_o (group_hn_data)
  );

  // snoop filter requests; an eviction releases its line when its buffer free is accepted
  logic                          sf_valid_q;
  acb_sf_op_e                    sf_op_q;
  logic        [LINE_ADDR_W-1:0] sf_addr_q;
  acb_sf_rec_t                   sf_rec_q;
  logic        [      OWN_W-1:0] sf_index_q;
  acb_sf_op_e                    sf_op;
  acb_sf_rec_t                   sf_rec;
  logic                          sf_release;

  // fields of the picks, read through the two stages of their pickers
  typedef struct packed {
    logic                   lookup;
    logic [LINE_ADDR_W-1:0] addr;
  } sf_view_t;

  typedef struct packed {
    logic                   dirty;
    logic [PEER_W-1:0]      peer;
    logic [LINE_ADDR_W-1:0] addr;
  } hn_req_view_t;

  typedef struct packed {
    logic               poison;
    logic [AGENT_W-1:0] agent;
    logic [TXN_W-1:0]   txn;
  } hn_data_view_t;

  sf_view_t      [     OWN-1:0] sf_view;
  hn_req_view_t  [     OWN-1:0] hn_req_view;
  hn_data_view_t [     OWN-1:0] hn_data_view;
  sf_view_t                     sf_picked;
  hn_req_view_t                 hn_req_picked;
  hn_data_view_t                hn_data_picked;

  always_comb begin
    for (int unsigned own = 0; own < OWN; own++) begin
      sf_view[own] = '{lookup: lookup_i[own], addr: own_addr_i[own]};
    end
    // on-die snoops never write back, so their places read zeros
    hn_req_view  = '0;
    hn_data_view = '0;
    for (int unsigned evict = 0; evict < VB_DEPTH; evict++) begin
      hn_req_view[DIE_ENTRIES+evict] = '{
          dirty: evict_dirty_i[evict],
          peer: evict_peer_i[evict],
          addr: evict_addr_i[evict]
      };
      hn_data_view[DIE_ENTRIES+evict] = '{
          poison: evict_poison_i[evict],
          agent: evict_hn_agent_i[evict],
          txn: evict_hn_txn_i[evict]
      };
    end
  end

  acb_staged_mux #(
      .T(sf_view_t),
      .N(OWN)
  ) u_sf_read (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (held_sf),
      .group_i(group_sf),
      .data_i (sf_view),
      .data_o (sf_picked)
  );

  acb_staged_mux #(
      .T(hn_req_view_t),
      .N(OWN)
  ) u_hn_req_read (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (held_hn_req),
      .group_i(group_hn_req),
      .data_i (hn_req_view),
      .data_o (hn_req_picked)
  );

  acb_staged_mux #(
      .T(hn_data_view_t),
      .N(OWN)
  ) u_hn_data_read (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .held_i (held_hn_data),
      .group_i(group_hn_data),
      .data_i (hn_data_view),
      .data_o (hn_data_picked)
  );

  logic                   pick_sf_lookup;
  logic [LINE_ADDR_W-1:0] pick_sf_addr;
  logic                   hn_req_dirty;
  logic [LINE_ADDR_W-1:0] hn_req_addr;
  logic [    AGENT_W-1:0] hn_data_agent;
  logic [      TXN_W-1:0] hn_data_txn;
  logic                   hn_data_poison;

  assign pick_sf_lookup = sf_picked.lookup;
  assign pick_sf_addr   = sf_picked.addr;
  assign hn_req_dirty   = hn_req_picked.dirty;
  assign hn_req_addr    = hn_req_picked.addr;
  assign hn_data_agent  = hn_data_picked.agent;
  assign hn_data_txn    = hn_data_picked.txn;
  assign hn_data_poison = hn_data_picked.poison;

  always_comb begin
    sf_op  = SF_OP_UPDATE;
    sf_rec = '0;
    if (pick_sf_lookup) begin
      sf_op = SF_OP_LOOKUP;
    end else if (pick_sf >= OWN_W'(DIE_ENTRIES)) begin
      sf_op = SF_OP_VB_FREE;
    end else begin
      sf_rec = record_i;
    end
  end

  assign take_sf = pick_sf_valid && (!sf_valid_q || sf_req_ready_i);
  assign sf_release = sf_valid_q && sf_req_ready_i && (sf_op_q == SF_OP_VB_FREE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sf_valid_q <= 1'b0;
      sf_index_q <= '0;
      sf_op_q    <= SF_OP_LOOKUP;
    end else if (take_sf) begin
      sf_valid_q <= 1'b1;
      sf_index_q <= pick_sf;
      sf_op_q    <= sf_op;
    end else if (sf_req_ready_i) begin
      sf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_sf) begin
      sf_addr_q <= pick_sf_addr;
      sf_rec_q  <= sf_rec;
    end
  end

  assign sf_req_valid_o = sf_valid_q;
  assign sf_req_op_o = sf_op_q;
  assign sf_req_addr_o = sf_addr_q;
  assign sf_req_rec_o = sf_rec_q;
  assign sf_req_index_o = sf_index_q;
  assign sf_release_o = sf_release;
  assign sf_index_o = sf_index_q;
  assign seq_release_valid_o = sf_release;
  assign seq_release_id_o = SEQ_ID_W'(HT_ENTRIES) + SEQ_ID_W'(sf_index_q) - SEQ_ID_W'(DIE_ENTRIES);

  // answers to home-node snoops, with data through the line buffer
  logic     resp_full;
  logic     resp_empty;

  // Snoop answers and eviction data take turns at the line buffer when both want it.
  logic     resp_wants_read;
  logic     data_turn_q;

  // The answers and writebacks leave through queues of two, so a pick never waits for the
  // on-die port's grant of the same cycle.
  assign resp_wants_read = pick_resp_valid && resp_data && !resp_full;
  assign take_resp = pick_resp_valid && !resp_full
                     && (!resp_data || (lb_read_ready_i && !(data_turn_q && pick_hn_data_valid)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_turn_q <= 1'b0;
    end else if (resp_wants_read && pick_hn_data_valid && lb_read_ready_i) begin
      data_turn_q <= !data_turn_q;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_fifo #(
      .T    (acb_msg_t),
      .DEPTH(2)
  ) u_resp_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (take_resp),
      .data_i (resp_msg_i),
      .full_o (resp_full),
      .pop_i  (die_rsp_valid_o && die_rsp_ready_i),
      .data_o (die_rsp_msg_o),
      .empty_o(resp_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign die_rsp_valid_o = !resp_empty;

  // eviction writebacks
  typedef struct packed {
    acb_msg_t          msg;
    logic [PEER_W-1:0] peer;
  } hn_req_out_t;

  logic        hn_req_full;
  logic        hn_req_empty;
  acb_msg_t    hn_req_msg;
  hn_req_out_t hn_req_out;

  assign take_hn_req = pick_hn_req_valid && !hn_req_full;

  always_comb begin
    hn_req_msg            = '0;
    hn_req_msg.opcode     = hn_req_dirty ? OP_WB_DIRTY : OP_WB_CLEAN;
    hn_req_msg.dirty      = hn_req_dirty;
    hn_req_msg.state      = ST_I;
    hn_req_msg.txn        = {UNIT_SNP, SLICE, TXN_INDEX_W'(DIE_BASE) + TXN_INDEX_W'(pick_hn_req)};
    hn_req_msg.addr       = hn_req_addr;
    hn_req_msg.src_socket = socket_id_i;
    hn_req_msg.dst_socket = socket_id_i;
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_fifo #(
      .T    (hn_req_out_t),
      .DEPTH(2)
  ) u_hn_req_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (take_hn_req),
      .data_i ('{msg: hn_req_msg, peer: hn_req_picked.peer}),
      .full_o (hn_req_full),
      .pop_i  (die_req_valid_o && die_req_ready_i),
      .data_o (hn_req_out),
      .empty_o(hn_req_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign die_req_valid_o = !hn_req_empty;
  assign die_req_msg_o   = hn_req_out.msg;
  assign die_req_peer_o  = hn_req_out.peer;

  // line buffer reads: snoop answers first, then eviction data
  logic [VB_W-1:0] hn_data_evict;

  assign hn_data_evict = VB_W'(pick_hn_data - OWN_W'(DIE_ENTRIES));
  assign take_hn_data  = pick_hn_data_valid && lb_read_ready_i
                         && !(resp_wants_read && !data_turn_q);

  always_comb begin
    lb_read_valid_o  = 1'b0;
    lb_read_line_o   = resp_line_i;
    lb_read_agent_o  = resp_msg_i.agent;
    lb_read_txn_o    = resp_msg_i.txn;
    lb_read_poison_o = resp_poison_i;
    if (take_resp && resp_data) begin
      lb_read_valid_o = 1'b1;
    end else if (take_hn_data) begin
      lb_read_valid_o  = 1'b1;
      lb_read_line_o   = LINE_W'(EVICT_BASE) + LINE_W'(hn_data_evict);
      lb_read_agent_o  = hn_data_agent;
      lb_read_txn_o    = hn_data_txn;
      lb_read_poison_o = hn_data_poison;
    end
  end

`ifndef SYNTHESIS
  // an own entry is taken before its scheduler has taken (G + 1) x 64 others
  localparam int unsigned CLASSES = 4;
  localparam int unsigned PICK_GROUP = (OWN < 64) ? OWN : 64;
  localparam int unsigned PICK_GROUPS = (OWN + PICK_GROUP - 1) / PICK_GROUP;
  localparam int unsigned WAIT_BOUND = (PICK_GROUPS + 1) * PICK_GROUP;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  logic [CLASSES-1:0][OWN-1:0]             class_want;
  logic [CLASSES-1:0][OWN-1:0]             class_grant;
  logic [CLASSES-1:0]                      class_take;
  logic [CLASSES-1:0][OWN-1:0][WAIT_W-1:0] waits_q;

  assign class_want  = {want_hn_data_i, want_hn_req_i, want_resp_i, want_sf_i};
  assign class_grant = {grant_hn_data, grant_hn_req, grant_resp, grant_sf};
  assign class_take  = {take_hn_data, take_hn_req, take_resp, take_sf};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waits_q <= '0;
    end else begin
      for (int unsigned class_index = 0; class_index < CLASSES; class_index++) begin
        for (int unsigned own = 0; own < OWN; own++) begin
          if (!class_want[class_index][own]
              || (class_take[class_index] && class_grant[class_index][own])) begin
            waits_q[class_index][own] <= '0;
          end else if (class_take[class_index]
                       && (32'(waits_q[class_index][own]) <= WAIT_BOUND)) begin
            waits_q[class_index][own] <= waits_q[class_index][own] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : g_wait_check
    for (genvar own = 0; own < OWN; own++) begin : g_own_check
      `ACB_ASSERT(wait_bounded, 32'(waits_q[class_index][own]) <= WAIT_BOUND)
    end
  end

  `ACB_ASSERT(resp_held, die_rsp_valid_o && !die_rsp_ready_i |=> die_rsp_valid_o)
  `ACB_ASSERT(wb_held, die_req_valid_o && !die_req_ready_i |=> die_req_valid_o)
  `ACB_ASSERT(sf_req_held, sf_req_valid_o && !sf_req_ready_i |=> sf_req_valid_o)
  `ACB_ASSERT(lb_read_taken, lb_read_valid_o |-> lb_read_ready_i)
`endif

endmodule
