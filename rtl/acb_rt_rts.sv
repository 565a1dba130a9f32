module acb_rt_rts
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned ENTRIES = 192,
    parameter int unsigned PER_LINK = 8,
    parameter int unsigned SLOT_W = 9,
    parameter logic [SLICE_W-1:0] SLICE = '0,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned BANKS = 4,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [SOCKET_W-1:0] socket_id_i,

    input  logic     [NP-1:0] link_snp_valid_i,
    input  acb_msg_t [NP-1:0] link_snp_msg_i,
    output logic     [NP-1:0] link_snp_ready_o,

    output logic     die_snp_valid_o,
    output acb_msg_t die_snp_msg_o,
    input  logic     die_snp_ready_i,

    input logic     [   NP-1:0]             die_rsp_valid_i,
    input acb_msg_t [   NP-1:0]             die_rsp_msg_i,
    input logic     [BANKS-1:0]             written_valid_i,
    input logic     [BANKS-1:0][SLOT_W-1:0] written_slot_i,

    // requester entries seen by the writeback match
    input  logic [ENTRIES-1:0]                     rt_writeback_i,
    input  logic [ENTRIES-1:0][   LINE_ADDR_W-1:0] rt_addr_i,
    input  logic [ENTRIES-1:0][BEATS_PER_LINE-1:0] rt_beat_in_i,
    output logic [ENTRIES-1:0]                     rt_pinned_o,

    // answers to the homes, per link
    output logic          [NP-1:0]             rsp_valid_o,
    output acb_msg_t      [NP-1:0]             rsp_msg_o,
    input  logic          [NP-1:0]             rsp_take_i,
    output logic          [NP-1:0]             dat_valid_o,
    output logic          [NP-1:0][SLOT_W-1:0] dat_slot_o,
    output acb_beat_tag_t [NP-1:0]             dat_tag_o,
    input  logic          [NP-1:0]             dat_take_i
);

  `include "acb_assert.svh"

  // fill levels and one-hot picks of the common blocks are not needed here
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned RTS = NP * PER_LINK;
  localparam int unsigned RTS_W = $clog2(RTS);
  localparam int unsigned LOCAL_W = $clog2(PER_LINK);
  localparam int unsigned RT_SLOTS = 2 * ENTRIES;

  function automatic logic [RTS_W-1:0] rts_entry(int unsigned link, logic [LOCAL_W-1:0] index);
    logic [RTS_W-1:0] entry;
    entry              = '0;
    entry[LOCAL_W-1:0] = index;
    return entry + RTS_W'(link * PER_LINK);
  endfunction

  typedef struct packed {
    acb_opcode_e            opcode;
    logic [SOCKET_W-1:0]    home_socket;
    logic [AGENT_W-1:0]     agent;
    logic [TXN_W-1:0]       home_txn;
    logic [LINE_ADDR_W-1:0] addr;
  } snoop_t;

  typedef struct packed {
    acb_state_e state;
    logic       dirty;
    logic       data_follows;
  } answer_t;

  logic    [RTS-1:0]                     busy_q;
  logic    [RTS-1:0]                     snp_sent_q;
  logic    [RTS-1:0]                     answered_q;
  logic    [RTS-1:0]                     match_wait_q;
  logic    [RTS-1:0]                     matched_q;
  logic    [RTS-1:0]                     writeback_hit_q;
  logic    [RTS-1:0][       INDEX_W-1:0] writeback_index_q;
  logic    [RTS-1:0]                     rsp_sent_q;
  logic    [RTS-1:0][BEATS_PER_LINE-1:0] beat_in_q;
  logic    [RTS-1:0][BEATS_PER_LINE-1:0] beat_sent_q;
  snoop_t  [RTS-1:0]                     snoop_q;
  answer_t [RTS-1:0]                     answer_q;

  logic    [RTS-1:0]                     alloc;
  logic    [RTS-1:0]                     answer_arrive;
  answer_t [RTS-1:0]                     answer_in;
  logic    [RTS-1:0][BEATS_PER_LINE-1:0] beat_arrive;
  logic    [RTS-1:0]                     snp_take;
  logic    [RTS-1:0]                     rsp_take;
  logic    [RTS-1:0][BEATS_PER_LINE-1:0] beat_take;
  logic    [RTS-1:0]                     done;
  logic    [RTS-1:0]                     want_snp;
  logic    [RTS-1:0]                     want_rsp;
  logic    [RTS-1:0]                     want_dat;
  logic    [RTS-1:0][BEATS_PER_LINE-1:0] beat_ready;
  logic    [RTS-1:0]                     data_known;
  logic    [RTS-1:0]                     from_writeback;

  // allocation per link
  for (genvar link = 0; link < NP; link++) begin : g_link
    logic [PER_LINK-1:0]                     free;
    logic                                    free_found;
    logic [ LOCAL_W-1:0]                     free_index;
    logic                                    rsp_found;
    logic [ LOCAL_W-1:0]                     rsp_index;
    logic                                    dat_found;
    logic [ LOCAL_W-1:0]                     dat_index;
    logic [   RTS_W-1:0]                     rsp_entry;
    logic [   RTS_W-1:0]                     dat_entry;
    logic                                    dat_beat;
    logic [PER_LINK-1:0]                     alloc_local;
    logic [PER_LINK-1:0]                     rsp_take_local;
    logic [PER_LINK-1:0][BEATS_PER_LINE-1:0] beat_take_local;
    logic [PER_LINK-1:0]                     rsp_grant;
    logic [PER_LINK-1:0]                     dat_grant;
    snoop_t  [PER_LINK-1:0]                     link_snoop;
    answer_t [PER_LINK-1:0]                     link_answer;
    logic    [PER_LINK-1:0]                     link_from_writeback;
    logic    [PER_LINK-1:0][BEATS_PER_LINE-1:0] link_beat_ready;
    logic    [PER_LINK-1:0][       INDEX_W-1:0] link_writeback_index;

    assign link_snoop           = snoop_q[link*PER_LINK+:PER_LINK];
    assign link_answer          = answer_q[link*PER_LINK+:PER_LINK];
    assign link_from_writeback  = from_writeback[link*PER_LINK+:PER_LINK];
    assign link_beat_ready      = beat_ready[link*PER_LINK+:PER_LINK];
    assign link_writeback_index = writeback_index_q[link*PER_LINK+:PER_LINK];

    assign free = ~busy_q[link*PER_LINK+:PER_LINK];

    acb_find_first #(
        .N(PER_LINK)
    ) u_free (
        .req_i   (free),
        .found_o (free_found),
        .index_o (free_index),
        .onehot_o()
    );

    assign link_snp_ready_o[link] = free_found;

    always_comb begin
      alloc_local = '0;
      if (link_snp_valid_i[link] && free_found) begin
        alloc_local[free_index] = 1'b1;
      end
    end

    assign alloc[link*PER_LINK+:PER_LINK] = alloc_local;

    // answer to the home
    acb_rr_arb #(
        .N(PER_LINK)
    ) u_rsp (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (want_rsp[link*PER_LINK+:PER_LINK]),
        .grant_o      (rsp_grant),
        .grant_index_o(rsp_index),
        .advance_i    (rsp_take_i[link])
    );

    assign rsp_found = (want_rsp[link*PER_LINK+:PER_LINK] != '0);

    assign rsp_entry         = rts_entry(link, rsp_index);
    assign rsp_valid_o[link] = rsp_found;

    always_comb begin
      rsp_msg_o[link]              = '0;
      rsp_msg_o[link].opcode       = OP_SNP_RESP;
      rsp_msg_o[link].src_socket   = socket_id_i;
      rsp_msg_o[link].dst_socket   = link_snoop[rsp_index].home_socket;
      rsp_msg_o[link].agent        = link_snoop[rsp_index].agent;
      rsp_msg_o[link].txn          = link_snoop[rsp_index].home_txn;
      rsp_msg_o[link].rtxn         = {UNIT_RTS, SLICE, TXN_INDEX_W'(rsp_entry)};
      rsp_msg_o[link].addr         = link_snoop[rsp_index].addr;
      rsp_msg_o[link].state        = link_answer[rsp_index].state;
      rsp_msg_o[link].dirty        = link_answer[rsp_index].dirty;
      rsp_msg_o[link].data_follows = link_answer[rsp_index].data_follows;
      if (link_from_writeback[rsp_index]) begin
        rsp_msg_o[link].state        = ST_I;
        rsp_msg_o[link].dirty        = 1'b1;
        rsp_msg_o[link].data_follows = 1'b1;
      end
    end

    // beats to the home, from the snoop slots or from the writeback entry
    acb_rr_arb #(
        .N(PER_LINK)
    ) u_dat (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (want_dat[link*PER_LINK+:PER_LINK]),
        .grant_o      (dat_grant),
        .grant_index_o(dat_index),
        .advance_i    (dat_take_i[link])
    );

    assign dat_found         = (want_dat[link*PER_LINK+:PER_LINK] != '0);
    assign dat_entry         = rts_entry(link, dat_index);
    assign dat_beat          = !link_beat_ready[dat_index][0];
    assign dat_valid_o[link] = dat_found;

    always_comb begin
      if (link_from_writeback[dat_index]) begin
        dat_slot_o[link]            = '0;
        dat_slot_o[link][INDEX_W:0] = {link_writeback_index[dat_index], dat_beat};
      end else begin
        dat_slot_o[link]          = '0;
        dat_slot_o[link][RTS_W:0] = {dat_entry, dat_beat};
        dat_slot_o[link]          = dat_slot_o[link] + SLOT_W'(RT_SLOTS);
      end
      dat_tag_o[link]       = '0;
      dat_tag_o[link].agent = link_snoop[dat_index].agent;
      dat_tag_o[link].txn   = link_snoop[dat_index].home_txn;
      dat_tag_o[link].beat  = dat_beat;
    end

    always_comb begin
      rsp_take_local = rsp_grant & {PER_LINK{rsp_take_i[link]}};
      for (int unsigned local_entry = 0; local_entry < PER_LINK; local_entry++) begin
        beat_take_local[local_entry] = {dat_beat, !dat_beat}
                                       & {BEATS_PER_LINE{dat_take_i[link] && dat_grant[local_entry]}};
      end
    end

    assign rsp_take[link*PER_LINK+:PER_LINK]  = rsp_take_local;
    assign beat_take[link*PER_LINK+:PER_LINK] = beat_take_local;
  end

  // snoop to the caching domain
  logic                 snp_found;
  logic     [RTS_W-1:0] snp_index;
  logic     [  RTS-1:0] snp_grant;
  // verilator lint_off UNUSEDSIGNAL
  // the home's ids are not sent to the caching domain
  snoop_t               snp_snoop;
  // verilator lint_on UNUSEDSIGNAL
  logic                 snp_full;
  logic                 snp_empty;
  acb_msg_t             snp_msg;

  assign want_snp = busy_q & ~snp_sent_q;

  acb_rr_arb #(
      .N(RTS)
  ) u_snp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (want_snp),
      .grant_o      (snp_grant),
      .grant_index_o(snp_index),
      .advance_i    (snp_found && !snp_full)
  );

  assign snp_found = (want_snp != '0);

  acb_onehot_mux #(
      .T(snoop_t),
      .N(RTS)
  ) u_snp_read (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(snp_grant),
      .data_i  (snoop_q),
      .data_o  (snp_snoop)
  );

  always_comb begin
    snp_msg            = '0;
    snp_msg.opcode     = snp_snoop.opcode;
    snp_msg.src_socket = snp_snoop.home_socket;
    snp_msg.dst_socket = socket_id_i;
    snp_msg.txn        = {UNIT_RTS, SLICE, TXN_INDEX_W'(snp_index)};
    snp_msg.addr       = snp_snoop.addr;
    snp_take           = snp_grant & {RTS{!snp_full}};
  end

  acb_fifo #(
      .T    (acb_msg_t),
      .DEPTH(2)
  ) u_snp_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (snp_found && !snp_full),
      .data_i (snp_msg),
      .full_o (snp_full),
      .pop_i  (die_snp_valid_o && die_snp_ready_i),
      .data_o (die_snp_msg_o),
      .empty_o(snp_empty),
      .count_o()
  );

  assign die_snp_valid_o = !snp_empty;

  // answers and beats from the caching domain
  acb_txn_t [NP-1:0] answer_txn;

  always_comb begin
    answer_arrive = '0;
    answer_in     = '0;
    beat_arrive   = '0;
    for (int unsigned lane = 0; lane < NP; lane++) begin
      answer_txn[lane] = acb_txn_t'(die_rsp_msg_i[lane].txn);
      if (die_rsp_valid_i[lane] && (answer_txn[lane].unit == UNIT_RTS)) begin
        answer_arrive[RTS_W'(answer_txn[lane].index)] = 1'b1;
        answer_in[RTS_W'(answer_txn[lane].index)] = '{
            state: die_rsp_msg_i[lane].state,
            dirty: die_rsp_msg_i[lane].dirty,
            data_follows: die_rsp_msg_i[lane].data_follows
        };
      end
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (written_valid_i[bank] && (written_slot_i[bank] >= SLOT_W'(RT_SLOTS))) begin
        beat_arrive[RTS_W'((written_slot_i[bank] - SLOT_W'(RT_SLOTS)) >> 1)][written_slot_i[bank][0]]
          = 1'b1;
      end
    end
  end

  // Writeback match: pick one waiting answer, compare its line against every writeback entry, then
  // a two-stage find-first. An answer without data waits here until its match result is in.
  logic                   match_found;
  logic [      RTS_W-1:0] match_pick;
  logic [        RTS-1:0] match_grant;
  logic [LINE_ADDR_W-1:0] match_addr;
  logic                   pick_valid_q;
  logic [      RTS_W-1:0] pick_entry_q;
  logic [LINE_ADDR_W-1:0] pick_addr_q;
  logic [    ENTRIES-1:0] match_vector_q;
  logic                   match_valid_q;
  logic [      RTS_W-1:0] match_entry_q;
  logic                   match_valid_q2;
  logic [      RTS_W-1:0] match_entry_q2;
  logic                   writeback_found;
  logic [    INDEX_W-1:0] writeback_index;
  logic [    ENTRIES-1:0] data_given_q;
  logic                   writeback_take;

  acb_rr_arb #(
      .N(RTS)
  ) u_match_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (match_wait_q),
      .grant_o      (match_grant),
      .grant_index_o(match_pick),
      .advance_i    (1'b1)
  );

  assign match_found = (match_wait_q != '0);

  logic [RTS-1:0][LINE_ADDR_W-1:0] snoop_addr;

  always_comb begin
    for (int unsigned entry = 0; entry < RTS; entry++) begin
      snoop_addr[entry] = snoop_q[entry].addr;
    end
  end

  acb_onehot_mux #(
      .T(logic [LINE_ADDR_W-1:0]),
      .N(RTS)
  ) u_match_addr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(match_grant),
      .data_i  (snoop_addr),
      .data_o  (match_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q   <= 1'b0;
      pick_entry_q   <= '0;
      match_vector_q <= '0;
      match_valid_q  <= 1'b0;
      match_entry_q  <= '0;
      match_valid_q2 <= 1'b0;
      match_entry_q2 <= '0;
    end else begin
      pick_valid_q <= match_found;
      pick_entry_q <= match_pick;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        match_vector_q[entry] <= rt_writeback_i[entry] && !data_given_q[entry]
                                 && (rt_addr_i[entry] == pick_addr_q);
      end
      match_valid_q  <= pick_valid_q;
      match_entry_q  <= pick_entry_q;
      match_valid_q2 <= match_valid_q;
      match_entry_q2 <= match_entry_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_addr_q <= match_addr;
  end

  if (ENTRIES > 64) begin : g_match_wide
    acb_find_first_pipe #(
        .N(ENTRIES)
    ) u_match (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (match_vector_q),
        .found_o(writeback_found),
        .index_o(writeback_index)
    );
  end else begin : g_match_narrow
    logic               found;
    logic [INDEX_W-1:0] index;

    acb_find_first #(
        .N(ENTRIES)
    ) u_match (
        .req_i   (match_vector_q),
        .found_o (found),
        .index_o (index),
        .onehot_o()
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        writeback_found <= 1'b0;
        writeback_index <= '0;
      end else begin
        writeback_found <= found;
        writeback_index <= index;
      end
    end
  end

  // A writeback entry's data answers one snoop only. The flag is checked again on the result,
  // because a second snoop of the line can enter the match before the first one's result sets it.
  logic writeback_given;

  always_comb begin
    writeback_given = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      writeback_given = writeback_given
                        | (data_given_q[entry] && (writeback_index == INDEX_W'(entry)));
    end
  end

  assign writeback_take = match_valid_q2 && writeback_found && !writeback_given;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_given_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (!rt_writeback_i[entry]) begin
          data_given_q[entry] <= 1'b0;
        end else if (writeback_take && (writeback_index == INDEX_W'(entry))) begin
          data_given_q[entry] <= 1'b1;
        end
      end
    end
  end

  // requester entries padded to a power of two, so any index reads defined beats
  localparam int unsigned ENTRY_SPAN = 1 << INDEX_W;

  logic [ENTRY_SPAN-1:0][BEATS_PER_LINE-1:0] rt_beat_in;

  always_comb begin
    rt_beat_in              = '0;
    rt_beat_in[ENTRIES-1:0] = rt_beat_in_i;
  end

  // entry state
  always_comb begin
    for (int unsigned entry = 0; entry < RTS; entry++) begin
      from_writeback[entry] = !answer_q[entry].data_follows && writeback_hit_q[entry];
      data_known[entry] = answered_q[entry] && (answer_q[entry].data_follows || matched_q[entry]);
      beat_ready[entry] = '0;
      for (int unsigned beat = 0; beat < BEATS_PER_LINE; beat++) begin
        beat_ready[entry][beat] = data_known[entry] && !beat_sent_q[entry][beat]
          && (answer_q[entry].data_follows ? beat_in_q[entry][beat]
              : writeback_hit_q[entry] && rt_beat_in[writeback_index_q[entry]][beat]);
      end
      want_rsp[entry] = data_known[entry] && !rsp_sent_q[entry];
      want_dat[entry] = |beat_ready[entry];
      done[entry] = busy_q[entry] && rsp_sent_q[entry]
                    && (!(answer_q[entry].data_follows || writeback_hit_q[entry]) || (&beat_sent_q[entry]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q            <= '0;
      snp_sent_q        <= '0;
      answered_q        <= '0;
      match_wait_q      <= '0;
      matched_q         <= '0;
      writeback_hit_q   <= '0;
      writeback_index_q <= '0;
      rsp_sent_q        <= '0;
      beat_in_q         <= '0;
      beat_sent_q       <= '0;
    end else begin
      for (int unsigned entry = 0; entry < RTS; entry++) begin
        if (alloc[entry]) begin
          busy_q[entry]          <= 1'b1;
          snp_sent_q[entry]      <= 1'b0;
          answered_q[entry]      <= 1'b0;
          match_wait_q[entry]    <= 1'b0;
          matched_q[entry]       <= 1'b0;
          writeback_hit_q[entry] <= 1'b0;
          rsp_sent_q[entry]      <= 1'b0;
          beat_in_q[entry]       <= '0;
          beat_sent_q[entry]     <= '0;
        end else begin
          if (done[entry]) begin
            busy_q[entry] <= 1'b0;
          end
          if (snp_take[entry]) begin
            snp_sent_q[entry] <= 1'b1;
          end
          if (answer_arrive[entry]) begin
            answered_q[entry]   <= 1'b1;
            match_wait_q[entry] <= !answer_in[entry].data_follows;
          end
          if (match_grant[entry]) begin
            match_wait_q[entry] <= 1'b0;
          end
          if (match_valid_q2 && (match_entry_q2 == RTS_W'(entry))) begin
            matched_q[entry] <= 1'b1;
            writeback_hit_q[entry] <= writeback_take;
            writeback_index_q[entry] <= writeback_index;
          end
          if (rsp_take[entry]) begin
            rsp_sent_q[entry] <= 1'b1;
          end
          beat_in_q[entry]   <= beat_in_q[entry] | beat_arrive[entry];
          beat_sent_q[entry] <= beat_sent_q[entry] | beat_take[entry];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < RTS; entry++) begin
      if (alloc[entry]) begin
        snoop_q[entry] <= '{
            opcode: link_snp_msg_i[entry>>LOCAL_W].opcode,
            home_socket: link_snp_msg_i[entry>>LOCAL_W].src_socket,
            agent: link_snp_msg_i[entry>>LOCAL_W].agent,
            home_txn: link_snp_msg_i[entry>>LOCAL_W].txn,
            addr: link_snp_msg_i[entry>>LOCAL_W].addr
        };
      end
      if (answer_arrive[entry]) begin
        answer_q[entry] <= answer_in[entry];
      end
    end
  end

  // writeback entries still owed to a snoop answer
  always_comb begin
    rt_pinned_o = '0;
    for (int unsigned entry = 0; entry < RTS; entry++) begin
      if (busy_q[entry] && from_writeback[entry] && !(&beat_sent_q[entry])) begin
        rt_pinned_o[writeback_index_q[entry]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic [RTS-1:0] pinning;
  logic           pinned_twice;

  always_comb begin
    pinned_twice = 1'b0;
    for (int unsigned entry = 0; entry < RTS; entry++) begin
      pinning[entry] = busy_q[entry] && from_writeback[entry] && !(&beat_sent_q[entry]);
    end
    for (int unsigned first = 0; first < RTS; first++) begin
      for (int unsigned second = first + 1; second < RTS; second++) begin
        if (pinning[first] && pinning[second]
            && (writeback_index_q[first] == writeback_index_q[second])) begin
          pinned_twice = 1'b1;
        end
      end
    end
  end

  `ACB_ASSERT(one_answer_per_writeback, !pinned_twice)
  `ACB_ASSERT(answer_for_busy, (answer_arrive & ~(busy_q & snp_sent_q)) == '0)
  `ACB_ASSERT(answer_once, (answer_arrive & answered_q) == '0)
  for (genvar entry = 0; entry < RTS; entry++) begin : g_check
    `ACB_ASSERT(beat_for_busy, (beat_arrive[entry] != '0) |-> busy_q[entry])
    `ACB_ASSERT(beat_once, (beat_arrive[entry] & beat_in_q[entry]) == '0)
  end
  `ACB_ASSERT(snoop_hold, die_snp_valid_o && !die_snp_ready_i |=> $stable(die_snp_msg_o))
`endif

  // verilator lint_on PINCONNECTEMPTY

endmodule
