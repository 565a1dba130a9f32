module fakeram7_2048x39 (
  output [38:0] rd_out,
  input  [10:0] addr_in,
  input         we_in,
  input  [38:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

module fakeregfile_128x64 (
  output [63:0] rdata_out,
  input  [6:0]  raddr_in,
  input         ren_in,
  input         rclk,
  input  [6:0]  waddr_in,
  input         wen_in,
  input  [63:0] wdata_in,
  input  [63:0] wmask_in,
  input         wclk
);
endmodule
