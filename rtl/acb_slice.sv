module acb_slice
  import acb_pkg::*;
#(
  parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
  parameter int unsigned HT_DEPTH = DEF_HT_DEPTH,
  parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
  parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
  parameter int unsigned SF_WAYS = DEF_SF_WAYS,
  parameter logic SLICE = 1'b0,
  localparam int unsigned NP = NUM_SOCKETS - 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [SOCKET_W-1:0]           socket_id_i,
  output logic                          sweep_done_o,

  // configuration
  input  acb_quota_t [NP-1:0]           ht_quota_i,
  input  logic                          recovery_done_i,

  // from the unpackers, per link
  input  logic [NP-1:0]                 link_req_valid_i,
  input  acb_msg_t [NP-1:0]             link_req_msg_i,
  output logic [NP-1:0]                 link_req_ready_o,
  input  logic [NP-1:0]                 link_snp_valid_i,
  input  acb_msg_t [NP-1:0]             link_snp_msg_i,
  output logic [NP-1:0]                 link_snp_ready_o,
  input  logic [NP-1:0]                 link_rsp_valid_i,
  input  acb_msg_t [NP-1:0]             link_rsp_msg_i,
  input  logic [NP-1:0]                 link_dat_valid_i,
  input  acb_beat_t [NP-1:0]            link_dat_beat_i,

  // to the packers, per link: req from rt, snp from snp, rsp and dat from ht (0) and rt (1)
  output logic [NP-1:0]                 link_req_valid_o,
  output acb_msg_t [NP-1:0]             link_req_msg_o,
  input  logic [NP-1:0]                 link_req_ready_i,
  output logic [NP-1:0]                 link_snp_valid_o,
  output acb_msg_t [NP-1:0]             link_snp_msg_o,
  input  logic [NP-1:0]                 link_snp_ready_i,
  output logic [NP-1:0][1:0]            link_rsp_valid_o,
  output acb_msg_t [NP-1:0][1:0]        link_rsp_msg_o,
  input  logic [NP-1:0][1:0]            link_rsp_ready_i,
  output logic [NP-1:0][1:0]            link_dat_valid_o,
  output acb_beat_t [NP-1:0][1:0]       link_dat_beat_o,
  input  logic [NP-1:0][1:0]            link_dat_ready_i,

  // from the on-die port
  input  logic                          die_req_valid_i,
  input  acb_msg_t                      die_req_msg_i,
  input  logic [PEER_W-1:0]             die_req_peer_i,
  output logic [NP-1:0][1:0]            rt_free_count_o,
  input  logic                          die_snp_valid_i,
  input  acb_msg_t                      die_snp_msg_i,
  output logic                          die_snp_ready_o,
  input  logic [NP-1:0]                 die_rsp_valid_i,
  input  acb_msg_t [NP-1:0]             die_rsp_msg_i,
  input  logic [NP-1:0]                 die_dat_valid_i,
  input  acb_beat_t [NP-1:0]            die_dat_beat_i,

  // to the on-die port: req from ht (0) and snp (1); snp from rt; rsp and dat from rt (0), ht (1), snp (2)
  output logic [1:0]                    die_req_valid_o,
  output acb_msg_t [1:0]                die_req_msg_o,
  input  logic [1:0]                    die_req_ready_i,
  output logic                          die_snp_valid_o,
  output acb_msg_t                      die_snp_msg_o,
  input  logic                          die_snp_ready_i,
  output logic [2:0]                    die_rsp_valid_o,
  output acb_msg_t [2:0]                die_rsp_msg_o,
  input  logic [2:0]                    die_rsp_ready_i,
  output logic [2:0]                    die_dat_valid_o,
  output acb_beat_t [2:0]               die_dat_beat_o,
  input  logic [2:0]                    die_dat_ready_i
);

endmodule
