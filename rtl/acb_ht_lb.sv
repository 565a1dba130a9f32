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
    input  logic      [NP-1:0] link_dat_valid_i,
    input  acb_beat_t [NP-1:0] link_dat_beat_i,
    output logic      [NP-1:0] link_dat_ready_o,
    input  logic      [NP-1:0] link_fenced_i,
    input  logic      [NP-1:0] die_dat_valid_i,
    input  acb_beat_t [NP-1:0] die_dat_beat_i,
    output logic      [NP-1:0] die_dat_written_o,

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
    // GRANT tag of a read, given to its beat 0
    input  acb_grant_tag_t [READERS-1:0]    read_grant_tag_i,

    // beats out, per reader
    output logic           [READERS-1:0] out_valid_o,
    output acb_beat_t      [READERS-1:0] out_beat_o,
    output acb_grant_tag_t [READERS-1:0] out_grant_tag_o,
    input  logic           [READERS-1:0] out_ready_i
);

  `include "acb_assert.svh"

  localparam int unsigned SLOTS = 2 * LINES;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned WORD_W = BEAT_W + BEAT_BYTES + 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    logic [LINE_W-1:0]  line;
    logic [AGENT_W-1:0] agent;
    logic [TXN_W-1:0]   txn;
    logic               poison;
    logic               keep_mask;
    acb_grant_tag_t     grant;
  } read_desc_t;

  typedef struct packed {
    acb_grant_tag_t grant;
    acb_beat_t      beat;
  } out_beat_t;

  typedef struct packed {
    logic                  poison;
    logic [BEAT_BYTES-1:0] byte_en;
    logic [BEAT_W-1:0]     data;
  } word_t;

  // beat slot 2 * line + beat
  slot_t [NP-1:0] link_slot;
  word_t [NP-1:0] link_word;
  slot_t [NP-1:0] die_slot;
  word_t [NP-1:0] die_word;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      link_slot[port] = {
        LINE_W'(link_dat_beat_i[port].tag.txn[TXN_INDEX_W-1:0]), link_dat_beat_i[port].tag.beat
      };
      link_word[port] = '{
          poison: link_dat_beat_i[port].tag.poison,
          byte_en: link_dat_beat_i[port].tag.byte_en,
          data: link_dat_beat_i[port].data
      };
      die_slot[port] = {
        LINE_W'(die_dat_beat_i[port].tag.txn[TXN_INDEX_W-1:0]), die_dat_beat_i[port].tag.beat
      };
      die_word[port] = '{
          poison: die_dat_beat_i[port].tag.poison,
          byte_en: die_dat_beat_i[port].tag.byte_en,
          data: die_dat_beat_i[port].data
      };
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
  logic       [READERS-1:0]                  read_issue;
  word_t      [READERS-1:0]                  read_word;
  logic       [READERS-1:0]                  pending_q;
  logic       [READERS-1:0]                  pending_beat_q;
  read_desc_t [READERS-1:0]                  pending_desc_q;
  logic       [READERS-1:0]                  out_push;
  out_beat_t  [READERS-1:0]                  out_beat_in;
  out_beat_t  [READERS-1:0]                  out_head;
  logic       [READERS-1:0]                  out_empty;
  logic       [READERS-1:0][OUT_COUNT_W-1:0] out_count;
  slot_t      [  BANKS-1:0]                  written_slot;

  acb_lb_front #(
      .SLOTS     (SLOTS),
      .BANKS     (BANKS),
      .WORD_W    (WORD_W),
      .LINK_PORTS(NP),
      .DIE_PORTS (NP),
      .READERS   (READERS)
  ) u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_valid_i   (link_dat_valid_i),
      .link_slot_i    (link_slot),
      .link_word_i    (link_word),
      .link_ready_o   (link_dat_ready_o),
      .link_fenced_i  (link_fenced_i),
      .die_valid_i    (die_dat_valid_i),
      .die_slot_i     (die_slot),
      .die_word_i     (die_word),
      .die_written_o  (die_dat_written_o),
      .written_valid_o(written_valid_o),
      .written_slot_o (written_slot),
      .read_valid_i   (read_want),
      .read_slot_i    (read_slot),
      .read_grant_o   (read_issue),
      .read_word_o    (read_word)
  );

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      written_line_o[bank] = LINE_W'(written_slot[bank] >> 1);
      written_beat_o[bank] = written_slot[bank][0];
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
            keep_mask: read_keep_mask_i[reader],
            grant: read_grant_tag_i[reader]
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
        .T    (out_beat_t),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (out_push[reader]),
        .data_i (out_beat_in[reader]),
        .full_o (),
        .pop_i  (out_valid_o[reader] && out_ready_i[reader]),
        .data_o (out_head[reader]),
        .empty_o(out_empty[reader]),
        .count_o(out_count[reader])
    );

    assign out_valid_o[reader]     = !out_empty[reader];
    assign out_beat_o[reader]      = out_head[reader].beat;
    assign out_grant_tag_o[reader] = out_head[reader].grant;
  end
  // verilator lint_on PINCONNECTEMPTY

  assign desc_pop = read_issue & beat_q;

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
        pending_beat_q[reader] <= beat_q[reader];
        pending_desc_q[reader] <= desc_head[reader];
      end
    end
  end

  // beat assembly
  always_comb begin
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      word_t word;
      word                            = read_word[reader];
      out_push[reader]                     = pending_q[reader];
      out_beat_in[reader].beat.tag.agent   = pending_desc_q[reader].agent;
      out_beat_in[reader].beat.tag.txn     = pending_desc_q[reader].txn;
      out_beat_in[reader].beat.tag.beat    = pending_beat_q[reader];
      out_beat_in[reader].beat.tag.poison  = word.poison || pending_desc_q[reader].poison;
      out_beat_in[reader].beat.tag.byte_en = pending_desc_q[reader].keep_mask ? word.byte_en : '1;
      out_beat_in[reader].beat.data        = pending_desc_q[reader].poison ? '0 : word.data;
      out_beat_in[reader].grant            = pending_beat_q[reader] ? '0
                                             : pending_desc_q[reader].grant;
    end
  end

`ifndef SYNTHESIS
  for (genvar port = 0; port < NP; port++) begin : g_check_port
    `ACB_ASSERT(link_line_in_range, link_dat_valid_i[port] |-> 32'(link_slot[port]) < SLOTS)
    `ACB_ASSERT(die_line_in_range, die_dat_valid_i[port] |-> 32'(die_slot[port]) < SLOTS)
  end
  for (genvar reader = 0; reader < READERS; reader++) begin : g_check_reader
    `ACB_ASSERT(read_line_in_range, read_valid_i[reader] |-> (32'(read_line_i[reader]) < LINES))
    `ACB_ASSERT(out_beat_stable,
                out_valid_o[reader] && !out_ready_i[reader] |=> out_valid_o[reader])
  end
`endif

endmodule
