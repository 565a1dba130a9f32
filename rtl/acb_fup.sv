module acb_fup
  import acb_pkg::*;
#(
  parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          start_i,
  input  logic                          link_up_i,

  input  logic                          rx_valid_i,
  input  acb_flit_t                     rx_flit_i,

  // credits the peer returned for our own sends, to the packer of this link
  output acb_credit_ret_t               peer_credit_o,
  // credits this receiver owes the peer, carried by the packer of this link
  output acb_credit_ret_t               owe_o,
  input  acb_credit_ret_t               owe_taken_i,

  // steered to the slices
  output logic [NUM_SLICES-1:0]         req_valid_o,
  output acb_msg_t                      req_msg_o,
  input  logic [NUM_SLICES-1:0]         req_ready_i,
  output logic [NUM_SLICES-1:0]         snp_valid_o,
  output acb_msg_t                      snp_msg_o,
  input  logic [NUM_SLICES-1:0]         snp_ready_i,
  output logic [NUM_SLICES-1:0]         rsp_valid_o,
  output acb_msg_t                      rsp_msg_o,
  output logic [NUM_SLICES-1:0]         dat_valid_o,
  output acb_beat_t                     dat_beat_o,

  // unknown opcode, credit overflow or a message of the wrong class
  output logic                          proto_err_o
);

endmodule
