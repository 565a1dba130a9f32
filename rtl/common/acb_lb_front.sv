module acb_lb_front #(
    parameter int unsigned SLOTS = 408,
    parameter int unsigned BANKS = 3,
    parameter int unsigned WORD_W = 289,
    parameter int unsigned LINK_PORTS = 3,
    parameter int unsigned DIE_PORTS = 3,
    parameter int unsigned READERS = 5,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // link beats, held by the unpacker until their bank takes them
    input  logic [LINK_PORTS-1:0]             link_valid_i,
    input  logic [LINK_PORTS-1:0][SLOT_W-1:0] link_slot_i,
    input  logic [LINK_PORTS-1:0][WORD_W-1:0] link_word_i,
    output logic [LINK_PORTS-1:0]             link_ready_o,
    // A fenced peer's beat is dropped by its unpacker without a grant. Only the checks read this.
    input  logic [LINK_PORTS-1:0]             link_fenced_i,

    // die beats, held by the on-die port's lane FIFOs until their bank takes them
    input  logic [DIE_PORTS-1:0]             die_valid_i,
    input  logic [DIE_PORTS-1:0][SLOT_W-1:0] die_slot_i,
    input  logic [DIE_PORTS-1:0][WORD_W-1:0] die_word_i,
    // die beats written into their banks, which frees their lane credits
    output logic [DIE_PORTS-1:0]             die_written_o,

    // slots written into the banks this cycle
    output logic [BANKS-1:0]             written_valid_o,
    output logic [BANKS-1:0][SLOT_W-1:0] written_slot_o,

    // reads, the word follows a grant by one cycle
    input  logic [READERS-1:0]             read_valid_i,
    input  logic [READERS-1:0][SLOT_W-1:0] read_slot_i,
    output logic [READERS-1:0]             read_grant_o,
    output logic [READERS-1:0][WORD_W-1:0] read_word_o
);

  `include "acb_assert.svh"

  localparam int unsigned PORTS = LINK_PORTS + DIE_PORTS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned ROWS = (SLOTS + BANKS - 1) / BANKS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam bit BANKS_POW2 = (BANKS & (BANKS - 1)) == 0;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [WORD_W-1:0] word_t;

  // Slot s sits in bank s mod BANKS, row s / BANKS. Without a power-of-two bank count both
  // come from constant tables, so no divider is built. The tables span every slot number, so
  // a number past the last slot reads a defined entry.
  localparam int unsigned SLOT_SPAN = 1 << SLOT_W;

  function automatic logic [SLOT_SPAN-1:0][BANK_W-1:0] bank_table();
    for (int unsigned slot = 0; slot < SLOT_SPAN; slot++) begin
      bank_table[slot] = BANK_W'(slot % BANKS);
    end
  endfunction

  function automatic logic [SLOT_SPAN-1:0][ROW_W-1:0] row_table();
    for (int unsigned slot = 0; slot < SLOT_SPAN; slot++) begin
      row_table[slot] = ROW_W'(slot / BANKS);
    end
  endfunction

  localparam logic [SLOT_SPAN-1:0][BANK_W-1:0] BANK_OF = bank_table();
  localparam logic [SLOT_SPAN-1:0][ROW_W-1:0] ROW_OF = row_table();

  function automatic bank_t bank_of(input slot_t slot);
    return BANKS_POW2 ? bank_t'(slot) : BANK_OF[slot];
  endfunction

  function automatic row_t row_of(input slot_t slot);
    return BANKS_POW2 ? row_t'(slot >> BANK_W) : ROW_OF[slot];
  endfunction

  // write ports: links first, then die lanes
  logic  [PORTS-1:0] port_valid;
  slot_t [PORTS-1:0] port_slot;
  word_t [PORTS-1:0] port_word;
  logic  [PORTS-1:0] port_taken;

  always_comb begin
    for (int unsigned port = 0; port < LINK_PORTS; port++) begin
      port_valid[port] = link_valid_i[port];
      port_slot[port]  = link_slot_i[port];
      port_word[port]  = link_word_i[port];
    end
    for (int unsigned port = 0; port < DIE_PORTS; port++) begin
      port_valid[LINK_PORTS+port] = die_valid_i[port];
      port_slot[LINK_PORTS+port]  = die_slot_i[port];
      port_word[LINK_PORTS+port]  = die_word_i[port];
    end
  end

  // one write and one read per bank
  logic  [  BANKS-1:0][  PORTS-1:0] write_request;
  logic  [  BANKS-1:0][  PORTS-1:0] write_grant;
  logic  [  BANKS-1:0][READERS-1:0] read_request;
  logic  [  BANKS-1:0][READERS-1:0] read_grant;
  word_t [  BANKS-1:0]              bank_word;
  bank_t [READERS-1:0]              read_bank_q;

  typedef struct packed {
    slot_t slot;
    word_t word;
  } beat_t;

  beat_t [PORTS-1:0] port_beat;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      port_beat[port] = '{slot: port_slot[port], word: port_word[port]};
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_comb begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        write_request[bank][port] = port_valid[port] && (bank_of(port_slot[port]) == bank_t'(bank));
      end
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        read_request[bank][reader] = read_valid_i[reader] &&
            (bank_of(read_slot_i[reader]) == bank_t'(bank));
      end
    end

    // the one-hot grants select the beat and slot
    // verilator lint_off PINCONNECTEMPTY
    acb_rr_arb #(
        .N(PORTS)
    ) u_write_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (write_request[bank]),
        .grant_o      (write_grant[bank]),
        .grant_index_o(),
        .advance_i    (1'b1)
    );

    acb_rr_arb #(
        .N(READERS)
    ) u_read_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (read_request[bank]),
        .grant_o      (read_grant[bank]),
        .grant_index_o(),
        .advance_i    (1'b1)
    );
    // verilator lint_on PINCONNECTEMPTY

    beat_t write_beat;
    slot_t read_slot;

    acb_onehot_mux #(
        .T(beat_t),
        .N(PORTS)
    ) u_write_mux (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .select_i(write_grant[bank]),
        .data_i  (port_beat),
        .data_o  (write_beat)
    );

    acb_onehot_mux #(
        .T(slot_t),
        .N(READERS)
    ) u_read_mux (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .select_i(read_grant[bank]),
        .data_i  (read_slot_i),
        .data_o  (read_slot)
    );

    assign written_valid_o[bank] = |write_request[bank];
    assign written_slot_o[bank]  = write_beat.slot;

    acb_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (written_valid_o[bank]),
        .waddr_i(row_of(write_beat.slot)),
        .wdata_i(write_beat.word),
        .re_i   (|read_request[bank]),
        .raddr_i(row_of(read_slot)),
        .rdata_o(bank_word[bank])
    );
  end

  always_comb begin
    port_taken   = '0;
    read_grant_o = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      port_taken   = port_taken | write_grant[bank];
      read_grant_o = read_grant_o | read_grant[bank];
    end
  end

  assign link_ready_o  = port_taken[LINK_PORTS-1:0];
  assign die_written_o = port_taken[PORTS-1:LINK_PORTS];

  // read data
  always_ff @(posedge clk_i) begin
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      if (read_grant_o[reader]) begin
        read_bank_q[reader] <= bank_of(read_slot_i[reader]);
      end
    end
  end

  // banks padded to a power of two, read as zero past the last
  localparam int unsigned BANK_SPAN = 1 << BANK_W;

  word_t [BANK_SPAN-1:0] bank_word_pad;

  always_comb begin
    bank_word_pad            = '0;
    bank_word_pad[BANKS-1:0] = bank_word;
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      read_word_o[reader] = bank_word_pad[read_bank_q[reader]];
    end
  end

`ifndef SYNTHESIS
  logic [PORTS-1:0] port_fenced;

  assign port_fenced = {{DIE_PORTS{1'b0}}, link_fenced_i};

  for (genvar port = 0; port < PORTS; port++) begin : g_check_port
    `ACB_ASSERT(write_slot_in_range, port_valid[port] |-> 32'(port_slot[port]) < SLOTS)
    `ACB_ASSERT(write_wait_bounded,
                port_valid[port]
                |-> ##[0:PORTS-1] (port_taken[port] || (port_fenced[port] && !port_valid[port])))
  end
  for (genvar port = 0; port < LINK_PORTS; port++) begin : g_check_link
    `ACB_ASSERT(link_beat_held,
                link_valid_i[port] && !link_ready_o[port]
                |=> (link_fenced_i[port] && !link_valid_i[port])
                    || (link_valid_i[port] && $stable(link_slot_i[port]) && $stable(link_word_i[port])))
  end
  for (genvar port = 0; port < DIE_PORTS; port++) begin : g_check_die
    `ACB_ASSERT(die_beat_held,
                die_valid_i[port] && !die_written_o[port] |=> die_valid_i[port] && $stable(
                    die_slot_i[port]
                ) && $stable(
                    die_word_i[port]
                ))
  end
  for (genvar reader = 0; reader < READERS; reader++) begin : g_check_reader
    `ACB_ASSERT(read_slot_in_range, read_valid_i[reader] |-> 32'(read_slot_i[reader]) < SLOTS)
  end
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_check_bank
    `ACB_ASSERT(one_write, $onehot0(write_grant[bank]))
    `ACB_ASSERT(one_read, $onehot0(read_grant[bank]))
  end
`endif

endmodule
