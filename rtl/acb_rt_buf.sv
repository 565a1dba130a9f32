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
    input logic rst_ni,

    // inbound beats, never held
    input logic [LINK_PORTS+DIE_PORTS-1:0]             write_valid_i,
    input logic [LINK_PORTS+DIE_PORTS-1:0][SLOT_W-1:0] write_slot_i,
    input logic [LINK_PORTS+DIE_PORTS-1:0][WORD_W-1:0] write_word_i,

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

  // fill levels and one-hot picks of the common blocks are not needed here
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned BANK_W = 2;
  localparam int unsigned BEAT_DEPTH = 4;
  localparam int unsigned ROWS = (SLOTS + BANKS - 1) / BANKS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PORTS = LINK_PORTS + DIE_PORTS;
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned READER_W = (READERS > 1) ? $clog2(READERS) : 1;

  typedef logic [SLOT_W-1:0] slot_t;

  logic          [  PORTS-1:0]                           head_valid;
  logic          [  PORTS-1:0][              SLOT_W-1:0] head_slot;
  logic          [  PORTS-1:0][              WORD_W-1:0] head_word;
  logic          [  PORTS-1:0]                           port_empty;
  logic          [  PORTS-1:0]                           port_full;
  logic          [  PORTS-1:0]                           port_pop;
  logic          [  BANKS-1:0][               PORTS-1:0] write_request;
  logic          [  BANKS-1:0][               PORTS-1:0] write_grant;
  logic          [  BANKS-1:0][              PORT_W-1:0] write_port;
  logic          [  BANKS-1:0][             READERS-1:0] read_request;
  logic          [  BANKS-1:0][             READERS-1:0] read_grant;
  logic          [  BANKS-1:0][            READER_W-1:0] read_reader;
  logic          [  BANKS-1:0][              WORD_W-1:0] bank_word;
  logic          [READERS-1:0][              BANK_W-1:0] read_bank_q;

  logic          [READERS-1:0]                           reader_room;
  logic          [READERS-1:0]                           inflight_q;
  acb_beat_tag_t [READERS-1:0]                           inflight_tag_q;
  acb_beat_t     [READERS-1:0]                           read_beat;
  logic          [READERS-1:0]                           queue_empty;
  logic          [READERS-1:0][$clog2(BEAT_DEPTH+1)-1:0] queue_count;

  // staging fifos, each as deep as its port's data credits
  for (genvar port = 0; port < PORTS; port++) begin : g_stage
    localparam int unsigned STAGE_DEPTH = (port < LINK_PORTS) ? LINK_CREDITS_DAT : ODP_CREDITS_DAT;

    acb_fifo_ram #(
        .WIDTH(WORD_W),
        .DEPTH(STAGE_DEPTH),
        .TAG_T(slot_t)
    ) u_stage (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (write_valid_i[port]),
        .data_i (write_word_i[port]),
        .tag_i  (write_slot_i[port]),
        .full_o (port_full[port]),
        .pop_i  (port_pop[port]),
        .data_o (head_word[port]),
        .tag_o  (head_slot[port]),
        .empty_o(port_empty[port]),
        .count_o()
    );

    assign head_valid[port] = !port_empty[port];
  end

  // one write and one read per bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [ROW_W-1:0] read_row;

    always_comb begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        write_request[bank][port] = head_valid[port]
                                    && (head_slot[port][BANK_W-1:0] == BANK_W'(bank));
      end
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        read_request[bank][reader] = read_valid_i[reader] && reader_room[reader]
                                     && (read_slot_i[reader][BANK_W-1:0] == BANK_W'(bank));
      end
    end

    acb_rr_arb #(
        .N(PORTS)
    ) u_write_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (write_request[bank]),
        .grant_o      (write_grant[bank]),
        .grant_index_o(write_port[bank]),
        .advance_i    (1'b1)
    );

    acb_rr_arb #(
        .N(READERS)
    ) u_read_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (read_request[bank]),
        .grant_o      (read_grant[bank]),
        .grant_index_o(read_reader[bank]),
        .advance_i    (1'b1)
    );

    assign written_valid_o[bank] = |write_request[bank];
    assign written_slot_o[bank]  = head_slot[write_port[bank]];
    assign read_row              = ROW_W'(read_slot_i[read_reader[bank]] >> BANK_W);

    acb_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (written_valid_o[bank]),
        .waddr_i(ROW_W'(written_slot_o[bank] >> BANK_W)),
        .wdata_i(head_word[write_port[bank]]),
        .re_i   (|read_request[bank]),
        .raddr_i(read_row),
        .rdata_o(bank_word[bank])
    );
  end

  always_comb begin
    port_pop     = '0;
    read_grant_o = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      port_pop     = port_pop | write_grant[bank];
      read_grant_o = read_grant_o | read_grant[bank];
    end
  end

  // beats read out, one queue per reader
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q     <= '0;
      inflight_tag_q <= '0;
      read_bank_q    <= '0;
    end else begin
      inflight_q <= read_grant_o;
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        if (read_grant_o[reader]) begin
          inflight_tag_q[reader] <= read_tag_i[reader];
          read_bank_q[reader]    <= read_slot_i[reader][BANK_W-1:0];
        end
      end
    end
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    logic [WORD_W-1:0] word;

    assign reader_room[reader] = 32'(queue_count[reader]) + 32'(inflight_q[reader]) < BEAT_DEPTH - 1;
    assign word = bank_word[read_bank_q[reader]];

    always_comb begin
      read_beat[reader]             = '0;
      read_beat[reader].tag         = inflight_tag_q[reader];
      read_beat[reader].tag.poison  = word[BEAT_W+BEAT_BYTES];
      read_beat[reader].tag.byte_en = word[BEAT_W+:BEAT_BYTES];
      read_beat[reader].data        = word[BEAT_W-1:0];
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

`ifndef SYNTHESIS
  for (genvar port = 0; port < PORTS; port++) begin : g_check
    `ACB_ASSERT(stage_no_overflow, write_valid_i[port] |-> !port_full[port] || port_pop[port])
    `ACB_ASSERT(write_slot_in_range, write_valid_i[port] |-> int'(write_slot_i[port]) < SLOTS)
  end
  for (genvar reader = 0; reader < READERS; reader++) begin : g_read_check
    `ACB_ASSERT(read_slot_in_range, read_valid_i[reader] |-> int'(read_slot_i[reader]) < SLOTS)
  end
`endif

  // verilator lint_on PINCONNECTEMPTY

endmodule
