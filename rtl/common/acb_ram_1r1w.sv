module acb_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;

  // A read of the address written in the same cycle returns the old word. Read data is valid
  // only in the cycle after a read.
  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end

  end else begin : g_macros

    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [       PAD_W-1:0]            wdata_pad;
    logic [        ROWS-1:0][PAD_W-1:0] rdata_row;
    logic [MACRO_ADDR_W-1:0]            waddr_low;
    logic [MACRO_ADDR_W-1:0]            raddr_low;
    logic [       ROW_W-1:0]            write_row;
    logic [       ROW_W-1:0]            read_row;
    logic [       ROW_W-1:0]            read_row_q;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    if (ROWS > 1) begin : g_rows
      assign waddr_low = waddr_i[MACRO_ADDR_W-1:0];
      assign raddr_low = raddr_i[MACRO_ADDR_W-1:0];
      assign write_row = ROW_W'(waddr_i >> MACRO_ADDR_W);
      assign read_row  = ROW_W'(raddr_i >> MACRO_ADDR_W);
    end else begin : g_one_row
      always_comb begin
        waddr_low = '0;
        raddr_low = '0;
        waddr_low[ADDR_W-1:0] = waddr_i;
        raddr_low[ADDR_W-1:0] = raddr_i;
      end
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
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
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (we_i && (write_row == ROW_W'(row))),
            .waddr_in (waddr_low),
            .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (re_i && (read_row == ROW_W'(row))),
            .raddr_in (raddr_low),
            .rdata_out(rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end

endmodule
