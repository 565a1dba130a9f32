module acb_rt
  import acb_pkg::*;
  import acb_rt_pkg::*;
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

  typedef struct packed {
    logic                  poison;
    logic [BEAT_BYTES-1:0] byte_en;
    logic [BEAT_W-1:0]     data;
  } word_t;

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
  acb_msg_t [N-1:0]                     home_msg;
  logic     [N-1:0]                     ack_arrive;
  logic     [N-1:0][BEATS_PER_LINE-1:0] beat_arrive;
  logic     [N-1:0]                     req_take;
  logic     [N-1:0]                     die_rsp_take;
  logic     [N-1:0]                     die_rsp_out;
  logic     [N-1:0]                     ack_take;
  logic     [N-1:0][BEATS_PER_LINE-1:0] beat_take;
  logic     [N-1:0]                     fence_end;
  logic     [N-1:0]                     fence_poison;

  logic     [N-1:0]                     needs_ack;
  logic     [N-1:0][BEATS_PER_LINE-1:0] beat_pending;
  logic     [N-1:0]                     pinned;
  logic     [N-1:0]                     writeback;
  logic     [N-1:0][   LINE_ADDR_W-1:0] line_addr;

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
      .round_started_i('0),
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

  // answers from the homes, fences and the wait on the home
  acb_txn_t [NP-1:0] home_txn;
  acb_txn_t [NP-1:0] link_beat_txn;
  logic     [NP-1:0] beat_ok;

  acb_rt_home #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .N          (N),
      .SLICE      (SLICE)
  ) u_home (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .fence_i             (fence_i),
      .step_i              (step_i),
      .steps_i             (steps_i),
      .expire_valid_o      (expire_valid_o),
      .expire_peers_o      (expire_peers_o),
      .expire_addr_o       (expire_addr_o),
      .expire_txn_o        (expire_txn_o),
      .link_rsp_valid_i    (link_rsp_valid_i),
      .link_rsp_msg_i      (link_rsp_msg_i),
      .link_dat_beat_i     (link_dat_beat_i),
      .die_rsp_msg_i       (die_rsp_msg_i),
      .request_i           (request_q),
      .link_dat_valid_i    (link_dat_valid_i),
      .link_dat_grant_tag_i(link_dat_grant_tag_i),
      .link_dat_ready_i    (link_dat_ready_o),
      .link_idle_o         (link_idle_o),
      .die_rsp_valid_i     (die_rsp_valid_i),
      .kind_i              (kind_q),
      .busy_i              (busy_q),
      .owner_i             (owner_q),
      .req_sent_i          (req_sent_q),
      .answered_i          (answered_q),
      .wr_go_i             (wr_go_q),
      .comp_i              (comp_q),
      .beat_in_i           (beat_in_q),
      .poison_i            (poison_q),
      .answer_i            (answer_q),
      .line_addr_i         (line_addr),
      .home_arrive_o       (home_arrive),
      .home_msg_o          (home_msg),
      .ack_arrive_o        (ack_arrive),
      .fence_end_o         (fence_end),
      .fence_poison_o      (fence_poison),
      .home_txn_o          (home_txn),
      .link_beat_txn_o     (link_beat_txn),
      .beat_ok_o           (beat_ok)
  );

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
      .link_fenced_i  (fence_i),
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

  // responses and read data to the caching domain
  logic [N-1:0] die_rsp_pick;
  logic         die_rsp_push;
  logic [N-1:0] die_dat_pick;
  logic         die_dat_beat;

  acb_rt_die #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .N          (N),
      .SLOT_W     (SLOT_W),
      .SLICE      (SLICE)
  ) u_die (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .socket_id_i    (socket_id_i),
      .kind_i         (kind_q),
      .busy_i         (busy_q),
      .owner_i        (owner_q),
      .answered_i     (answered_q),
      .comp_i         (comp_q),
      .cd_wr_go_i     (cd_wr_go_q),
      .cd_rsp_i       (cd_rsp_q),
      .cd_rsp_out_i   (cd_rsp_out_q),
      .beat_in_i      (beat_in_q),
      .beat_pending_i (beat_pending),
      .poison_i       (poison_q),
      .request_i      (request_q),
      .answer_i       (answer_q),
      .die_rsp_valid_o(die_rsp_valid_o),
      .die_rsp_msg_o  (die_rsp_msg_o),
      .die_rsp_ready_i(die_rsp_ready_i),
      .die_rsp_pick_o (die_rsp_pick),
      .die_rsp_push_o (die_rsp_push),
      .die_rsp_out_o  (die_rsp_out),
      .read_valid_o   (reader_valid[DIE_READER]),
      .read_slot_o    (reader_slot[DIE_READER]),
      .read_tag_o     (reader_tag[DIE_READER]),
      .read_grant_i   (read_grant[DIE_READER]),
      .die_dat_pick_o (die_dat_pick),
      .die_dat_beat_o (die_dat_beat)
  );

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

  // entry table, release and free
  acb_rt_entry #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .N          (N)
  ) u_entry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc),
      .req_msg_i      (req_msg_i),
      .req_peer_i     (req_peer_i),
      .owner_set_i    (owner_set),
      .req_take_i     (req_take),
      .home_arrive_i  (home_arrive),
      .home_msg_i     (home_msg),
      .die_rsp_take_i (die_rsp_take),
      .die_rsp_out_i  (die_rsp_out),
      .ack_arrive_i   (ack_arrive),
      .ack_take_i     (ack_take),
      .beat_arrive_i  (beat_arrive),
      .beat_take_i    (beat_take),
      .fence_end_i    (fence_end),
      .fence_poison_i (fence_poison),
      .pinned_i       (pinned),
      .kind_o         (kind_q),
      .busy_o         (busy_q),
      .owner_o        (owner_q),
      .req_sent_o     (req_sent_q),
      .answered_o     (answered_q),
      .wr_go_o        (wr_go_q),
      .comp_o         (comp_q),
      .cd_wr_go_o     (cd_wr_go_q),
      .cd_rsp_o       (cd_rsp_q),
      .cd_rsp_out_o   (cd_rsp_out_q),
      .cd_ack_o       (cd_ack_q),
      .ack_sent_o     (ack_sent_q),
      .beat_in_o      (beat_in_q),
      .beat_sent_o    (beat_sent_q),
      .request_o      (request_q),
      .answer_o       (answer_q),
      .home_txn_o     (home_txn_q),
      .poison_o       (poison_q),
      .needs_ack_o    (needs_ack),
      .beat_pending_o (beat_pending),
      .release_id_o   (release_id_q),
      .release_valid_o(release_valid_q),
      .free_count_o   (free_count_o)
  );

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
    state_set_t granted;

    assign granted = grant_states(request_q[entry].opcode);

    `ACB_ASSERT(beat_for_busy, (beat_arrive[entry] != '0) |-> busy_q[entry])
    `ACB_ASSERT(beat_once, (beat_arrive[entry] & beat_in_q[entry]) == '0)
    `ACB_ASSERT(fenced_owner_ends, fence_end[entry] |=> !busy_q[entry] || answered_q[entry]
                                   || comp_q[entry])
    `ACB_ASSERT(beat_sent_once, (beat_take[entry] & beat_sent_q[entry]) == '0)
    `ACB_ASSERT(grant_taken_granted,
                home_arrive[entry] && (home_msg[entry].opcode == OP_GRANT)
                |-> (home_msg[entry].resp == RESP_OK) && granted[home_msg[entry].state])
    `ACB_ASSERT(comp_taken_granted,
                home_arrive[entry] && (home_msg[entry].opcode == OP_COMP)
                && (home_msg[entry].resp != RESP_ERR)
                && (request_q[entry].opcode == OP_CLEAN_UNIQUE)
                |-> (home_msg[entry].resp == RESP_OK) && granted[home_msg[entry].state])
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

endmodule
