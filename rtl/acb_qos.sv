module acb_qos
  import acb_pkg::*;
#(
  parameter int unsigned CLASSES = 3,
  parameter int unsigned ENTRIES = 192,
  parameter int unsigned FREE_W = 2
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  input  acb_quota_t [CLASSES-1:0]      quota_i,

  // at most one allocation per cycle, in a class whose can_alloc_o was high
  input  logic                          alloc_valid_i,
  input  logic [$clog2(CLASSES)-1:0]    alloc_class_i,
  input  logic [CLASSES-1:0][FREE_W-1:0] free_count_i,

  // registered: the class may take one entry in the next cycle
  output logic [CLASSES-1:0]            can_alloc_o,
  output logic [CLASSES-1:0][QOS_CNT_W-1:0] used_o
);

endmodule
