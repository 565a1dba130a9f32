module acb_sf_bank #(
    parameter int unsigned SETS = 2048,
    parameter int unsigned WAYS = 16,
    parameter int unsigned ENTRY_W = 37,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = $clog2(WAYS),
    localparam int unsigned PLRU_W = WAYS - 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic             sweep_i,
    input logic [SET_W-1:0] sweep_set_i,

    // read of every way and the replacement bits, data one cycle later
    input  logic                           read_i,
    input  logic [ SET_W-1:0]              read_set_i,
    output logic [  WAYS-1:0][ENTRY_W-1:0] read_entry_o,
    output logic [PLRU_W-1:0]              read_plru_o,

    input logic [  SET_W-1:0] write_set_i,
    input logic               write_way_en_i,
    input logic [  WAY_W-1:0] write_way_i,
    input logic [ENTRY_W-1:0] write_entry_i,
    input logic               write_plru_en_i,
    input logic [ PLRU_W-1:0] write_plru_i,

    // write held back by a read, for forwarding
    output logic               pending_o,
    output logic [  SET_W-1:0] pending_set_o,
    output logic               pending_way_en_o,
    output logic [  WAY_W-1:0] pending_way_o,
    output logic [ENTRY_W-1:0] pending_entry_o,
    output logic               pending_plru_en_o,
    output logic [ PLRU_W-1:0] pending_plru_o
);

  `include "acb_assert.svh"

  logic               write;
  logic               hold;
  logic               pending_q;
  logic [  SET_W-1:0] pending_set_q;
  logic               pending_way_en_q;
  logic [  WAY_W-1:0] pending_way_q;
  logic [ENTRY_W-1:0] pending_entry_q;
  logic               pending_plru_en_q;
  logic [ PLRU_W-1:0] pending_plru_q;

  logic [  SET_W-1:0] ram_addr;
  logic [   WAYS-1:0] way_en;
  logic [   WAYS-1:0] way_we;
  logic [ENTRY_W-1:0] way_wdata;
  logic               plru_en;
  logic               plru_we;
  logic [ PLRU_W-1:0] plru_wdata;

  assign write = write_way_en_i || write_plru_en_i;

  // port priority: sweep, read, pending write, new write
  always_comb begin
    ram_addr = read_set_i;
    way_en = '0;
    way_we = '0;
    way_wdata = write_entry_i;
    plru_en = 1'b0;
    plru_we = 1'b0;
    plru_wdata = write_plru_i;

    if (sweep_i) begin
      ram_addr = sweep_set_i;
      way_en = '1;
      way_we = '1;
      way_wdata = '0;
      plru_en = 1'b1;
      plru_we = 1'b1;
      plru_wdata = '0;
    end else if (read_i) begin
      way_en  = '1;
      plru_en = 1'b1;
    end else if (pending_q) begin
      ram_addr = pending_set_q;
      way_en = WAYS'(pending_way_en_q) << pending_way_q;
      way_we = way_en;
      way_wdata = pending_entry_q;
      plru_en = pending_plru_en_q;
      plru_we = pending_plru_en_q;
      plru_wdata = pending_plru_q;
    end else if (write) begin
      ram_addr = write_set_i;
      way_en   = WAYS'(write_way_en_i) << write_way_i;
      way_we   = way_en;
      plru_en  = write_plru_en_i;
      plru_we  = write_plru_en_i;
    end
  end

  // a new write waits while the port is read or still draining the older one
  assign hold = write && (read_i || pending_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (hold) begin
      pending_q <= 1'b1;
    end else if (!read_i) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold) begin
      pending_set_q <= write_set_i;
      pending_way_en_q <= write_way_en_i;
      pending_way_q <= write_way_i;
      pending_entry_q <= write_entry_i;
      pending_plru_en_q <= write_plru_en_i;
      pending_plru_q <= write_plru_i;
    end
  end

  assign pending_o = pending_q;
  assign pending_set_o = pending_set_q;
  assign pending_way_en_o = pending_way_en_q;
  assign pending_way_o = pending_way_q;
  assign pending_entry_o = pending_entry_q;
  assign pending_plru_en_o = pending_plru_en_q;
  assign pending_plru_o = pending_plru_q;

  // rams
  for (genvar way = 0; way < WAYS; way++) begin : gen_way
    acb_ram_sp #(
        .DEPTH(SETS),
        .WIDTH(ENTRY_W)
    ) u_way (
        .clk_i  (clk_i),
        .en_i   (way_en[way]),
        .we_i   (way_we[way]),
        .addr_i (ram_addr),
        .wdata_i(way_wdata),
        .rdata_o(read_entry_o[way])
    );
  end

  acb_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(PLRU_W)
  ) u_plru (
      .clk_i  (clk_i),
      .en_i   (plru_en),
      .we_i   (plru_we),
      .addr_i (ram_addr),
      .wdata_i(plru_wdata),
      .rdata_o(read_plru_o)
  );

`ifndef SYNTHESIS
  `ACB_ASSERT(pending_no_overflow, !(write && read_i && pending_q))
  `ACB_ASSERT(read_not_in_sweep, !(sweep_i && (read_i || write)))
  // the sweep leaves every way of its set invalid and unpinned
  `ACB_ASSERT(sweep_writes_zero, sweep_i |-> (way_we == '1) && (way_wdata == '0))
`endif

endmodule
