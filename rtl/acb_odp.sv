module acb_odp
  import acb_pkg::*;
#(
  parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
  parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
  parameter int unsigned REQ_SRC = 4,
  parameter int unsigned SNP_SRC = 2,
  parameter int unsigned RSP_SRC = 6,
  parameter int unsigned DAT_SRC = 6,
  localparam int unsigned NP = NUM_SOCKETS - 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [SOCKET_W-1:0]           socket_id_i,
  input  logic                          start_i,

  // die lanes, as at the top level
  input  logic [NP-1:0]                 die_req_valid_i,
  input  acb_msg_t [NP-1:0]             die_req_msg_i,
  output logic [NP-1:0]                 die_req_credit_o,
  input  logic [NP-1:0]                 die_snp_valid_i,
  input  acb_msg_t [NP-1:0]             die_snp_msg_i,
  output logic [NP-1:0]                 die_snp_credit_o,
  input  logic [NP-1:0]                 die_rsp_valid_i,
  input  acb_msg_t [NP-1:0]             die_rsp_msg_i,
  output logic [NP-1:0]                 die_rsp_credit_o,
  input  logic [NP-1:0]                 die_dat_valid_i,
  input  acb_beat_t [NP-1:0]            die_dat_beat_i,
  output logic [NP-1:0]                 die_dat_credit_o,
  output logic [NP-1:0]                 die_req_valid_o,
  output acb_msg_t [NP-1:0]             die_req_msg_o,
  input  logic [NP-1:0]                 die_req_credit_i,
  output logic [NP-1:0]                 die_snp_valid_o,
  output acb_msg_t [NP-1:0]             die_snp_msg_o,
  input  logic [NP-1:0]                 die_snp_credit_i,
  output logic [NP-1:0]                 die_rsp_valid_o,
  output acb_msg_t [NP-1:0]             die_rsp_msg_o,
  input  logic [NP-1:0]                 die_rsp_credit_i,
  output logic [NP-1:0]                 die_dat_valid_o,
  output acb_beat_t [NP-1:0]            die_dat_beat_o,
  input  logic [NP-1:0]                 die_dat_credit_i,

  // configuration
  input  acb_route_range_t [ROUTE_RANGES-1:0] route_range_i,
  input  logic [ROUTE_INTLV-1:0][SOCKET_W-1:0] route_intlv_i,
  input  logic [5:0]                    route_shift_i,
  input  acb_quota_t [NP-1:0]           rt_quota_i,

  // admitted local requests, to the requester tracker of their slice
  output logic [NUM_SLICES-1:0]         req_valid_o,
  output acb_msg_t [NUM_SLICES-1:0]     req_msg_o,
  output logic [NUM_SLICES-1:0][PEER_W-1:0] req_peer_o,
  input  logic [NUM_SLICES-1:0][NP-1:0][1:0] rt_free_count_i,

  // home-node snoops, to the snoop engine of their slice
  output logic [NUM_SLICES-1:0]         snp_valid_o,
  output acb_msg_t [NUM_SLICES-1:0]     snp_msg_o,
  input  logic [NUM_SLICES-1:0]         snp_ready_i,

  // responses and beats per lane, steered by txn slice
  output logic [NUM_SLICES-1:0][NP-1:0] rsp_valid_o,
  output acb_msg_t [NP-1:0]             rsp_msg_o,
  output logic [NUM_SLICES-1:0][NP-1:0] dat_valid_o,
  output acb_beat_t [NP-1:0]            dat_beat_o,

  // outbound sources, spread over the lanes
  input  logic [REQ_SRC-1:0]            out_req_valid_i,
  input  acb_msg_t [REQ_SRC-1:0]        out_req_msg_i,
  output logic [REQ_SRC-1:0]            out_req_ready_o,
  input  logic [SNP_SRC-1:0]            out_snp_valid_i,
  input  acb_msg_t [SNP_SRC-1:0]        out_snp_msg_i,
  output logic [SNP_SRC-1:0]            out_snp_ready_o,
  input  logic [RSP_SRC-1:0]            out_rsp_valid_i,
  input  acb_msg_t [RSP_SRC-1:0]        out_rsp_msg_i,
  output logic [RSP_SRC-1:0]            out_rsp_ready_o,
  input  logic [DAT_SRC-1:0]            out_dat_valid_i,
  input  acb_beat_t [DAT_SRC-1:0]       out_dat_beat_i,
  output logic [DAT_SRC-1:0]            out_dat_ready_o,

  // routing errors, retries and grants
  output logic                          route_err_o
);

endmodule
