module tb_sf;

  logic        clk;
  logic        small_done;
  logic        default_done;
  logic        four_done;
  int unsigned small_errors;
  int unsigned default_errors;
  int unsigned four_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_sf_bench #(
      .SF_ENTRIES(1024),
      .SF_WAYS   (4),
      .RANDOM_OPS(30000),
      .NAME      ("small")
  ) u_small (
      .clk_i   (clk),
      .done_o  (small_done),
      .errors_o(small_errors)
  );

  tb_sf_bench #(
      .SF_ENTRIES(262144),
      .SF_WAYS   (16),
      .RANDOM_OPS(30000),
      .NAME      ("default")
  ) u_default (
      .clk_i   (clk),
      .done_o  (default_done),
      .errors_o(default_errors)
  );

  tb_sf_bench #(
      .SF_ENTRIES(1024),
      .SF_WAYS   (4),
      .RANDOM_OPS(30000),
      .PORTS     (4),
      .NAME      ("four ports")
  ) u_four (
      .clk_i   (clk),
      .done_o  (four_done),
      .errors_o(four_errors)
  );

  initial begin
    wait (small_done && default_done && four_done);
    if (small_errors + default_errors + four_errors != 0) begin
      $fatal(1, "sf: %0d errors", small_errors + default_errors + four_errors);
    end
    $display("PASS sf");
    $finish;
  end

endmodule
