module acb_rt_buf
  import acb_pkg::*;
#(
    parameter int unsigned SLOTS = 432,
    parameter int unsigned LINK_PORTS = 3,
    parameter int unsigned DIE_PORTS = 3,
    parameter int unsigned READERS = 4,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned WORD_W = 1 + BEAT_BYTES + BEAT_W,
    localparam int unsigned BANKS = 4
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // inbound beats, links first, then die lanes
    input  logic [LINK_PORTS+DIE_PORTS-1:0]             write_valid_i,
    input  logic [LINK_PORTS+DIE_PORTS-1:0][SLOT_W-1:0] write_slot_i,
    input  logic [LINK_PORTS+DIE_PORTS-1:0][WORD_W-1:0] write_word_i,
    output logic [          LINK_PORTS-1:0]             link_ready_o,
    input  logic [          LINK_PORTS-1:0]             link_fenced_i,
    output logic [           DIE_PORTS-1:0]             die_written_o,

    // slots written into the banks this cycle
    output logic [BANKS-1:0]             written_valid_o,
    output logic [BANKS-1:0][SLOT_W-1:0] written_slot_o,

    // readers, each with its own queue of beats read out
    input  logic          [READERS-1:0]             read_valid_i,
    input  logic          [READERS-1:0][SLOT_W-1:0] read_slot_i,
    input  acb_beat_tag_t [READERS-1:0]             read_tag_i,
    output logic          [READERS-1:0]             read_grant_o,
    output logic          [READERS-1:0]             beat_valid_o,
    output acb_beat_t     [READERS-1:0]             beat_o,
    input  logic          [READERS-1:0]             beat_ready_i
);

  `include "acb_assert.svh"

  localparam int unsigned BEAT_DEPTH = 4;
  localparam int unsigned PORTS = LINK_PORTS + DIE_PORTS;

  logic          [READERS-1:0]                           reader_room;
  logic          [READERS-1:0]                           read_want;
  logic          [READERS-1:0][              WORD_W-1:0] read_word;
  logic          [READERS-1:0]                           inflight_q;
  acb_beat_tag_t [READERS-1:0]                           inflight_tag_q;
  acb_beat_t     [READERS-1:0]                           read_beat;
  logic          [READERS-1:0]                           queue_empty;
  logic          [READERS-1:0][$clog2(BEAT_DEPTH+1)-1:0] queue_count;

  assign read_want = read_valid_i & reader_room;

  acb_lb_front #(
      .SLOTS     (SLOTS),
      .BANKS     (BANKS),
      .WORD_W    (WORD_W),
      .LINK_PORTS(LINK_PORTS),
      .DIE_PORTS (DIE_PORTS),
      .READERS   (READERS)
  ) u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_valid_i   (write_valid_i[LINK_PORTS-1:0]),
      .link_slot_i    (write_slot_i[LINK_PORTS-1:0]),
      .link_word_i    (write_word_i[LINK_PORTS-1:0]),
      .link_ready_o   (link_ready_o),
      .link_fenced_i  (link_fenced_i),
      .die_valid_i    (write_valid_i[PORTS-1:LINK_PORTS]),
      .die_slot_i     (write_slot_i[PORTS-1:LINK_PORTS]),
      .die_word_i     (write_word_i[PORTS-1:LINK_PORTS]),
      .die_written_o  (die_written_o),
      .written_valid_o(written_valid_o),
      .written_slot_o (written_slot_o),
      .read_valid_i   (read_want),
      .read_slot_i    (read_slot_i),
      .read_grant_o   (read_grant_o),
      .read_word_o    (read_word)
  );

  // beats read out, one queue per reader
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q     <= '0;
      inflight_tag_q <= '0;
    end else begin
      inflight_q <= read_grant_o;
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        if (read_grant_o[reader]) begin
          inflight_tag_q[reader] <= read_tag_i[reader];
        end
      end
    end
  end

  // full flags are not needed here
  // verilator lint_off PINCONNECTEMPTY
  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    logic [WORD_W-1:0] word;

    assign reader_room[reader] = 32'(queue_count[reader]) + 32'(inflight_q[reader]) < BEAT_DEPTH - 1;
    assign word = read_word[reader];

    always_comb begin
      read_beat[reader]             = '0;
      read_beat[reader].tag         = inflight_tag_q[reader];
      read_beat[reader].tag.poison  = word[BEAT_W+BEAT_BYTES];
      read_beat[reader].tag.byte_en = word[BEAT_W+:BEAT_BYTES];
      read_beat[reader].data        = word[BEAT_W-1:0];
      // a reader asking for poison gets a made-up beat in place of the word
      if (inflight_tag_q[reader].poison) begin
        read_beat[reader].tag.poison  = 1'b1;
        read_beat[reader].tag.byte_en = '1;
        read_beat[reader].data        = '0;
      end
    end

    acb_fifo #(
        .T    (acb_beat_t),
        .DEPTH(BEAT_DEPTH)
    ) u_out (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (inflight_q[reader]),
        .data_i (read_beat[reader]),
        .full_o (),
        .pop_i  (beat_valid_o[reader] && beat_ready_i[reader]),
        .data_o (beat_o[reader]),
        .empty_o(queue_empty[reader]),
        .count_o(queue_count[reader])
    );

    assign beat_valid_o[reader] = !queue_empty[reader];
  end
  // verilator lint_on PINCONNECTEMPTY

`ifndef SYNTHESIS
  for (genvar reader = 0; reader < READERS; reader++) begin : g_read_check
    `ACB_ASSERT(read_granted_wanted, read_grant_o[reader] |-> read_want[reader])
  end
`endif

endmodule
