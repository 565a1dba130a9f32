module acb_rt_die
  import acb_pkg::*;
  import acb_rt_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned N = 24,
    parameter int unsigned SLOT_W = 9,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [SOCKET_W-1:0] socket_id_i,

    // entry state
    input kind_e    [N-1:0]                     kind_i,
    input logic     [N-1:0]                     busy_i,
    input logic     [N-1:0]                     owner_i,
    input logic     [N-1:0]                     answered_i,
    input logic     [N-1:0]                     comp_i,
    input logic     [N-1:0]                     cd_wr_go_i,
    input logic     [N-1:0]                     cd_rsp_i,
    input logic     [N-1:0]                     cd_rsp_out_i,
    input logic     [N-1:0][BEATS_PER_LINE-1:0] beat_in_i,
    input logic     [N-1:0][BEATS_PER_LINE-1:0] beat_pending_i,
    input logic     [N-1:0][BEATS_PER_LINE-1:0] poison_i,
    input request_t [N-1:0]                     request_i,
    input answer_t  [N-1:0]                     answer_i,

    // responses, and the entries whose response is taken or leaves the port
    output logic             die_rsp_valid_o,
    output acb_msg_t         die_rsp_msg_o,
    input  logic             die_rsp_ready_i,
    output logic     [N-1:0] die_rsp_pick_o,
    output logic             die_rsp_push_o,
    output logic     [N-1:0] die_rsp_out_o,

    // line buffer reads for read data, and the entry and beat read
    output logic                       read_valid_o,
    output logic          [SLOT_W-1:0] read_slot_o,
    output acb_beat_tag_t              read_tag_o,
    input  logic                       read_grant_i,
    output logic          [     N-1:0] die_dat_pick_o,
    output logic                       die_dat_beat_o
);

  `include "acb_assert.svh"

  // fill levels of the common fifo are not needed here
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned OUT_DEPTH = 2;
  localparam logic [2:0] SOCKETS = 3'(NUM_SOCKETS);

  function automatic logic [TXN_W-1:0] rt_id(logic [INDEX_W-1:0] index);
    return {UNIT_RT, SLICE, TXN_INDEX_W'(index)};
  endfunction

  function automatic logic [SLOT_W-1:0] rt_slot(logic [INDEX_W-1:0] index, logic beat);
    logic [SLOT_W-1:0] slot;
    slot            = '0;
    slot[INDEX_W:0] = {index, beat};
    return slot;
  endfunction

  // responses to the caching domain
  logic                   die_rsp_want_valid;
  logic     [      N-1:0] die_rsp_want;
  logic     [INDEX_W-1:0] die_rsp_index;
  logic                   die_rsp_full;
  logic                   die_rsp_empty;
  acb_msg_t               die_rsp_msg;

  // A write's COMP waits until both beats of the CD are in, also after an error COMP or a fence,
  // because the CD sends its beats after WR_GO and no beat may arrive for a write that has ended.
  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      case (kind_i[entry])
        KIND_READ, KIND_DEVICE_READ: die_rsp_want[entry] = answered_i[entry] && !cd_rsp_i[entry];
        KIND_WRITE: begin
          die_rsp_want[entry] = !cd_wr_go_i[entry]
                                || (comp_i[entry] && (&beat_in_i[entry]) && !cd_rsp_i[entry]);
        end
        KIND_CLEAN: die_rsp_want[entry] = comp_i[entry] && !cd_rsp_i[entry];
        default: die_rsp_want[entry] = owner_i[entry] && !cd_rsp_i[entry];
      endcase
      die_rsp_want[entry] = die_rsp_want[entry] && busy_i[entry];
    end
  end

  acb_rr_pick #(
      .N(N)
  ) u_die_rsp_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (die_rsp_want),
      .take_i  (die_rsp_push_o),
      .valid_o (die_rsp_want_valid),
      .index_o (die_rsp_index),
      .onehot_o(die_rsp_pick_o)
  );

  assign die_rsp_push_o = die_rsp_want_valid && !die_rsp_full;

  typedef struct packed {
    request_t request;
    answer_t  answer;
    kind_e    kind;
    logic     cd_wr_go;
  } rsp_view_t;

  rsp_view_t [N-1:0] rsp_view;
  // verilator lint_off UNUSEDSIGNAL
  // the request's own state and flags are not answered
  rsp_view_t         rsp_picked;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      rsp_view[entry] = '{
          request: request_i[entry],
          answer: answer_i[entry],
          kind: kind_i[entry],
          cd_wr_go: cd_wr_go_i[entry]
      };
    end
  end

  acb_onehot_mux #(
      .T(rsp_view_t),
      .N(N)
  ) u_rsp_read (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(die_rsp_pick_o),
      .data_i  (rsp_view),
      .data_o  (rsp_picked)
  );

  always_comb begin
    answer_t answer;
    answer                 = rsp_picked.answer;
    die_rsp_msg            = '0;
    die_rsp_msg.src_socket = socket_of(socket_id_i, rsp_picked.request.peer, SOCKETS);
    die_rsp_msg.dst_socket = socket_id_i;
    die_rsp_msg.agent      = rsp_picked.request.agent;
    die_rsp_msg.txn        = rsp_picked.request.cd_txn;
    die_rsp_msg.rtxn       = rt_id(die_rsp_index);
    die_rsp_msg.addr       = rsp_picked.request.addr;
    die_rsp_msg.opcode     = OP_COMP;
    die_rsp_msg.resp       = answer.resp;
    die_rsp_msg.state      = answer.state;
    case (rsp_picked.kind)
      KIND_READ, KIND_DEVICE_READ: begin
        die_rsp_msg.opcode       = answer.comp ? OP_COMP : OP_GRANT;
        die_rsp_msg.dirty        = answer.dirty;
        die_rsp_msg.data_follows = answer.data_follows;
      end
      KIND_WRITE: begin
        die_rsp_msg.ordered = rsp_picked.request.ordered;
        die_rsp_msg.ord_src = rsp_picked.request.ord_src;
        die_rsp_msg.ord_seq = rsp_picked.request.ord_seq;
        if (!rsp_picked.cd_wr_go) begin
          die_rsp_msg.opcode = OP_WR_GO;
          die_rsp_msg.resp   = RESP_OK;
          die_rsp_msg.state  = ST_I;
        end
      end
      KIND_CLEAN: begin
      end
      default: begin
        die_rsp_msg.resp  = RESP_ERR;
        die_rsp_msg.state = ST_I;
      end
    endcase
  end

  acb_fifo #(
      .T    (acb_msg_t),
      .DEPTH(OUT_DEPTH)
  ) u_die_rsp_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (die_rsp_push_o),
      .data_i (die_rsp_msg),
      .full_o (die_rsp_full),
      .pop_i  (die_rsp_valid_o && die_rsp_ready_i),
      .data_o (die_rsp_msg_o),
      .empty_o(die_rsp_empty),
      .count_o()
  );

  assign die_rsp_valid_o = !die_rsp_empty;

  // read beats follow their grant out of the port
  logic [INDEX_W-1:0] die_rsp_out_index;

  assign die_rsp_out_index = die_rsp_msg_o.rtxn[INDEX_W-1:0];

  always_comb begin
    die_rsp_out_o = '0;
    if (die_rsp_valid_o && die_rsp_ready_i && (die_rsp_msg_o.opcode == OP_GRANT)) begin
      die_rsp_out_o[die_rsp_out_index] = 1'b1;
    end
  end

  // read data to the caching domain
  logic               die_dat_pick_valid;
  logic [      N-1:0] die_dat_want;
  logic [INDEX_W-1:0] die_dat_index;
  logic [AGENT_W-1:0] die_dat_agent;
  logic [  TXN_W-1:0] die_dat_txn;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      die_dat_want[entry] = busy_i[entry] && cd_rsp_out_i[entry] && answer_i[entry].data_follows
                            && ((kind_i[entry] == KIND_READ) || (kind_i[entry] == KIND_DEVICE_READ))
                            && (beat_pending_i[entry] != '0);
    end
  end

  acb_rr_pick #(
      .N(N)
  ) u_die_dat_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (die_dat_want),
      .take_i  (read_grant_i),
      .valid_o (die_dat_pick_valid),
      .index_o (die_dat_index),
      .onehot_o(die_dat_pick_o)
  );

  logic die_dat_poison;

  typedef struct packed {
    logic                      first_pending;
    logic [BEATS_PER_LINE-1:0] poison;
    logic [AGENT_W-1:0]        agent;
    logic [TXN_W-1:0]          cd_txn;
  } dat_view_t;

  dat_view_t [N-1:0] dat_view;
  dat_view_t         dat_picked;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      dat_view[entry] = '{
          first_pending: beat_pending_i[entry][0],
          poison: poison_i[entry],
          agent: request_i[entry].agent,
          cd_txn: request_i[entry].cd_txn
      };
    end
  end

  acb_onehot_mux #(
      .T(dat_view_t),
      .N(N)
  ) u_dat_read (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(die_dat_pick_o),
      .data_i  (dat_view),
      .data_o  (dat_picked)
  );

  assign die_dat_beat_o = !dat_picked.first_pending;
  assign die_dat_agent  = dat_picked.agent;
  assign die_dat_txn    = dat_picked.cd_txn;
  assign die_dat_poison = dat_picked.poison[die_dat_beat_o];

  assign read_valid_o = die_dat_pick_valid;
  assign read_slot_o  = rt_slot(die_dat_index, die_dat_beat_o);

  always_comb begin
    read_tag_o        = '0;
    read_tag_o.agent  = die_dat_agent;
    read_tag_o.txn    = die_dat_txn;
    read_tag_o.beat   = die_dat_beat_o;
    read_tag_o.poison = die_dat_poison;
  end

  // verilator lint_on PINCONNECTEMPTY

`ifndef SYNTHESIS
  state_set_t picked_granted;

  assign picked_granted = grant_states(rsp_picked.request.opcode);

  `ACB_ASSERT(die_grant_with_data,
              die_rsp_valid_o && (die_rsp_msg_o.opcode == OP_GRANT) |-> die_rsp_msg_o.data_follows)
  `ACB_ASSERT(die_grant_granted,
              die_rsp_push_o && (die_rsp_msg.opcode == OP_GRANT)
              |-> (die_rsp_msg.resp == RESP_OK) && picked_granted[die_rsp_msg.state])
  `ACB_ASSERT(die_comp_granted,
              die_rsp_push_o && (die_rsp_msg.opcode == OP_COMP) && (die_rsp_msg.resp != RESP_ERR)
              && (rsp_picked.request.opcode == OP_CLEAN_UNIQUE)
              |-> (die_rsp_msg.resp == RESP_OK) && picked_granted[die_rsp_msg.state])
`endif

endmodule
