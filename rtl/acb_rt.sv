module acb_rt
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic                clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [SOCKET_W-1:0] socket_id_i,
    input logic [      NP-1:0] fence_i,

    // containment time base and expired waits on a home
    input  logic [WAIT_CLASSES-1:0]                   step_i,
    input  logic [WAIT_CLASSES-1:0][WAIT_COUNT_W-1:0] steps_i,
    output logic                                      expire_valid_o,
    output logic [          NP-1:0]                   expire_peers_o,
    output logic [ LINE_ADDR_W-1:0]                   expire_addr_o,
    output logic [       TXN_W-1:0]                   expire_txn_o,

    // new local requests, already admitted by the on-die port's quota, at most one per cycle
    input  logic                       req_valid_i,
    // ordering stamps, sockets and reserved bits of a request are not used here
    // verilator lint_off UNUSEDSIGNAL
    input  acb_msg_t                   req_msg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [PEER_W-1:0]      req_peer_i,
    output logic     [    NP-1:0][1:0] free_count_o,

    // remote snoops, per link
    input  logic      [NP-1:0] link_snp_valid_i,
    input  acb_msg_t  [NP-1:0] link_snp_msg_i,
    output logic      [NP-1:0] link_snp_ready_o,
    // link responses and beats addressed to UNIT_RT or UNIT_RTS of this slice
    input  logic      [NP-1:0] link_rsp_valid_i,
    input  acb_msg_t  [NP-1:0] link_rsp_msg_i,
    input  logic      [NP-1:0] link_dat_valid_i,
    input  acb_beat_t [NP-1:0] link_dat_beat_i,
    // a read's GRANT, with its beat 0
    input  acb_grant_tag_t [NP-1:0] link_dat_grant_tag_i,
    output logic      [NP-1:0] link_dat_ready_o,
    // a link response or beat that names no entry waiting for it, a cycle later
    output logic      [NP-1:0] link_idle_o,
    // die responses and beats addressed to UNIT_RT or UNIT_RTS of this slice, per lane
    input  logic      [NP-1:0] die_rsp_valid_i,
    input  acb_msg_t  [NP-1:0] die_rsp_msg_i,
    input  logic      [NP-1:0] die_dat_valid_i,
    input  acb_beat_t [NP-1:0] die_dat_beat_i,
    output logic      [NP-1:0] die_dat_written_o,

    // to the links
    output logic      [NP-1:0] link_req_valid_o,
    output acb_msg_t  [NP-1:0] link_req_msg_o,
    input  logic      [NP-1:0] link_req_ready_i,
    output logic      [NP-1:0] link_rsp_valid_o,
    output acb_msg_t  [NP-1:0] link_rsp_msg_o,
    input  logic      [NP-1:0] link_rsp_ready_i,
    output logic      [NP-1:0] link_dat_valid_o,
    output acb_beat_t [NP-1:0] link_dat_beat_o,
    input  logic      [NP-1:0] link_dat_ready_i,

    // to the die
    output logic      die_snp_valid_o,
    output acb_msg_t  die_snp_msg_o,
    input  logic      die_snp_ready_i,
    output logic      die_rsp_valid_o,
    output acb_msg_t  die_rsp_msg_o,
    input  logic      die_rsp_ready_i,
    output logic      die_dat_valid_o,
    output acb_beat_t die_dat_beat_o,
    input  logic      die_dat_ready_i
);

  `include "acb_assert.svh"

  // fill levels and one-hot picks of the common blocks are not needed here
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned N = RT_DEPTH / NUM_SLICES;
  localparam int unsigned INDEX_W = $clog2(N);
  localparam int unsigned RTS_PER_LINK = 8;
  localparam int unsigned RTS_W = $clog2(RTS_PER_LINK * NP);
  localparam int unsigned RT_SLOTS = BEATS_PER_LINE * N;
  localparam int unsigned SLOTS = RT_SLOTS + BEATS_PER_LINE * RTS_PER_LINK * NP;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BANKS = 4;
  localparam int unsigned READERS = NP + 1;
  localparam int unsigned DIE_READER = NP;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned FREE_DELAY = 3;
  localparam logic [2:0] SOCKETS = 3'(NUM_SOCKETS);

  typedef enum logic [2:0] {
    KIND_READ,
    KIND_DEVICE_READ,
    KIND_WRITE,
    KIND_CLEAN,
    KIND_ERROR
  } kind_e;

  typedef struct packed {
    acb_opcode_e            opcode;
    acb_state_e             state;
    logic                   dirty;
    logic                   device;
    logic [AGENT_W-1:0]     agent;
    logic [TXN_W-1:0]       cd_txn;
    logic [LINE_ADDR_W-1:0] addr;
    logic [PEER_W-1:0]      peer;
    logic                   ordered;
    logic [ORD_SRC_W-1:0]   ord_src;
    logic [ORD_SEQ_W-1:0]   ord_seq;
  } request_t;

  typedef struct packed {
    logic       comp;
    acb_resp_e  resp;
    acb_state_e state;
    logic       dirty;
    logic       data_follows;
  } answer_t;

  typedef struct packed {
    logic                  poison;
    logic [BEAT_BYTES-1:0] byte_en;
    logic [BEAT_W-1:0]     data;
  } word_t;

  // home answers come as link messages (sources 0 to NP-1) or as GRANTs with beat 0 (NP up)
  localparam int unsigned SOURCES = 2 * NP;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);

  // entry state
  kind_e    [N-1:0]                     kind_q;
  logic     [N-1:0]                     busy_q;
  logic     [N-1:0]                     owner_q;
  logic     [N-1:0]                     req_sent_q;
  logic     [N-1:0]                     answered_q;
  logic     [N-1:0]                     wr_go_q;
  logic     [N-1:0]                     comp_q;
  logic     [N-1:0]                     cd_wr_go_q;
  logic     [N-1:0]                     cd_rsp_q;
  logic     [N-1:0]                     cd_rsp_out_q;
  logic     [N-1:0]                     cd_ack_q;
  logic     [N-1:0]                     ack_sent_q;
  logic     [N-1:0][BEATS_PER_LINE-1:0] beat_in_q;
  logic     [N-1:0][BEATS_PER_LINE-1:0] beat_sent_q;
  request_t [N-1:0]                     request_q;
  answer_t  [N-1:0]                     answer_q;
  logic     [N-1:0][         TXN_W-1:0] home_txn_q;
  logic     [N-1:0][BEATS_PER_LINE-1:0] poison_q;

  // events this cycle
  logic     [N-1:0]                     alloc;
  logic     [N-1:0]                     owner_set;
  logic     [N-1:0]                     home_arrive;
  logic     [N-1:0][      SOURCE_W-1:0] home_source;
  acb_msg_t [N-1:0]                     home_msg;
  logic     [N-1:0]                     ack_arrive;
  logic     [N-1:0][BEATS_PER_LINE-1:0] beat_arrive;
  logic     [N-1:0]                     req_take;
  logic     [N-1:0]                     die_rsp_take;
  logic     [N-1:0]                     die_rsp_out;
  logic     [N-1:0]                     ack_take;
  logic     [N-1:0][BEATS_PER_LINE-1:0] beat_take;
  logic     [N-1:0]                     release_take;
  logic     [N-1:0]                     fenced;
  logic     [N-1:0]                     fence_end;
  logic     [N-1:0]                     fence_poison;

  logic     [N-1:0]                     needs_ack;
  logic     [N-1:0]                     done;
  logic     [N-1:0][BEATS_PER_LINE-1:0] beat_pending;
  logic     [N-1:0]                     pinned;
  logic     [N-1:0]                     writeback;
  logic     [N-1:0][   LINE_ADDR_W-1:0] line_addr;

  function automatic logic [TXN_W-1:0] rt_id(logic [INDEX_W-1:0] index);
    return {UNIT_RT, SLICE, TXN_INDEX_W'(index)};
  endfunction

  function automatic logic [SLOT_W-1:0] rt_slot(logic [INDEX_W-1:0] index, logic beat);
    logic [SLOT_W-1:0] slot;
    slot            = '0;
    slot[INDEX_W:0] = {index, beat};
    return slot;
  endfunction

  function automatic logic [SLOT_W-1:0] rts_slot(logic [RTS_W-1:0] index, logic beat);
    logic [SLOT_W-1:0] slot;
    slot          = '0;
    slot[RTS_W:0] = {index, beat};
    return slot + SLOT_W'(RT_SLOTS);
  endfunction

  function automatic kind_e kind_of(acb_opcode_e opcode, logic ordered);
    if (ordered && (opcode != OP_WR_DEVICE)) begin
      return KIND_ERROR;
    end
    case (opcode)
      OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE: return KIND_READ;
      OP_RD_DEVICE: return KIND_DEVICE_READ;
      OP_WR_DEVICE, OP_WB_DIRTY: return KIND_WRITE;
      OP_WB_CLEAN: return KIND_CLEAN;
      default: return KIND_ERROR;
    endcase
  endfunction

  // allocation
  logic               alloc_ready;
  logic [INDEX_W-1:0] alloc_index;

  acb_rt_alloc #(
      .N(N)
  ) u_alloc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .free_i (~busy_q),
      .take_i (req_valid_i),
      .ready_o(alloc_ready),
      .index_o(alloc_index)
  );

  always_comb begin
    alloc = '0;
    if (req_valid_i) begin
      alloc[alloc_index] = 1'b1;
    end
  end

  // line serialization
  logic               result_valid;
  logic [INDEX_W-1:0] result_id;
  logic               result_owner;
  logic               wake_valid;
  logic [INDEX_W-1:0] wake_id;
  logic               release_valid_q;
  logic [INDEX_W-1:0] release_id_q;

  acb_seq #(
      .ENTRIES(N),
      .LOOKUPS(1)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (req_valid_i),
      .lookup_id_i    (alloc_index),
      .lookup_addr_i  (req_msg_i.addr),
      .result_valid_o (result_valid),
      .result_id_o    (result_id),
      .result_owner_o (result_owner),
      .release_valid_i(release_valid_q),
      .release_id_i   (release_id_q),
      .wake_valid_o   (wake_valid),
      .wake_id_o      (wake_id)
  );

  always_comb begin
    owner_set = '0;
    if (result_valid && result_owner) begin
      owner_set[result_id] = 1'b1;
    end
    if (wake_valid) begin
      owner_set[wake_id] = 1'b1;
    end
  end

  // entries waiting on their home
  logic     [ N-1:0] answer_wait;
  logic     [ N-1:0] data_wait;
  acb_txn_t [NP-1:0] home_txn;
  acb_txn_t [NP-1:0] ack_txn;
  acb_txn_t [NP-1:0] link_beat_txn;
  logic     [NP-1:0] answer_ok;
  logic     [NP-1:0] beat_ok;
  logic     [NP-1:0] beat_grant;
  logic     [NP-1:0] grant_clash;
  logic     [NP-1:0] link_idle_q;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      case (kind_q[entry])
        KIND_READ, KIND_DEVICE_READ: answer_wait[entry] = !answered_q[entry];
        KIND_WRITE, KIND_CLEAN: answer_wait[entry] = !comp_q[entry];
        default: answer_wait[entry] = 1'b0;
      endcase
      answer_wait[entry] = answer_wait[entry] && busy_q[entry] && req_sent_q[entry];
      data_wait[entry] = busy_q[entry] && req_sent_q[entry]
                         && ((kind_q[entry] == KIND_READ) || (kind_q[entry] == KIND_DEVICE_READ));
    end
  end

  // an answer or beat must name an entry waiting on the home of its link
  always_comb begin
    for (int unsigned link = 0; link < NP; link++) begin
      automatic logic [INDEX_W-1:0] answer_index;
      automatic logic [INDEX_W-1:0] beat_index;
      home_txn[link]      = acb_txn_t'(link_rsp_msg_i[link].txn);
      link_beat_txn[link] = acb_txn_t'(link_dat_beat_i[link].tag.txn);
      answer_index        = INDEX_W'(home_txn[link].index);
      beat_index          = INDEX_W'(link_beat_txn[link].index);
      answer_ok[link] = (32'(home_txn[link].index) < N) && answer_wait[answer_index]
                        && (request_q[answer_index].peer == PEER_W'(link));
      // beat 0 brings the GRANT, and no beat follows a COMP
      beat_ok[link] = (32'(link_beat_txn[link].index) < N) && data_wait[beat_index]
                      && (request_q[beat_index].peer == PEER_W'(link))
                      && !beat_in_q[beat_index][link_dat_beat_i[link].tag.beat]
                      && (link_dat_grant_tag_i[link].valid ? answer_wait[beat_index]
                          : (!answered_q[beat_index] || answer_q[beat_index].data_follows));
      beat_grant[link] = link_dat_valid_i[link] && link_dat_ready_o[link] && beat_ok[link]
                         && link_dat_grant_tag_i[link].valid;
      grant_clash[link] = beat_grant[link] && link_rsp_valid_i[link] && answer_ok[link]
                          && (home_txn[link].index == link_beat_txn[link].index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_idle_q <= '0;
    end else begin
      link_idle_q <= (link_rsp_valid_i & ~answer_ok) | (link_dat_valid_i & ~beat_ok) | grant_clash;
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
    home_arrive = '0;
    home_source = '0;
    ack_arrive  = '0;
    for (int unsigned link = 0; link < NP; link++) begin
      ack_txn[link] = acb_txn_t'(die_rsp_msg_i[link].txn);
      if (beat_grant[link]) begin
        home_arrive[INDEX_W'(link_beat_txn[link].index)] = 1'b1;
        home_source[INDEX_W'(link_beat_txn[link].index)] = SOURCE_W'(NP + link);
      end
      if (link_rsp_valid_i[link] && answer_ok[link]) begin
        home_arrive[INDEX_W'(home_txn[link].index)] = 1'b1;
        home_source[INDEX_W'(home_txn[link].index)] = SOURCE_W'(link);
      end
      if (die_rsp_valid_i[link] && (ack_txn[link].unit == UNIT_RT)) begin
        ack_arrive[INDEX_W'(ack_txn[link].index)] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      home_msg[entry] = answer_msg[0];
      for (int unsigned source = 1; source < SOURCES; source++) begin
        if (home_source[entry] == SOURCE_W'(source)) begin
          home_msg[entry] = answer_msg[source];
        end
      end
    end
  end

  // line buffer
  logic          [   2*NP-1:0]             write_valid;
  logic          [   2*NP-1:0][SLOT_W-1:0] write_slot;
  word_t         [   2*NP-1:0]             write_word;
  logic          [  BANKS-1:0]             written_valid;
  logic          [  BANKS-1:0][SLOT_W-1:0] written_slot;
  logic          [READERS-1:0]             reader_valid;
  logic          [READERS-1:0][SLOT_W-1:0] reader_slot;
  acb_beat_tag_t [READERS-1:0]             reader_tag;
  logic          [READERS-1:0]             read_grant;
  logic          [READERS-1:0]             beat_valid;
  acb_beat_t     [READERS-1:0]             beat_out;
  acb_txn_t      [     NP-1:0]             die_beat_txn;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      die_beat_txn[port] = acb_txn_t'(die_dat_beat_i[port].tag.txn);

      write_valid[port] = link_dat_valid_i[port] && beat_ok[port];
      write_slot[port] =
          rt_slot(INDEX_W'(link_beat_txn[port].index), link_dat_beat_i[port].tag.beat);
      write_word[port] = '{
          poison: link_dat_beat_i[port].tag.poison,
          byte_en: link_dat_beat_i[port].tag.byte_en,
          data: link_dat_beat_i[port].data
      };

      write_valid[NP+port] = die_dat_valid_i[port];
      write_slot[NP+port] =
          rt_slot(INDEX_W'(die_beat_txn[port].index), die_dat_beat_i[port].tag.beat);
      if (die_beat_txn[port].unit == UNIT_RTS) begin
        write_slot[NP+port] =
            rts_slot(RTS_W'(die_beat_txn[port].index), die_dat_beat_i[port].tag.beat);
      end
      write_word[NP+port] = '{
          poison: die_dat_beat_i[port].tag.poison,
          byte_en: die_dat_beat_i[port].tag.byte_en,
          data: die_dat_beat_i[port].data
      };
    end
  end

  acb_rt_buf #(
      .SLOTS     (SLOTS),
      .LINK_PORTS(NP),
      .DIE_PORTS (NP),
      .READERS   (READERS)
  ) u_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_valid_i  (write_valid),
      .write_slot_i   (write_slot),
      .write_word_i   (write_word),
      .link_ready_o   (link_dat_ready_o),
      .die_written_o  (die_dat_written_o),
      .written_valid_o(written_valid),
      .written_slot_o (written_slot),
      .read_valid_i   (reader_valid),
      .read_slot_i    (reader_slot),
      .read_tag_i     (reader_tag),
      .read_grant_o   (read_grant),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat_out),
      .beat_ready_i   ({die_dat_ready_i, link_dat_ready_i})
  );

  assign link_dat_valid_o = beat_valid[NP-1:0];
  assign link_dat_beat_o  = beat_out[NP-1:0];
  assign die_dat_valid_o  = beat_valid[DIE_READER];
  assign die_dat_beat_o   = beat_out[DIE_READER];

  always_comb begin
    beat_arrive = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (written_valid[bank] && (written_slot[bank] < SLOT_W'(RT_SLOTS))) begin
        beat_arrive[INDEX_W'(written_slot[bank]>>1)][written_slot[bank][0]] = 1'b1;
      end
    end
  end

  // remote snoops
  logic          [NP-1:0]             rts_rsp_valid;
  acb_msg_t      [NP-1:0]             rts_rsp_msg;
  logic          [NP-1:0]             rts_rsp_take;
  logic          [NP-1:0]             rts_dat_valid;
  logic          [NP-1:0][SLOT_W-1:0] rts_dat_slot;
  acb_beat_tag_t [NP-1:0]             rts_dat_tag;
  logic          [NP-1:0]             rts_dat_take;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      writeback[entry] = busy_q[entry] && (request_q[entry].opcode == OP_WB_DIRTY);
      line_addr[entry] = request_q[entry].addr;
    end
  end

  acb_rt_rts #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .ENTRIES    (N),
      .PER_LINK   (RTS_PER_LINK),
      .SLOT_W     (SLOT_W),
      .SLICE      (SLICE)
  ) u_rts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .socket_id_i     (socket_id_i),
      .link_snp_valid_i(link_snp_valid_i),
      .link_snp_msg_i  (link_snp_msg_i),
      .link_snp_ready_o(link_snp_ready_o),
      .die_snp_valid_o (die_snp_valid_o),
      .die_snp_msg_o   (die_snp_msg_o),
      .die_snp_ready_i (die_snp_ready_i),
      .die_rsp_valid_i (die_rsp_valid_i),
      .die_rsp_msg_i   (die_rsp_msg_i),
      .written_valid_i (written_valid),
      .written_slot_i  (written_slot),
      .rt_writeback_i  (writeback),
      .rt_addr_i       (line_addr),
      .rt_beat_in_i    (beat_in_q),
      .rt_pinned_o     (pinned),
      .rsp_valid_o     (rts_rsp_valid),
      .rsp_msg_o       (rts_rsp_msg),
      .rsp_take_i      (rts_rsp_take),
      .dat_valid_o     (rts_dat_valid),
      .dat_slot_o      (rts_dat_slot),
      .dat_tag_o       (rts_dat_tag),
      .dat_take_i      (rts_dat_take)
  );

  // An owner waiting on a fenced home ends with an error. A read already granted gets poison in
  // place of the beats the home will not send.
  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      fenced[entry] = busy_q[entry] && ((fence_i & (NP'(1) << request_q[entry].peer)) != '0);
      fence_end[entry] = 1'b0;
      case (kind_q[entry])
        KIND_READ, KIND_DEVICE_READ: fence_end[entry] = !answered_q[entry];
        KIND_WRITE, KIND_CLEAN: fence_end[entry] = !comp_q[entry];
        default: fence_end[entry] = 1'b0;
      endcase
      fence_end[entry] = fence_end[entry] && fenced[entry] && owner_q[entry];
      fence_poison[entry] = fenced[entry] && answered_q[entry] && answer_q[entry].data_follows
                            && ((kind_q[entry] == KIND_READ) || (kind_q[entry] == KIND_DEVICE_READ))
                            && ((beat_in_q[entry] | poison_q[entry]) != '1);
    end
  end

  // wait on the home, from the request to its answer and again from WR_GO to COMP
  logic [N-1:0]                                  home_wait;
  logic [N-1:0]                                  home_restart;
  logic [N-1:0][$clog2(WAIT_CLASSES)-1:0]        home_class;
  logic [N-1:0][NP-1:0]                          home_peer;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      case (kind_q[entry])
        KIND_READ, KIND_DEVICE_READ: begin
          home_wait[entry] = !answered_q[entry]
                             || (answer_q[entry].data_follows && (beat_in_q[entry] != '1));
        end
        KIND_WRITE, KIND_CLEAN: home_wait[entry] = !comp_q[entry];
        default: home_wait[entry] = 1'b0;
      endcase
      home_wait[entry] = home_wait[entry] && busy_q[entry] && owner_q[entry] && req_sent_q[entry]
                         && !fenced[entry];
      home_restart[entry] = home_arrive[entry] && (home_msg[entry].opcode == OP_WR_GO);
      home_class[entry] = $clog2(WAIT_CLASSES)'(WAIT_HOME);
      home_peer[entry] = NP'(1) << request_q[entry].peer;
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
      .addr_i        (line_addr),
      .expire_valid_o(expire_valid_o),
      .expire_peers_o(expire_peers_o),
      .expire_addr_o (expire_addr_o),
      .expire_txn_o  (expire_txn_o),
      .expire_entry_o()
  );

  // progress per entry
  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      needs_ack[entry]    = (kind_q[entry] == KIND_READ) && (answer_q[entry].resp == RESP_OK);
      beat_pending[entry] = (beat_in_q[entry] | poison_q[entry]) & ~beat_sent_q[entry];
      done[entry]         = 1'b0;
      case (kind_q[entry])
        KIND_READ, KIND_DEVICE_READ: begin
          done[entry] = cd_rsp_q[entry] && (needs_ack[entry] ? ack_sent_q[entry] : 1'b1)
                        && (!answer_q[entry].data_follows || (&beat_sent_q[entry]));
        end
        KIND_WRITE: begin
          done[entry] = cd_rsp_q[entry] && (&beat_in_q[entry]) && !pinned[entry]
                        && (!wr_go_q[entry] || (&beat_sent_q[entry]));
        end
        default: begin
          done[entry] = cd_rsp_q[entry];
        end
      endcase
      done[entry] = done[entry] && busy_q[entry];
    end
  end

  // responses to the caching domain
  logic                   die_rsp_want_valid;
  logic     [      N-1:0] die_rsp_want;
  logic     [INDEX_W-1:0] die_rsp_index;
  logic     [      N-1:0] die_rsp_pick;
  logic                   die_rsp_full;
  logic                   die_rsp_empty;
  logic                   die_rsp_push;
  acb_msg_t               die_rsp_msg;

  // A write's COMP waits until both beats of the CD are in, also after an error COMP or a fence,
  // because the CD sends its beats after WR_GO and no beat may arrive for a write that has ended.
  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      case (kind_q[entry])
        KIND_READ, KIND_DEVICE_READ: die_rsp_want[entry] = answered_q[entry] && !cd_rsp_q[entry];
        KIND_WRITE: begin
          die_rsp_want[entry] = !cd_wr_go_q[entry]
                                || (comp_q[entry] && (&beat_in_q[entry]) && !cd_rsp_q[entry]);
        end
        KIND_CLEAN: die_rsp_want[entry] = comp_q[entry] && !cd_rsp_q[entry];
        default: die_rsp_want[entry] = owner_q[entry] && !cd_rsp_q[entry];
      endcase
      die_rsp_want[entry] = die_rsp_want[entry] && busy_q[entry];
    end
  end

  acb_rr_pick #(
      .N(N)
  ) u_die_rsp_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (die_rsp_want),
      .take_i  (die_rsp_push),
      .valid_o (die_rsp_want_valid),
      .index_o (die_rsp_index),
      .onehot_o(die_rsp_pick)
  );

  assign die_rsp_push = die_rsp_want_valid && !die_rsp_full;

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
          request: request_q[entry],
          answer: answer_q[entry],
          kind: kind_q[entry],
          cd_wr_go: cd_wr_go_q[entry]
      };
    end
  end

  acb_onehot_mux #(
      .T(rsp_view_t),
      .N(N)
  ) u_rsp_read (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(die_rsp_pick),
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
      .push_i (die_rsp_push),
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
    die_rsp_out = '0;
    if (die_rsp_valid_o && die_rsp_ready_i && (die_rsp_msg_o.opcode == OP_GRANT)) begin
      die_rsp_out[die_rsp_out_index] = 1'b1;
    end
  end

  // read data to the caching domain
  logic               die_dat_pick_valid;
  logic [      N-1:0] die_dat_want;
  logic [INDEX_W-1:0] die_dat_index;
  logic [      N-1:0] die_dat_pick;
  logic               die_dat_beat;
  logic [AGENT_W-1:0] die_dat_agent;
  logic [  TXN_W-1:0] die_dat_txn;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      die_dat_want[entry] = busy_q[entry] && cd_rsp_out_q[entry] && answer_q[entry].data_follows
                            && ((kind_q[entry] == KIND_READ) || (kind_q[entry] == KIND_DEVICE_READ))
                            && (beat_pending[entry] != '0);
    end
  end

  acb_rr_pick #(
      .N(N)
  ) u_die_dat_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (die_dat_want),
      .take_i  (read_grant[DIE_READER]),
      .valid_o (die_dat_pick_valid),
      .index_o (die_dat_index),
      .onehot_o(die_dat_pick)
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
          first_pending: beat_pending[entry][0],
          poison: poison_q[entry],
          agent: request_q[entry].agent,
          cd_txn: request_q[entry].cd_txn
      };
    end
  end

  acb_onehot_mux #(
      .T(dat_view_t),
      .N(N)
  ) u_dat_read (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(die_dat_pick),
      .data_i  (dat_view),
      .data_o  (dat_picked)
  );

  assign die_dat_beat   = !dat_picked.first_pending;
  assign die_dat_agent  = dat_picked.agent;
  assign die_dat_txn    = dat_picked.cd_txn;
  assign die_dat_poison = dat_picked.poison[die_dat_beat];

  assign reader_valid[DIE_READER] = die_dat_pick_valid;
  assign reader_slot[DIE_READER]  = rt_slot(die_dat_index, die_dat_beat);

  always_comb begin
    reader_tag[DIE_READER]       = '0;
    reader_tag[DIE_READER].agent = die_dat_agent;
    reader_tag[DIE_READER].txn   = die_dat_txn;
    reader_tag[DIE_READER].beat  = die_dat_beat;
    reader_tag[DIE_READER].poison = die_dat_poison;
  end

  // requests, write beats and acks toward each home
  logic        [NP-1:0][      N-1:0]                     req_want;
  logic        [NP-1:0][      N-1:0]                     dat_want;
  logic        [NP-1:0][      N-1:0]                     ack_want;
  logic        [NP-1:0][      N-1:0]                     req_take_link;
  logic        [NP-1:0][      N-1:0]                     ack_take_link;
  logic        [NP-1:0][      N-1:0][BEATS_PER_LINE-1:0] beat_take_link;
  acb_opcode_e [ N-1:0]                                  opcode_view;
  acb_state_e  [ N-1:0]                                  state_view;
  logic        [ N-1:0]                                  dirty_view;
  logic        [ N-1:0]                                  device_view;
  logic        [ N-1:0][AGENT_W-1:0]                     agent_view;
  logic        [ N-1:0]                                  ordered_view;
  logic        [ N-1:0][ORD_SRC_W-1:0]                   ord_src_view;
  logic        [ N-1:0][ORD_SEQ_W-1:0]                   ord_seq_view;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      opcode_view[entry] = request_q[entry].opcode;
      state_view[entry]  = request_q[entry].state;
      dirty_view[entry]  = request_q[entry].dirty;
      device_view[entry] = request_q[entry].device;
      agent_view[entry]  = request_q[entry].agent;
      ordered_view[entry] = request_q[entry].ordered;
      ord_src_view[entry] = request_q[entry].ord_src;
      ord_seq_view[entry] = request_q[entry].ord_seq;
      for (int unsigned link = 0; link < NP; link++) begin
        req_want[link][entry] = busy_q[entry] && owner_q[entry] && !req_sent_q[entry]
                                && (kind_q[entry] != KIND_ERROR)
                                && (request_q[entry].peer == PEER_W'(link));
        dat_want[link][entry] = busy_q[entry] && (kind_q[entry] == KIND_WRITE) && wr_go_q[entry]
                                && (beat_pending[entry] != '0)
                                && (request_q[entry].peer == PEER_W'(link));
        ack_want[link][entry] = busy_q[entry] && needs_ack[entry] && cd_ack_q[entry]
                                && !ack_sent_q[entry] && (request_q[entry].peer == PEER_W'(link));
      end
    end
  end

  for (genvar link = 0; link < NP; link++) begin : g_link
    acb_rt_link #(
        .NUM_SOCKETS(NUM_SOCKETS),
        .ENTRIES    (N),
        .SLOT_W     (SLOT_W),
        .LINK       (link),
        .SLICE      (SLICE)
    ) u_link (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .socket_id_i      (socket_id_i),
        .req_want_i       (req_want[link]),
        .dat_want_i       (dat_want[link]),
        .ack_want_i       (ack_want[link]),
        .opcode_i         (opcode_view),
        .state_i          (state_view),
        .dirty_i          (dirty_view),
        .device_i         (device_view),
        .agent_i          (agent_view),
        .ordered_i        (ordered_view),
        .ord_src_i        (ord_src_view),
        .ord_seq_i        (ord_seq_view),
        .addr_i           (line_addr),
        .home_txn_i       (home_txn_q),
        .beat_pending_i   (beat_pending),
        .req_take_o       (req_take_link[link]),
        .ack_take_o       (ack_take_link[link]),
        .beat_take_o      (beat_take_link[link]),
        .snoop_rsp_valid_i(rts_rsp_valid[link]),
        .snoop_rsp_msg_i  (rts_rsp_msg[link]),
        .snoop_rsp_take_o (rts_rsp_take[link]),
        .snoop_dat_valid_i(rts_dat_valid[link]),
        .snoop_dat_slot_i (rts_dat_slot[link]),
        .snoop_dat_tag_i  (rts_dat_tag[link]),
        .snoop_dat_take_o (rts_dat_take[link]),
        .read_valid_o     (reader_valid[link]),
        .read_slot_o      (reader_slot[link]),
        .read_tag_o       (reader_tag[link]),
        .read_grant_i     (read_grant[link]),
        .req_valid_o      (link_req_valid_o[link]),
        .req_msg_o        (link_req_msg_o[link]),
        .req_ready_i      (link_req_ready_i[link]),
        .rsp_valid_o      (link_rsp_valid_o[link]),
        .rsp_msg_o        (link_rsp_msg_o[link]),
        .rsp_ready_i      (link_rsp_ready_i[link])
    );
  end

  always_comb begin
    req_take     = '0;
    ack_take     = '0;
    beat_take    = '0;
    die_rsp_take = '0;
    for (int unsigned link = 0; link < NP; link++) begin
      req_take  = req_take | req_take_link[link];
      ack_take  = ack_take | ack_take_link[link];
      beat_take = beat_take | beat_take_link[link];
    end
    for (int unsigned entry = 0; entry < N; entry++) begin
      if (read_grant[DIE_READER] && die_dat_pick[entry]) begin
        beat_take[entry] = beat_take[entry] | {die_dat_beat, !die_dat_beat};
      end
    end
    die_rsp_take = die_rsp_pick & {N{die_rsp_push}};
  end

  // release and free
  logic                              release_pick_valid;
  logic [   INDEX_W-1:0]             release_pick_index;
  logic [         N-1:0]             release_pick;
  logic [    PEER_W-1:0]             release_peer;
  logic [         N-1:0][PEER_W-1:0] entry_peer;
  logic [FREE_DELAY-1:0]             free_valid_q;
  logic [FREE_DELAY-1:0][PEER_W-1:0] free_peer_q;

  acb_rr_pick #(
      .N(N)
  ) u_release_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (done),
      .take_i  (release_pick_valid),
      .valid_o (release_pick_valid),
      .index_o (release_pick_index),
      .onehot_o(release_pick)
  );

  always_comb begin
    release_take = release_pick & {N{release_pick_valid}};
    for (int unsigned entry = 0; entry < N; entry++) begin
      entry_peer[entry] = request_q[entry].peer;
    end
  end

  acb_onehot_mux #(
      .T(logic [PEER_W-1:0]),
      .N(N)
  ) u_release_peer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(release_pick),
      .data_i  (entry_peer),
      .data_o  (release_peer)
  );

  // A freed entry is reported to the quota only after it has had time to reach the ready list,
  // because the port may admit a request in the cycle it sees the count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_id_q    <= '0;
      free_valid_q    <= '0;
      free_peer_q     <= '0;
    end else begin
      release_valid_q <= release_pick_valid;
      release_id_q    <= release_pick_index;
      free_valid_q    <= {free_valid_q[FREE_DELAY-2:0], release_pick_valid};
      free_peer_q     <= {free_peer_q[FREE_DELAY-2:0], release_peer};
    end
  end

  always_comb begin
    for (int unsigned link = 0; link < NP; link++) begin
      free_count_o[link] = {
        1'b0, free_valid_q[FREE_DELAY-1] && (free_peer_q[FREE_DELAY-1] == PEER_W'(link))
      };
    end
  end

  // entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        kind_q[entry] <= KIND_ERROR;
      end
      busy_q       <= '0;
      owner_q      <= '0;
      req_sent_q   <= '0;
      answered_q   <= '0;
      wr_go_q      <= '0;
      comp_q       <= '0;
      cd_wr_go_q   <= '0;
      cd_rsp_q     <= '0;
      cd_rsp_out_q <= '0;
      cd_ack_q     <= '0;
      ack_sent_q   <= '0;
      beat_in_q    <= '0;
      beat_sent_q  <= '0;
      poison_q     <= '0;
    end else begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        if (alloc[entry]) begin
          kind_q[entry]       <= kind_of(req_msg_i.opcode, req_msg_i.ordered);
          busy_q[entry]       <= 1'b1;
          owner_q[entry]      <= 1'b0;
          req_sent_q[entry]   <= 1'b0;
          answered_q[entry]   <= 1'b0;
          wr_go_q[entry]      <= 1'b0;
          comp_q[entry]       <= 1'b0;
          cd_wr_go_q[entry]   <= 1'b0;
          cd_rsp_q[entry]     <= 1'b0;
          cd_rsp_out_q[entry] <= 1'b0;
          cd_ack_q[entry]     <= 1'b0;
          ack_sent_q[entry]   <= 1'b0;
          beat_in_q[entry]    <= '0;
          beat_sent_q[entry]  <= '0;
          poison_q[entry]     <= '0;
        end else begin
          if (release_take[entry]) begin
            busy_q[entry] <= 1'b0;
          end
          if (owner_set[entry]) begin
            owner_q[entry] <= 1'b1;
          end
          if (req_take[entry]) begin
            req_sent_q[entry] <= 1'b1;
          end
          if (home_arrive[entry]) begin
            case (home_msg[entry].opcode)
              OP_WR_GO: wr_go_q[entry] <= 1'b1;
              OP_COMP: begin
                if (kind_q[entry] == KIND_READ || kind_q[entry] == KIND_DEVICE_READ) begin
                  answered_q[entry] <= 1'b1;
                end else begin
                  comp_q[entry] <= 1'b1;
                end
              end
              default:  answered_q[entry] <= 1'b1;
            endcase
          end
          if (die_rsp_take[entry]) begin
            if (kind_q[entry] == KIND_WRITE && !cd_wr_go_q[entry]) begin
              cd_wr_go_q[entry] <= 1'b1;
            end else begin
              cd_rsp_q[entry] <= 1'b1;
            end
          end
          if (die_rsp_out[entry]) begin
            cd_rsp_out_q[entry] <= 1'b1;
          end
          if (ack_arrive[entry]) begin
            cd_ack_q[entry] <= 1'b1;
          end
          if (ack_take[entry]) begin
            ack_sent_q[entry] <= 1'b1;
          end
          beat_in_q[entry]   <= beat_in_q[entry] | beat_arrive[entry];
          beat_sent_q[entry] <= beat_sent_q[entry] | beat_take[entry];
          if (fence_end[entry]) begin
            if (kind_q[entry] == KIND_READ || kind_q[entry] == KIND_DEVICE_READ) begin
              answered_q[entry] <= 1'b1;
            end else begin
              comp_q[entry] <= 1'b1;
            end
          end
          if (fence_poison[entry]) begin
            poison_q[entry] <= ~beat_in_q[entry];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      if (alloc[entry]) begin
        request_q[entry] <= '{
            opcode: req_msg_i.opcode,
            state: req_msg_i.state,
            dirty: req_msg_i.dirty,
            device: req_msg_i.device,
            agent: req_msg_i.agent,
            cd_txn: req_msg_i.txn,
            addr: req_msg_i.addr,
            peer: req_peer_i,
            ordered: req_msg_i.ordered,
            ord_src: req_msg_i.ord_src,
            ord_seq: req_msg_i.ord_seq
        };
      end
      if (fence_end[entry]) begin
        answer_q[entry] <= '{
            comp: 1'b1,
            resp: RESP_ERR,
            state: ST_I,
            dirty: 1'b0,
            data_follows: 1'b0
        };
      end
      if (home_arrive[entry]) begin
        if (home_msg[entry].opcode != OP_COMP) begin
          home_txn_q[entry] <= home_msg[entry].rtxn;
        end else if (kind_q[entry] == KIND_READ || kind_q[entry] == KIND_DEVICE_READ) begin
          home_txn_q[entry] <= home_msg[entry].rtxn;
        end
        if (home_msg[entry].opcode != OP_WR_GO) begin
          answer_q[entry] <= '{
              comp: home_msg[entry].opcode == OP_COMP,
              resp: home_msg[entry].resp,
              state: home_msg[entry].state,
              dirty: home_msg[entry].dirty,
              data_follows: home_msg[entry].data_follows
          };
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [N-1:0] result_line_owner;
  logic [N-1:0] wake_line_owner;
  logic         result_wake_same_line;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      result_line_owner[entry] = busy_q[entry] && owner_q[entry]
                                 && (request_q[entry].addr == request_q[result_id].addr);
      wake_line_owner[entry]   = busy_q[entry] && owner_q[entry]
                                 && (request_q[entry].addr == request_q[wake_id].addr);
    end
    result_wake_same_line = request_q[result_id].addr == request_q[wake_id].addr;
  end

  `ACB_ASSERT(alloc_has_entry, req_valid_i |-> alloc_ready)
  `ACB_ASSERT(alloc_entry_free, req_valid_i |-> !busy_q[alloc_index])
  `ACB_ASSERT(result_for_waiting, result_valid |-> busy_q[result_id] && !owner_q[result_id])
  `ACB_ASSERT(wake_for_parked, wake_valid |-> busy_q[wake_id] && !owner_q[wake_id])
  `ACB_ASSERT(one_owner_per_line, result_valid && result_owner |-> result_line_owner == '0)
  `ACB_ASSERT(one_owner_after_wake, wake_valid |-> wake_line_owner == '0)
  `ACB_ASSERT(two_owners_at_once,
              result_valid && result_owner && wake_valid |-> !result_wake_same_line)
  `ACB_ASSERT(release_by_owner, release_valid_q |-> owner_q[release_id_q])
  `ACB_ASSERT(home_answer_for_busy, (home_arrive & ~(busy_q & req_sent_q)) == '0)
  `ACB_ASSERT(ack_for_busy, (ack_arrive & ~(busy_q & answered_q & cd_rsp_q)) == '0)
  `ACB_ASSERT(ack_once, (ack_arrive & cd_ack_q) == '0)
  `ACB_ASSERT(ack_after_cd_ack, (ack_take & ~cd_ack_q) == '0)
  `ACB_ASSERT(ack_only_when_needed, (ack_arrive & ~needs_ack) == '0)

  for (genvar entry = 0; entry < N; entry++) begin : g_entry_check
    `ACB_ASSERT(beat_for_busy, (beat_arrive[entry] != '0) |-> busy_q[entry])
    `ACB_ASSERT(beat_once, (beat_arrive[entry] & beat_in_q[entry]) == '0)
    `ACB_ASSERT(fenced_owner_ends, fence_end[entry] |=> !busy_q[entry] || answered_q[entry]
                                   || comp_q[entry])
    `ACB_ASSERT(beat_sent_once, (beat_take[entry] & beat_sent_q[entry]) == '0)
    `ACB_ASSERT(write_beat_for_open_entry,
                (beat_arrive[entry] != '0) && (kind_q[entry] == KIND_WRITE)
                |-> busy_q[entry] && !cd_rsp_q[entry])
  end

  for (genvar link = 0; link < NP; link++) begin : g_port_check
    logic [INDEX_W-1:0] link_beat_index;
    logic [INDEX_W-1:0] die_beat_index;
    logic               die_beat_to_rt;

    assign link_beat_index = INDEX_W'(link_beat_txn[link].index);
    assign die_beat_index  = INDEX_W'(die_beat_txn[link].index);
    assign die_beat_to_rt  = die_dat_valid_i[link] && (die_beat_txn[link].unit == UNIT_RT);

    `ACB_ASSERT(link_rsp_unit, link_rsp_valid_i[link] |-> home_txn[link].unit == UNIT_RT)
    `ACB_ASSERT(link_beat_unit, link_dat_valid_i[link] |-> link_beat_txn[link].unit == UNIT_RT)
    `ACB_ASSERT(grant_with_beat0,
                link_dat_valid_i[link] && link_dat_grant_tag_i[link].valid
                |-> !link_dat_beat_i[link].tag.beat)
    `ACB_ASSERT(link_beat_for_busy,
                write_valid[link] |-> busy_q[link_beat_index] && req_sent_q[link_beat_index])
    `ACB_ASSERT(die_beat_for_busy,
                die_beat_to_rt |-> busy_q[die_beat_index] && cd_wr_go_q[die_beat_index])
    `ACB_ASSERT(
        link_dat_hold,
        link_dat_valid_o[link] && !link_dat_ready_i[link] |=> $stable(link_dat_beat_o[link]))
  end

  `ACB_ASSERT(die_rsp_hold, die_rsp_valid_o && !die_rsp_ready_i |=> $stable(die_rsp_msg_o))
  `ACB_ASSERT(die_dat_hold, die_dat_valid_o && !die_dat_ready_i |=> $stable(die_dat_beat_o))
`endif

  // verilator lint_on PINCONNECTEMPTY

endmodule
