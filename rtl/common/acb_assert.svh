`ifndef ACB_ASSERT_SVH
`define ACB_ASSERT_SVH

`ifndef SYNTHESIS
`define ACB_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");
`define ACB_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define ACB_ASSERT(name, prop)
`define ACB_COVER(name, prop)
`endif

`endif
