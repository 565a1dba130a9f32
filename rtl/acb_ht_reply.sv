module acb_ht_reply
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
    input logic                clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [SOCKET_W-1:0] socket_id_i,

    // entries, with the reply's inputs
    input  logic        [     NP-1:0][ENTRIES-1:0]                  want_i,
    input  logic        [ENTRIES-1:0]                               wr_go_i,
    input  logic        [ENTRIES-1:0]                               error_i,
    input  acb_opcode_e [ENTRIES-1:0]                               opcode_i,
    input  acb_state_e  [ENTRIES-1:0]                               hn_state_i,
    input  logic        [ENTRIES-1:0]                               dirty_i,
    input  logic        [ENTRIES-1:0]                               owned_i,
    input  acb_sf_rec_t [ENTRIES-1:0]                               rec_i,
    input  logic        [ENTRIES-1:0][     PEER_W-1:0]              peer_i,
    input  logic        [ENTRIES-1:0][         NP-1:0]              gone_i,
    input  logic        [ENTRIES-1:0]                               hit_i,
    input  logic        [ENTRIES-1:0]                               poison_i,
    input  logic        [ENTRIES-1:0][   SOCKET_W-1:0]              req_socket_i,
    input  logic        [ENTRIES-1:0][    AGENT_W-1:0]              req_agent_i,
    input  logic        [ENTRIES-1:0][      TXN_W-1:0]              req_txn_i,
    input  logic        [ENTRIES-1:0][LINE_ADDR_W-1:0]              addr_i,
    output logic        [     NP-1:0][    ENTRIES-1:0]              take_o,
    output acb_state_e  [     NP-1:0]                               state_o,

    // to the requesters, with the line when the reply carries data
    output logic           [NP-1:0]              link_rsp_valid_o,
    output acb_msg_t       [NP-1:0]              link_rsp_msg_o,
    input  logic           [NP-1:0]              link_rsp_ready_i,
    output logic           [NP-1:0]              lb_read_valid_o,
    input  logic           [NP-1:0]              lb_read_ready_i,
    output logic           [NP-1:0][ LINE_W-1:0] lb_read_line_o,
    output logic           [NP-1:0][AGENT_W-1:0] lb_read_agent_o,
    output logic           [NP-1:0][  TXN_W-1:0] lb_read_txn_o,
    output logic           [NP-1:0]              lb_read_poison_o,
    output acb_grant_tag_t [NP-1:0]              lb_read_grant_tag_o
);

  `include "acb_assert.svh"

  function automatic logic [NP-1:0] peer_bit(logic [PEER_W-1:0] peer);
    return NP'(1) << peer;
  endfunction

  function automatic logic is_cacheable_read(acb_opcode_e opcode);
    return (opcode == OP_RD_SHARED) || (opcode == OP_RD_UNIQUE) || (opcode == OP_CLEAN_UNIQUE);
  endfunction

  // The reply of every entry is decided ahead of the select, so the picked fields drive the
  // message, the take and the granted state without further logic.
  typedef struct packed {
    acb_opcode_e            opcode;
    acb_resp_e              resp;
    acb_state_e             state;
    logic                   data;
    logic                   poison;
    logic [SOCKET_W-1:0]    req_socket;
    logic [AGENT_W-1:0]     req_agent;
    logic [TXN_W-1:0]       req_txn;
    logic [LINE_ADDR_W-1:0] addr;
  } view_t;

  view_t [ENTRIES-1:0] view;

  always_comb begin
    logic others;
    logic kept;
    logic exclusive;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      others = (rec_i[entry].present[NP-1:0] & ~peer_bit(peer_i[entry]) & ~gone_i[entry]) != '0;
      kept = hit_i[entry] && ((rec_i[entry].present[NP-1:0] & peer_bit(peer_i[entry])) != '0);
      exclusive = (hn_state_i[entry] == ST_E) || (hn_state_i[entry] == ST_M);
      view[entry] = '{
          opcode: OP_COMP,
          resp: RESP_OK,
          state: ST_I,
          data: 1'b0,
          poison: poison_i[entry],
          req_socket: req_socket_i[entry],
          req_agent: req_agent_i[entry],
          req_txn: req_txn_i[entry],
          addr: addr_i[entry]
      };
      if (wr_go_i[entry]) begin
        view[entry].opcode = OP_WR_GO;
      end else if (error_i[entry]) begin
        view[entry].resp = RESP_ERR;
      end else if (is_cacheable_read(opcode_i[entry]) || (opcode_i[entry] == OP_RD_DEVICE)) begin
        view[entry].opcode = OP_GRANT;
        view[entry].data   = 1'b1;
        case (opcode_i[entry])
          OP_RD_SHARED: begin
            view[entry].state = ST_S;
            if (dirty_i[entry] && !owned_i[entry]) begin
              // The owner gave its dirty data up in a crossing writeback, so the reader must
              // take the ownership over or the data would be lost with its next clean drop.
              view[entry].state = (!others && exclusive) ? ST_M : ST_O;
            end else if (!others && exclusive) begin
              view[entry].state = hn_state_i[entry];
            end
          end
          OP_RD_UNIQUE, OP_CLEAN_UNIQUE: begin
            view[entry].state = (dirty_i[entry] || (hn_state_i[entry] == ST_M)
                                 || (rec_i[entry].bridge_state == ST_M)) ? ST_M : ST_E;
            if ((opcode_i[entry] == OP_CLEAN_UNIQUE) && kept) begin
              view[entry].opcode = OP_COMP;
              view[entry].data   = 1'b0;
            end
          end
          default: begin
            view[entry].state = ST_I;
          end
        endcase
      end
    end
  end

  for (genvar link = 0; link < NP; link++) begin : g_link
    logic                   pick_valid;
    logic     [INDEX_W-1:0] pick_index;
    logic     [ENTRIES-1:0] pick;
    logic     [ENTRIES-1:0] held;
    logic     [ GROUPS-1:0] group;
    logic                   take;
    logic                   data;
    logic                   valid_q;
    acb_msg_t               msg_q;
    acb_msg_t               msg;
    view_t                  picked;
    logic                   read_valid_q;
    logic     [ LINE_W-1:0] read_line_q;
    logic     [AGENT_W-1:0] read_agent_q;
    logic     [  TXN_W-1:0] read_txn_q;
    logic                   read_poison_q;
    acb_grant_tag_t         read_grant_tag_q;

    acb_rr_pick_staged #(
        .N(ENTRIES)
    ) u_pick (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .want_i  (want_i[link]),
        .take_i  (take),
        .valid_o (pick_valid),
        .index_o (pick_index),
        .onehot_o(pick),
        .held_o  (held),
        .group_o (group)
    );

    acb_staged_mux #(
        .T(view_t),
        .N(ENTRIES)
    ) u_view_mux (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .held_i (held),
        .group_i(group),
        .data_i (view),
        .data_o (picked)
    );

    always_comb begin
      msg              = '0;
      msg.txn          = picked.req_txn;
      msg.rtxn         = {UNIT_HT, SLICE, TXN_INDEX_W'(pick_index)};
      msg.agent        = picked.req_agent;
      msg.addr         = picked.addr;
      msg.src_socket   = socket_id_i;
      msg.dst_socket   = picked.req_socket;
      msg.state        = picked.state;
      msg.opcode       = picked.opcode;
      msg.resp         = picked.resp;
      msg.data_follows = picked.data;
    end

    assign data = picked.data;

    // A GRANT with data leaves with its beat 0 and takes no response slot. Its line-buffer read
    // leaves a register and waits there for the buffer's room.
    assign take = pick_valid
                  && (data ? (!read_valid_q || lb_read_ready_i[link])
                           : (!valid_q || link_rsp_ready_i[link]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else if (take && !data) begin
        valid_q <= 1'b1;
      end else if (link_rsp_ready_i[link]) begin
        valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take && !data) begin
        msg_q <= msg;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q <= 1'b0;
      end else if (take && data) begin
        read_valid_q <= 1'b1;
      end else if (lb_read_ready_i[link]) begin
        read_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take && data) begin
        read_line_q      <= LINE_W'(pick_index);
        read_agent_q     <= picked.req_agent;
        read_txn_q       <= picked.req_txn;
        read_poison_q    <= picked.poison;
        read_grant_tag_q <= '{valid: 1'b1, state: msg.state, resp: msg.resp, rtxn: msg.rtxn};
      end
    end

    assign take_o[link]           = pick & {ENTRIES{take}};
    assign state_o[link]          = msg.state;
    assign link_rsp_valid_o[link] = valid_q;
    assign link_rsp_msg_o[link]   = msg_q;
    assign lb_read_valid_o[link]     = read_valid_q;
    assign lb_read_line_o[link]      = read_line_q;
    assign lb_read_agent_o[link]     = read_agent_q;
    assign lb_read_txn_o[link]       = read_txn_q;
    assign lb_read_poison_o[link]    = read_poison_q;
    assign lb_read_grant_tag_o[link] = read_grant_tag_q;

`ifndef SYNTHESIS
    `ACB_ASSERT(reply_held,
                link_rsp_valid_o[link] && !link_rsp_ready_i[link]
                |=> link_rsp_valid_o[link] && $stable(
                    link_rsp_msg_o[link]
                ))
    `ACB_ASSERT(read_held,
                lb_read_valid_o[link] && !lb_read_ready_i[link]
                |=> lb_read_valid_o[link] && $stable(
                    lb_read_grant_tag_o[link]
                ))
`endif
  end

endmodule
