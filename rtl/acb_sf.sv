module acb_sf
  import acb_pkg::*;
#(
  parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
  parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
  parameter int unsigned SF_WAYS = DEF_SF_WAYS,
  parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
  localparam int unsigned VB_W = $clog2(VB_DEPTH)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  output logic                          sweep_done_o,

  // one operation per cycle once ready
  input  logic                          req_valid_i,
  output logic                          req_ready_o,
  input  acb_sf_op_e                    req_op_i,
  input  logic [LINE_ADDR_W-1:0]        req_addr_i,
  input  acb_sf_rec_t                   req_rec_i,
  input  logic [SF_ID_W-1:0]            req_id_i,

  // in request order, fixed latency
  output logic                          rsp_valid_o,
  output logic [SF_ID_W-1:0]            rsp_id_o,
  output logic                          rsp_hit_o,
  output logic                          rsp_retry_o,
  output acb_sf_rec_t                   rsp_rec_o,

  // a record displaced by an allocation, now held in the victim buffer
  output logic                          evict_valid_o,
  output logic [LINE_ADDR_W-1:0]        evict_addr_o,
  output acb_sf_rec_t                   evict_rec_o,
  output logic [VB_W-1:0]               evict_vb_index_o,
  output logic [VB_DEPTH-1:0]           vb_busy_o
);

endmodule
