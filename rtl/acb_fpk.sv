module acb_fpk
  import acb_pkg::*;
#(
  parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
  parameter int unsigned REQ_SRC = 2,
  parameter int unsigned SNP_SRC = 2,
  parameter int unsigned RSP_SRC = 4,
  parameter int unsigned DAT_SRC = 4
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          link_up_i,

  output logic                          tx_valid_o,
  output acb_flit_t                     tx_flit_o,
  input  logic                          tx_ready_i,

  input  acb_credit_ret_t               peer_credit_i,
  input  acb_credit_ret_t               owe_i,
  output acb_credit_ret_t               owe_taken_o,

  input  logic [REQ_SRC-1:0]            req_valid_i,
  input  acb_msg_t [REQ_SRC-1:0]        req_msg_i,
  output logic [REQ_SRC-1:0]            req_ready_o,
  input  logic [SNP_SRC-1:0]            snp_valid_i,
  input  acb_msg_t [SNP_SRC-1:0]        snp_msg_i,
  output logic [SNP_SRC-1:0]            snp_ready_o,
  input  logic [RSP_SRC-1:0]            rsp_valid_i,
  input  acb_msg_t [RSP_SRC-1:0]        rsp_msg_i,
  output logic [RSP_SRC-1:0]            rsp_ready_o,
  input  logic [DAT_SRC-1:0]            dat_valid_i,
  input  acb_beat_t [DAT_SRC-1:0]       dat_beat_i,
  output logic [DAT_SRC-1:0]            dat_ready_o,

  // counters for the data-slot figure
  output logic                          stat_flit_o,
  output logic                          stat_data_flit_o
);

endmodule
