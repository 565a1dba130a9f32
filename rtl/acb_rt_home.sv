module acb_rt_home
  import acb_pkg::*;
  import acb_rt_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned N = 24,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic [NP-1:0] fence_i,

    // containment time base and expired waits on a home
    input  logic [WAIT_CLASSES-1:0]                   step_i,
    input  logic [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps_i,
    output logic                                      expire_valid_o,
    output logic [          NP-1:0]                   expire_peers_o,
    output logic [ LINE_ADDR_W-1:0]                   expire_addr_o,
    output logic [       TXN_W-1:0]                   expire_txn_o,

    // link responses and beats, and die acks
    input  logic           [NP-1:0] link_rsp_valid_i,
    input  acb_msg_t       [NP-1:0] link_rsp_msg_i,
    // verilator lint_off UNUSEDSIGNAL
    // beat data, die answers but their ids, and requests but their peers and opcodes, are
    // read elsewhere
    input  acb_beat_t      [NP-1:0] link_dat_beat_i,
    input  acb_msg_t       [NP-1:0] die_rsp_msg_i,
    input  request_t       [ N-1:0] request_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [NP-1:0] link_dat_valid_i,
    input  acb_grant_tag_t [NP-1:0] link_dat_grant_tag_i,
    input  logic           [NP-1:0] link_dat_ready_i,
    output logic           [NP-1:0] link_idle_o,
    input  logic           [NP-1:0] die_rsp_valid_i,

    // entry state
    input kind_e   [N-1:0]                     kind_i,
    input logic    [N-1:0]                     busy_i,
    input logic    [N-1:0]                     owner_i,
    input logic    [N-1:0]                     req_sent_i,
    input logic    [N-1:0]                     answered_i,
    input logic    [N-1:0]                     wr_go_i,
    input logic    [N-1:0]                     comp_i,
    input logic    [N-1:0][BEATS_PER_LINE-1:0] beat_in_i,
    input logic    [N-1:0][BEATS_PER_LINE-1:0] poison_i,
    input answer_t [N-1:0]                     answer_i,
    input logic    [N-1:0][   LINE_ADDR_W-1:0] line_addr_i,

    // answers, acks and fence ends per entry
    output logic     [ N-1:0] home_arrive_o,
    output acb_msg_t [ N-1:0] home_msg_o,
    output logic     [ N-1:0] ack_arrive_o,
    output logic     [ N-1:0] fence_end_o,
    output logic     [ N-1:0] fence_poison_o,
    output acb_txn_t [NP-1:0] home_txn_o,
    output acb_txn_t [NP-1:0] link_beat_txn_o,
    output logic     [NP-1:0] beat_ok_o
);

  // the timer's entry number is not needed here
  // verilator lint_off PINCONNECTEMPTY

  // home answers come as link messages (sources 0 to NP-1) or as GRANTs with beat 0 (NP up)
  localparam int unsigned SOURCES = 2 * NP;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);

  // entries waiting on their home, per opcode
  logic       [ N-1:0]               grant_wait;
  logic       [ N-1:0]               comp_wait;
  logic       [ N-1:0]               comp_ok_wait;
  logic       [ N-1:0]               wr_go_wait;
  logic       [ N-1:0]               data_wait;
  state_set_t [ N-1:0]               answer_states;
  acb_txn_t   [NP-1:0]               ack_txn;
  logic       [NP-1:0]               answer_ok;
  logic       [NP-1:0]               beat_grant;
  logic       [NP-1:0]               beat_clash;
  logic       [NP-1:0]               link_idle_q;
  logic       [ N-1:0][SOURCE_W-1:0] home_source;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      automatic logic sent = busy_i[entry] && req_sent_i[entry];
      automatic logic read = (kind_i[entry] == KIND_READ) || (kind_i[entry] == KIND_DEVICE_READ);
      automatic logic write = kind_i[entry] == KIND_WRITE;
      automatic logic clean = kind_i[entry] == KIND_CLEAN;
      grant_wait[entry] = sent && read && !answered_i[entry];
      wr_go_wait[entry] = sent && write && !wr_go_i[entry];
      comp_wait[entry] = (grant_wait[entry] && (beat_in_i[entry] == '0))
                         || (sent && ((write && wr_go_i[entry]) || clean) && !comp_i[entry]);
      comp_ok_wait[entry] = comp_wait[entry]
                            && (!read || (request_i[entry].opcode == OP_CLEAN_UNIQUE));
      data_wait[entry] = sent && read;
      // states of a read's GRANT tag or a CLEAN_UNIQUE's COMP, any for a write's COMP
      answer_states[entry] = read ? grant_states(request_i[entry].opcode) : '1;
    end
  end

  // A read's GRANT comes only with its beat 0, never as a message. A read other than a
  // CLEAN_UNIQUE takes only an error COMP, because any other would complete it without data.
  // A COMP RESP_OK must carry a state its entry can be given, and a COMP with a resp that is
  // neither RESP_OK nor RESP_ERR waits nowhere.
  function automatic logic answer_waits(acb_opcode_e opcode, acb_resp_e resp, logic state_ok,
                                        logic comp, logic comp_ok, logic wr_go);
    case (opcode)
      OP_COMP: begin
        if (resp == RESP_ERR) begin
          return comp;
        end
        return (resp == RESP_OK) && comp_ok && state_ok;
      end
      OP_WR_GO: return wr_go;
      default:  return 1'b0;
    endcase
  endfunction

  // Answers and beats read their entry by the index they carry. The fields read are padded
  // to a power of two, so an index past the last entry reads an entry that waits on nothing.
  localparam int unsigned SPAN = 1 << INDEX_W;

  typedef struct packed {
    logic                      grant_wait;
    logic                      comp_wait;
    logic                      comp_ok_wait;
    logic                      wr_go_wait;
    logic                      data_wait;
    state_set_t                answer_states;
    logic [PEER_W-1:0]         peer;
    logic [BEATS_PER_LINE-1:0] beat_in;
    logic                      answered;
    logic                      data_follows;
  } wait_view_t;

  wait_view_t [SPAN-1:0] wait_view;

  always_comb begin
    wait_view = '0;
    for (int unsigned entry = 0; entry < N; entry++) begin
      wait_view[entry] = '{
          grant_wait: grant_wait[entry],
          comp_wait: comp_wait[entry],
          comp_ok_wait: comp_ok_wait[entry],
          wr_go_wait: wr_go_wait[entry],
          data_wait: data_wait[entry],
          answer_states: answer_states[entry],
          peer: request_i[entry].peer,
          beat_in: beat_in_i[entry],
          answered: answered_i[entry],
          data_follows: answer_i[entry].data_follows
      };
    end
  end

  // an answer or beat must name an entry waiting on the home of its link
  always_comb begin
    for (int unsigned link = 0; link < NP; link++) begin
      // an answer and a beat each read only their own fields
      // verilator lint_off UNUSEDSIGNAL
      automatic wait_view_t answer_entry;
      automatic wait_view_t beat_entry;
      // verilator lint_on UNUSEDSIGNAL
      automatic logic tag_ok;
      home_txn_o[link] = acb_txn_t'(link_rsp_msg_i[link].txn);
      link_beat_txn_o[link] = acb_txn_t'(link_dat_beat_i[link].tag.txn);
      answer_entry = wait_view[INDEX_W'(home_txn_o[link].index)];
      beat_entry = wait_view[INDEX_W'(link_beat_txn_o[link].index)];
      answer_ok[link] = (32'(home_txn_o[link].index) < N) &&
          answer_waits(link_rsp_msg_i[link].opcode, link_rsp_msg_i[link].resp,
                       answer_entry.answer_states[link_rsp_msg_i[link].state],
                       answer_entry.comp_wait, answer_entry.comp_ok_wait,
                       answer_entry.wr_go_wait) && (answer_entry.peer == PEER_W'(link));
      // A GRANT tag with RESP_ERR, or with a state its read is never granted, leaves beat 0
      // untaken like a beat for an idle entry, so the state never reaches the die.
      tag_ok = (link_dat_grant_tag_i[link].resp == RESP_OK)
               && beat_entry.answer_states[link_dat_grant_tag_i[link].state];

      // beat 0 brings the GRANT, and no beat follows a COMP
      beat_ok_o[link] = (32'(link_beat_txn_o[link].index) < N) && beat_entry.data_wait
                      && (beat_entry.peer == PEER_W'(link))
                      && !beat_entry.beat_in[link_dat_beat_i[link].tag.beat]
                      && (link_dat_grant_tag_i[link].valid ? (beat_entry.grant_wait && tag_ok)
                          : (!beat_entry.answered || beat_entry.data_follows));
      beat_grant[link] = link_dat_valid_i[link] && link_dat_ready_i[link] && beat_ok_o[link]
                         && link_dat_grant_tag_i[link].valid;
      // a COMP passes the check of its entry beside either beat of the same cycle
      beat_clash[link] = link_dat_valid_i[link] && link_dat_ready_i[link] && beat_ok_o[link]
                         && link_rsp_valid_i[link] && answer_ok[link]
                         && (home_txn_o[link].index == link_beat_txn_o[link].index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_idle_q <= '0;
    end else begin
      link_idle_q <= (link_rsp_valid_i & ~answer_ok) | (link_dat_valid_i & ~beat_ok_o)
                     | beat_clash;
    end
  end

  assign link_idle_o = link_idle_q;

  // home answers and caching-domain acks
  acb_msg_t [SOURCES-1:0] answer_msg;

  always_comb begin
    for (int unsigned link = 0; link < NP; link++) begin
      answer_msg[link]                 = link_rsp_msg_i[link];
      answer_msg[NP+link]              = '0;
      answer_msg[NP+link].opcode       = OP_GRANT;
      answer_msg[NP+link].resp         = link_dat_grant_tag_i[link].resp;
      answer_msg[NP+link].state        = link_dat_grant_tag_i[link].state;
      answer_msg[NP+link].data_follows = 1'b1;
      answer_msg[NP+link].agent        = link_dat_beat_i[link].tag.agent;
      answer_msg[NP+link].txn          = link_dat_beat_i[link].tag.txn;
      answer_msg[NP+link].rtxn         = link_dat_grant_tag_i[link].rtxn;
    end
  end

  // a clash is reported as an idle beat, and the message is taken
  always_comb begin
    home_arrive_o = '0;
    home_source   = '0;
    ack_arrive_o  = '0;
    for (int unsigned link = 0; link < NP; link++) begin
      ack_txn[link] = acb_txn_t'(die_rsp_msg_i[link].txn);
      if (beat_grant[link]) begin
        home_arrive_o[INDEX_W'(link_beat_txn_o[link].index)] = 1'b1;
        home_source[INDEX_W'(link_beat_txn_o[link].index)]   = SOURCE_W'(NP + link);
      end
      if (link_rsp_valid_i[link] && answer_ok[link]) begin
        home_arrive_o[INDEX_W'(home_txn_o[link].index)] = 1'b1;
        home_source[INDEX_W'(home_txn_o[link].index)]   = SOURCE_W'(link);
      end
      if (die_rsp_valid_i[link] && (ack_txn[link].unit == UNIT_RT)) begin
        ack_arrive_o[INDEX_W'(ack_txn[link].index)] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      home_msg_o[entry] = answer_msg[0];
      for (int unsigned source = 1; source < SOURCES; source++) begin
        if (home_source[entry] == SOURCE_W'(source)) begin
          home_msg_o[entry] = answer_msg[source];
        end
      end
    end
  end

  // An owner waiting on a fenced home ends with an error. A read already granted gets poison in
  // place of the beats the home will not send.
  logic [N-1:0] fenced;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      fenced[entry] = busy_i[entry] && ((fence_i & (NP'(1) << request_i[entry].peer)) != '0);
      fence_end_o[entry] = 1'b0;
      case (kind_i[entry])
        KIND_READ, KIND_DEVICE_READ: fence_end_o[entry] = !answered_i[entry];
        KIND_WRITE, KIND_CLEAN: fence_end_o[entry] = !comp_i[entry];
        default: fence_end_o[entry] = 1'b0;
      endcase
      fence_end_o[entry] = fence_end_o[entry] && fenced[entry] && owner_i[entry];
      fence_poison_o[entry] = fenced[entry] && answered_i[entry] && answer_i[entry].data_follows
                            && ((kind_i[entry] == KIND_READ) || (kind_i[entry] == KIND_DEVICE_READ))
                            && ((beat_in_i[entry] | poison_i[entry]) != '1);
    end
  end

  // wait on the home, from the request to its answer and again from WR_GO to COMP
  logic [N-1:0]                           home_wait;
  logic [N-1:0]                           home_restart;
  logic [N-1:0][$clog2(WAIT_CLASSES)-1:0] home_class;
  logic [N-1:0][                  NP-1:0] home_peer;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      case (kind_i[entry])
        KIND_READ, KIND_DEVICE_READ: begin
          home_wait[entry] = !answered_i[entry]
                             || (answer_i[entry].data_follows && (beat_in_i[entry] != '1));
        end
        KIND_WRITE, KIND_CLEAN: home_wait[entry] = !comp_i[entry];
        default: home_wait[entry] = 1'b0;
      endcase
      home_wait[entry] = home_wait[entry] && busy_i[entry] && owner_i[entry] && req_sent_i[entry]
                         && !fenced[entry];
      home_restart[entry] = home_arrive_o[entry] && (home_msg_o[entry].opcode == OP_WR_GO);
      home_class[entry] = $clog2(WAIT_CLASSES)'(WAIT_HOME);
      home_peer[entry] = NP'(1) << request_i[entry].peer;
    end
  end

  acb_cnt_timer #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .N          (N),
      .UNIT       (UNIT_RT),
      .SLICE      (SLICE)
  ) u_timer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (step_i),
      .steps_i       (steps_i),
      .wait_i        (home_wait),
      .class_i       (home_class),
      .restart_i     (home_restart),
      .peers_i       (home_peer),
      .addr_i        (line_addr_i),
      .expire_valid_o(expire_valid_o),
      .expire_peers_o(expire_peers_o),
      .expire_addr_o (expire_addr_o),
      .expire_txn_o  (expire_txn_o),
      .expire_entry_o()
  );

  // verilator lint_on PINCONNECTEMPTY

endmodule
