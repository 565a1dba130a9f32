module acb_fifo_ram #(
    parameter  int unsigned WIDTH   = 256,
    parameter  int unsigned DEPTH   = 128,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    output logic               full_o,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "acb_assert.svh"

  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  typedef logic [WIDTH-1:0] word_t;

  logic  [       PTR_W-1:0] write_ptr_q;
  logic  [       PTR_W-1:0] read_ptr_q;
  logic  [       PTR_W-1:0] read_ptr_d;
  logic  [     COUNT_W-1:0] count_q;
  logic  [     COUNT_W-1:0] count_d;
  logic  [     COUNT_W-1:0] total_q;
  logic  [     COUNT_W-1:0] total_d;
  logic                     move;
  word_t                    ram_rdata;
  word_t                    ram_head;
  logic                     bypass_q;
  word_t                    bypass_data_q;
  logic  [HEAD_COUNT_W-1:0] head_count;

  // count_q counts the words still in the RAM, total_q all of them
  assign full_o = (total_q == COUNT_W'(DEPTH));
  assign count_o = total_q;

  // The head is a small flop FIFO that the RAM refills from registered state only, so a pop
  // never reaches the RAM address. A word becomes visible two cycles after its push.
  assign move = (count_q != '0) && (head_count != HEAD_COUNT_W'(HEAD_DEPTH));

  always_comb begin
    read_ptr_d = read_ptr_q;
    if (move) begin
      read_ptr_d = (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
    end

    count_d = count_q;
    if (push_i && !move) begin
      count_d = count_q + 1'b1;
    end else if (move && !push_i) begin
      count_d = count_q - 1'b1;
    end

    total_d = total_q;
    if (push_i && !pop_i) begin
      total_d = total_q + 1'b1;
    end else if (pop_i && !push_i) begin
      total_d = total_q - 1'b1;
    end
  end

  // The RAM is read every cycle at the next RAM head. A head written in that same cycle reads
  // old data, so the write is caught in a bypass register.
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

  assign ram_head = bypass_q ? bypass_data_q : ram_rdata;

  // head
  // verilator lint_off PINCONNECTEMPTY
  acb_fifo #(
      .T    (word_t),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (move),
      .data_i (ram_head),
      .full_o (),
      .pop_i  (pop_i),
      .data_o (data_o),
      .empty_o(empty_o),
      .count_o(head_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      total_q     <= '0;
      bypass_q    <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      read_ptr_q <= read_ptr_d;
      count_q    <= count_d;
      total_q    <= total_d;
      bypass_q   <= push_i && (write_ptr_q == read_ptr_d);
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(no_push_when_full, push_i && full_o |-> pop_i)
  `ACB_ASSERT(no_pop_when_empty, pop_i |-> !empty_o)
  `ACB_ASSERT(total_matches, total_q == count_q + COUNT_W'(head_count))
`endif

endmodule
