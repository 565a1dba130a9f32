module acb_ram_sp #(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 39,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_ADDR_W = 11;

  // Read data is valid only in the cycle after a read.
  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_o <= mem[addr_i];
      end
    end

  end else begin : g_macros

    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [       PAD_W-1:0]            wdata_pad;
    logic [        ROWS-1:0][PAD_W-1:0] rdata_row;
    logic [MACRO_ADDR_W-1:0]            addr_low;
    logic [       ROW_W-1:0]            row_sel;
    logic [       ROW_W-1:0]            read_row_q;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    if (ROWS > 1) begin : g_rows
      assign addr_low = addr_i[MACRO_ADDR_W-1:0];
      assign row_sel  = ROW_W'(addr_i >> MACRO_ADDR_W);
    end else begin : g_one_row
      always_comb begin
        addr_low = '0;
        addr_low[ADDR_W-1:0] = addr_i;
      end
      assign row_sel = '0;
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        read_row_q <= row_sel;
      end
    end

    // rows padded to a power of two, so a row number past the last reads as zero
    localparam int unsigned ROW_SLOTS = 1 << ROW_W;

    logic [ROW_SLOTS-1:0][PAD_W-1:0] rdata_slot;

    always_comb begin
      rdata_slot           = '0;
      rdata_slot[ROWS-1:0] = rdata_row;
    end

    assign rdata_o = rdata_slot[read_row_q][WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && (row_sel == ROW_W'(row))),
            .we_in  (we_i),
            .addr_in(addr_low),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end

endmodule
