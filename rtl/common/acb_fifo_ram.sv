module acb_fifo_ram #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 128,
    parameter type TAG_T = logic [7:0],
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    input  TAG_T               tag_i,
    output logic               full_o,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] data_o,
    output TAG_T               tag_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "acb_assert.svh"

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  TAG_T               tag_mem       [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [  PTR_W-1:0] read_ptr_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic [  WIDTH-1:0] ram_rdata;
  logic               bypass_q;
  logic [  WIDTH-1:0] bypass_data_q;

  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign tag_o   = tag_mem[read_ptr_q];

  // next head
  always_comb begin
    read_ptr_d = read_ptr_q;
    if (pop_i) begin
      read_ptr_d = (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
    end

    count_d = count_q;
    if (push_i && !pop_i) begin
      count_d = count_q + 1'b1;
    end else if (pop_i && !push_i) begin
      count_d = count_q - 1'b1;
    end
  end

  // payload and tags
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      tag_mem[write_ptr_q] <= tag_i;
    end
  end

  // The RAM is read every cycle at the next head so that its output is the head one cycle later.
  // A head written in that same cycle reads old data, so the write is caught in a bypass register.
  acb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(write_ptr_q),
      .wdata_i(data_i),
      .re_i   (count_d != '0),
      .raddr_i(read_ptr_d),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      bypass_data_q <= data_i;
    end
  end

  assign data_o = bypass_q ? bypass_data_q : ram_rdata;

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      bypass_q    <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      read_ptr_q <= read_ptr_d;
      count_q    <= count_d;
      bypass_q   <= push_i && (write_ptr_q == read_ptr_d);
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(no_push_when_full, push_i && full_o |-> pop_i)
  `ACB_ASSERT(no_pop_when_empty, pop_i |-> !empty_o)
`endif

endmodule
