module acb_ht_lb
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned LINES = 204,
    parameter int unsigned READERS = 5,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned LINE_W = $clog2(LINES),
    localparam int unsigned BANKS = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // inbound beats, tag.txn.index names the line
    input logic      [NP-1:0] link_dat_valid_i,
    input acb_beat_t [NP-1:0] link_dat_beat_i,
    input logic      [NP-1:0] die_dat_valid_i,
    input acb_beat_t [NP-1:0] die_dat_beat_i,

    // beats now readable, one per bank per cycle
    output logic [BANKS-1:0]             written_valid_o,
    output logic [BANKS-1:0][LINE_W-1:0] written_line_o,
    output logic [BANKS-1:0]             written_beat_o,

    // whole-line read requests
    input  logic [READERS-1:0]              read_valid_i,
    output logic [READERS-1:0]              read_ready_o,
    input  logic [READERS-1:0][ LINE_W-1:0] read_line_i,
    input  logic [READERS-1:0][AGENT_W-1:0] read_agent_i,
    input  logic [READERS-1:0][  TXN_W-1:0] read_txn_i,
    input  logic [READERS-1:0]              read_poison_i,
    input  logic [READERS-1:0]              read_keep_mask_i,

    // beats out, per reader
    output logic      [READERS-1:0] out_valid_o,
    output acb_beat_t [READERS-1:0] out_beat_o,
    input  logic      [READERS-1:0] out_ready_i
);

  `include "acb_assert.svh"

  localparam int unsigned PORTS = 2 * NP;
  localparam int unsigned SLOTS = 2 * LINES;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ROWS = (SLOTS + BANKS - 1) / BANKS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WORD_W = BEAT_W + BEAT_BYTES + 1;
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned READER_W = (READERS > 1) ? $clog2(READERS) : 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    logic [LINE_W-1:0]  line;
    logic [AGENT_W-1:0] agent;
    logic [TXN_W-1:0]   txn;
    logic               poison;
    logic               keep_mask;
  } read_desc_t;

  typedef struct packed {
    logic                  poison;
    logic [BEAT_BYTES-1:0] byte_en;
    logic [BEAT_W-1:0]     data;
  } word_t;

  // Beat slot a = 2 * line + beat sits in bank a mod 3, row a / 3. The tables are constants, so
  // no divider is built.
  function automatic logic [SLOTS-1:0][1:0] bank_table();
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      bank_table[slot] = 2'(slot % BANKS);
    end
  endfunction

  function automatic logic [SLOTS-1:0][ROW_W-1:0] row_table();
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      row_table[slot] = ROW_W'(slot / BANKS);
    end
  endfunction

  localparam logic [SLOTS-1:0][1:0] BANK_OF = bank_table();
  localparam logic [SLOTS-1:0][ROW_W-1:0] ROW_OF = row_table();

  // staging fifos: links first, then lanes
  logic  [PORTS-1:0]             stage_push;
  word_t [PORTS-1:0]             stage_word_in;
  slot_t [PORTS-1:0]             stage_slot_in;
  logic  [PORTS-1:0]             stage_pop;
  logic  [PORTS-1:0]             stage_empty;
  logic  [PORTS-1:0][WORD_W-1:0] stage_word;
  slot_t [PORTS-1:0]             stage_slot;

  always_comb begin
    for (int unsigned link = 0; link < NP; link++) begin
      stage_push[link] = link_dat_valid_i[link];
      stage_word_in[link] = {
        link_dat_beat_i[link].tag.poison,
        link_dat_beat_i[link].tag.byte_en,
        link_dat_beat_i[link].data
      };
      stage_slot_in[link] = {
        LINE_W'(link_dat_beat_i[link].tag.txn[TXN_INDEX_W-1:0]), link_dat_beat_i[link].tag.beat
      };
      stage_push[NP+link] = die_dat_valid_i[link];
      stage_word_in[NP+link] = {
        die_dat_beat_i[link].tag.poison, die_dat_beat_i[link].tag.byte_en, die_dat_beat_i[link].data
      };
      stage_slot_in[NP+link] = {
        LINE_W'(die_dat_beat_i[link].tag.txn[TXN_INDEX_W-1:0]), die_dat_beat_i[link].tag.beat
      };
    end
  end

  // outputs not needed here are left open
  // verilator lint_off PINCONNECTEMPTY
  for (genvar port = 0; port < PORTS; port++) begin : g_stage
    acb_fifo_ram #(
        .WIDTH(WORD_W),
        .DEPTH((port < NP) ? LINK_CREDITS_DAT : ODP_CREDITS_DAT),
        .TAG_T(slot_t)
    ) u_stage (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (stage_push[port]),
        .data_i (stage_word_in[port]),
        .tag_i  (stage_slot_in[port]),
        .full_o (),
        .pop_i  (stage_pop[port]),
        .data_o (stage_word[port]),
        .tag_o  (stage_slot[port]),
        .empty_o(stage_empty[port]),
        .count_o()
    );
  end
  // verilator lint_on PINCONNECTEMPTY

  // per-bank write choice
  logic [BANKS-1:0][ PORTS-1:0] write_request;
  logic [BANKS-1:0][ PORTS-1:0] write_grant;
  logic [BANKS-1:0][PORT_W-1:0] write_index;
  logic [BANKS-1:0]             write_enable;
  logic [BANKS-1:0][ ROW_W-1:0] write_row;
  logic [BANKS-1:0][WORD_W-1:0] write_word;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        write_request[bank][port] = !stage_empty[port] && (BANK_OF[stage_slot[port]] == 2'(bank));
      end
    end
  end

  // read side
  logic       [READERS-1:0]                  desc_empty;
  logic       [READERS-1:0]                  desc_pop;
  read_desc_t [READERS-1:0]                  desc_in;
  read_desc_t [READERS-1:0]                  desc_head;
  logic       [READERS-1:0]                  desc_full;
  logic       [READERS-1:0]                  beat_q;
  logic       [READERS-1:0]                  read_want;
  slot_t      [READERS-1:0]                  read_slot;
  logic       [  BANKS-1:0][    READERS-1:0] read_request;
  logic       [  BANKS-1:0][    READERS-1:0] read_grant;
  logic       [  BANKS-1:0][   READER_W-1:0] read_index;
  logic       [  BANKS-1:0]                  read_enable;
  logic       [  BANKS-1:0][      ROW_W-1:0] read_row;
  logic       [  BANKS-1:0][     WORD_W-1:0] read_word;
  logic       [READERS-1:0]                  read_issue;
  logic       [READERS-1:0]                  pending_q;
  logic       [READERS-1:0][            1:0] pending_bank_q;
  logic       [READERS-1:0]                  pending_beat_q;
  read_desc_t [READERS-1:0]                  pending_desc_q;
  logic       [READERS-1:0]                  out_push;
  acb_beat_t  [READERS-1:0]                  out_beat_in;
  logic       [READERS-1:0]                  out_empty;
  logic       [READERS-1:0][OUT_COUNT_W-1:0] out_count;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    acb_rr_arb #(
        .N(PORTS)
    ) u_write_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (write_request[bank]),
        .grant_o      (write_grant[bank]),
        .grant_index_o(write_index[bank]),
        .advance_i    (1'b1)
    );

    acb_rr_arb #(
        .N(READERS)
    ) u_read_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (read_request[bank]),
        .grant_o      (read_grant[bank]),
        .grant_index_o(read_index[bank]),
        .advance_i    (1'b1)
    );

    assign write_enable[bank] = |write_request[bank];
    assign write_row[bank]    = ROW_OF[stage_slot[write_index[bank]]];
    assign write_word[bank]   = stage_word[write_index[bank]];
    assign read_enable[bank]  = |read_request[bank];
    assign read_row[bank]     = ROW_OF[read_slot[read_index[bank]]];

    acb_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(WORD_W)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (write_enable[bank]),
        .waddr_i(write_row[bank]),
        .wdata_i(write_word[bank]),
        .re_i   (read_enable[bank]),
        .raddr_i(read_row[bank]),
        .rdata_o(read_word[bank])
    );

    assign written_valid_o[bank] = write_enable[bank];
    assign written_line_o[bank]  = LINE_W'(stage_slot[write_index[bank]] >> 1);
    assign written_beat_o[bank]  = stage_slot[write_index[bank]][0];
  end

  always_comb begin
    stage_pop = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      stage_pop = stage_pop | write_grant[bank];
    end
  end

  // readers
  // outputs not needed here are left open
  // verilator lint_off PINCONNECTEMPTY
  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    assign desc_in[reader] = '{
            line: read_line_i[reader],
            agent: read_agent_i[reader],
            txn: read_txn_i[reader],
            poison: read_poison_i[reader],
            keep_mask: read_keep_mask_i[reader]
        };

    acb_fifo #(
        .T    (read_desc_t),
        .DEPTH(2)
    ) u_desc (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (read_valid_i[reader] && !desc_full[reader]),
        .data_i (desc_in[reader]),
        .full_o (desc_full[reader]),
        .pop_i  (desc_pop[reader]),
        .data_o (desc_head[reader]),
        .empty_o(desc_empty[reader]),
        .count_o()
    );

    assign read_ready_o[reader] = !desc_full[reader];

    // room for the beat in flight and this one
    assign read_want[reader] = !desc_empty[reader]
                               && ((OUT_COUNT_W'(pending_q[reader]) + out_count[reader])
                                   < OUT_COUNT_W'(OUT_DEPTH));
    assign read_slot[reader] = {desc_head[reader].line, beat_q[reader]};

    acb_fifo #(
        .T    (acb_beat_t),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (out_push[reader]),
        .data_i (out_beat_in[reader]),
        .full_o (),
        .pop_i  (out_valid_o[reader] && out_ready_i[reader]),
        .data_o (out_beat_o[reader]),
        .empty_o(out_empty[reader]),
        .count_o(out_count[reader])
    );

    assign out_valid_o[reader] = !out_empty[reader];
  end
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        read_request[bank][reader] = read_want[reader] && (BANK_OF[read_slot[reader]] == 2'(bank));
      end
    end
    read_issue = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      read_issue = read_issue | read_grant[bank];
    end
    desc_pop = read_issue & beat_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q    <= '0;
      pending_q <= '0;
    end else begin
      beat_q    <= beat_q ^ read_issue;
      pending_q <= read_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      if (read_issue[reader]) begin
        pending_bank_q[reader] <= BANK_OF[read_slot[reader]];
        pending_beat_q[reader] <= beat_q[reader];
        pending_desc_q[reader] <= desc_head[reader];
      end
    end
  end

  // beat assembly
  always_comb begin
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      word_t word;
      word                            = word_t'(read_word[pending_bank_q[reader]]);
      out_push[reader]                = pending_q[reader];
      out_beat_in[reader].tag.agent   = pending_desc_q[reader].agent;
      out_beat_in[reader].tag.txn     = pending_desc_q[reader].txn;
      out_beat_in[reader].tag.beat    = pending_beat_q[reader];
      out_beat_in[reader].tag.poison  = word.poison || pending_desc_q[reader].poison;
      out_beat_in[reader].tag.byte_en = pending_desc_q[reader].keep_mask ? word.byte_en : '1;
      out_beat_in[reader].data        = pending_desc_q[reader].poison ? '0 : word.data;
    end
  end

`ifndef SYNTHESIS
  for (genvar port = 0; port < PORTS; port++) begin : g_check_port
    `ACB_ASSERT(beat_line_in_range, stage_push[port] |-> (stage_slot_in[port] < slot_t'(SLOTS)))
  end
  for (genvar reader = 0; reader < READERS; reader++) begin : g_check_reader
    `ACB_ASSERT(read_line_in_range, read_valid_i[reader] |-> (read_line_i[reader] < LINE_W'(LINES)))
    `ACB_ASSERT(out_beat_stable,
                out_valid_o[reader] && !out_ready_i[reader] |=> out_valid_o[reader])
  end
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_check_bank
    `ACB_ASSERT(one_write_per_port, $onehot0(write_grant[bank]))
  end
`endif

endmodule
