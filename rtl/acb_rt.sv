module acb_rt
  import acb_pkg::*;
#(
  parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
  parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
  parameter logic SLICE = 1'b0,
  localparam int unsigned NP = NUM_SOCKETS - 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [SOCKET_W-1:0]           socket_id_i,

  // new local requests, already admitted by the on-die port's quota, at most one per cycle
  input  logic                          req_valid_i,
  input  acb_msg_t                      req_msg_i,
  input  logic [PEER_W-1:0]             req_peer_i,
  output logic [NP-1:0][1:0]            free_count_o,

  // remote snoops, per link
  input  logic [NP-1:0]                 link_snp_valid_i,
  input  acb_msg_t [NP-1:0]             link_snp_msg_i,
  output logic [NP-1:0]                 link_snp_ready_o,
  // link responses and beats addressed to UNIT_RT or UNIT_RTS of this slice
  input  logic [NP-1:0]                 link_rsp_valid_i,
  input  acb_msg_t [NP-1:0]             link_rsp_msg_i,
  input  logic [NP-1:0]                 link_dat_valid_i,
  input  acb_beat_t [NP-1:0]            link_dat_beat_i,
  // die responses and beats addressed to UNIT_RT or UNIT_RTS of this slice, per lane
  input  logic [NP-1:0]                 die_rsp_valid_i,
  input  acb_msg_t [NP-1:0]             die_rsp_msg_i,
  input  logic [NP-1:0]                 die_dat_valid_i,
  input  acb_beat_t [NP-1:0]            die_dat_beat_i,

  // to the links
  output logic [NP-1:0]                 link_req_valid_o,
  output acb_msg_t [NP-1:0]             link_req_msg_o,
  input  logic [NP-1:0]                 link_req_ready_i,
  output logic [NP-1:0]                 link_rsp_valid_o,
  output acb_msg_t [NP-1:0]             link_rsp_msg_o,
  input  logic [NP-1:0]                 link_rsp_ready_i,
  output logic [NP-1:0]                 link_dat_valid_o,
  output acb_beat_t [NP-1:0]            link_dat_beat_o,
  input  logic [NP-1:0]                 link_dat_ready_i,

  // to the die
  output logic                          die_snp_valid_o,
  output acb_msg_t                      die_snp_msg_o,
  input  logic                          die_snp_ready_i,
  output logic                          die_rsp_valid_o,
  output acb_msg_t                      die_rsp_msg_o,
  input  logic                          die_rsp_ready_i,
  output logic                          die_dat_valid_o,
  output acb_beat_t                     die_dat_beat_o,
  input  logic                          die_dat_ready_i
);

endmodule
