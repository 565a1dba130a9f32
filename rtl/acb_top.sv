module acb_top
  import acb_pkg::*;
#(
  parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
  parameter int unsigned HT_DEPTH = DEF_HT_DEPTH,
  parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
  parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
  parameter int unsigned SF_WAYS = DEF_SF_WAYS,
  localparam int unsigned NP = NUM_SOCKETS - 1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic [SOCKET_W-1:0]       socket_id_i,

  // on-die lanes, die to bridge
  input  logic [NP-1:0]             die_req_valid_i,
  input  acb_msg_t [NP-1:0]         die_req_msg_i,
  output logic [NP-1:0]             die_req_credit_o,
  input  logic [NP-1:0]             die_snp_valid_i,
  input  acb_msg_t [NP-1:0]         die_snp_msg_i,
  output logic [NP-1:0]             die_snp_credit_o,
  input  logic [NP-1:0]             die_rsp_valid_i,
  input  acb_msg_t [NP-1:0]         die_rsp_msg_i,
  output logic [NP-1:0]             die_rsp_credit_o,
  input  logic [NP-1:0]             die_dat_valid_i,
  input  acb_beat_t [NP-1:0]        die_dat_beat_i,
  output logic [NP-1:0]             die_dat_credit_o,

  // on-die lanes, bridge to die
  output logic [NP-1:0]             die_req_valid_o,
  output acb_msg_t [NP-1:0]         die_req_msg_o,
  input  logic [NP-1:0]             die_req_credit_i,
  output logic [NP-1:0]             die_snp_valid_o,
  output acb_msg_t [NP-1:0]         die_snp_msg_o,
  input  logic [NP-1:0]             die_snp_credit_i,
  output logic [NP-1:0]             die_rsp_valid_o,
  output acb_msg_t [NP-1:0]         die_rsp_msg_o,
  input  logic [NP-1:0]             die_rsp_credit_i,
  output logic [NP-1:0]             die_dat_valid_o,
  output acb_beat_t [NP-1:0]        die_dat_beat_o,
  input  logic [NP-1:0]             die_dat_credit_i,

  // links
  output logic [NP-1:0]             link_tx_valid_o,
  output acb_flit_t [NP-1:0]        link_tx_flit_o,
  input  logic [NP-1:0]             link_tx_ready_i,
  input  logic [NP-1:0]             link_rx_valid_i,
  input  acb_flit_t [NP-1:0]        link_rx_flit_i,
  input  logic [NP-1:0]             link_up_i,

  // apb
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [APB_ADDR_W-1:0]     paddr_i,
  input  logic [APB_DATA_W-1:0]     pwdata_i,
  input  logic [APB_DATA_W/8-1:0]   pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic [APB_DATA_W-1:0]     prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,

  // status
  output logic                      irq_o,
  output logic                      rst_status_o
);

endmodule
