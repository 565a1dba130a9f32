module acb_regs
  import acb_pkg::*;
#(
  parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
  parameter int unsigned HT_DEPTH = DEF_HT_DEPTH,
  parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
  parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
  parameter int unsigned SF_WAYS = DEF_SF_WAYS,
  localparam int unsigned NP = NUM_SOCKETS - 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [SOCKET_W-1:0]           socket_id_i,
  input  logic                          ready_i,

  input  logic                          psel_i,
  input  logic                          penable_i,
  input  logic                          pwrite_i,
  input  logic [APB_ADDR_W-1:0]         paddr_i,
  input  logic [APB_DATA_W-1:0]         pwdata_i,
  input  logic [APB_DATA_W/8-1:0]       pstrb_i,
  input  logic [2:0]                    pprot_i,
  output logic [APB_DATA_W-1:0]         prdata_o,
  output logic                          pready_o,
  output logic                          pslverr_o,

  output acb_route_range_t [ROUTE_RANGES-1:0] route_range_o,
  output logic [ROUTE_INTLV-1:0][SOCKET_W-1:0] route_intlv_o,
  output logic [5:0]                    route_shift_o,
  output acb_quota_t [NP-1:0]           ht_quota_o,
  output acb_quota_t [NP-1:0]           rt_quota_o,
  output logic [NP-1:0][QOS_WEIGHT_W-1:0] weight_o,
  output logic                          recovery_done_o,

  // event counters
  input  logic [NP-1:0]                 stat_flit_i,
  input  logic [NP-1:0]                 stat_data_flit_i,
  input  logic                          route_err_i,
  output logic                          irq_o
);

endmodule
