module acb_seq
  import acb_pkg::*;
#(
  parameter int unsigned ENTRIES = 192,
  parameter int unsigned LOOKUPS = 1,
  localparam int unsigned ID_W = $clog2(ENTRIES)
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // new transactions ask for their lines, one per port per cycle
  input  logic [LOOKUPS-1:0]               lookup_valid_i,
  input  logic [LOOKUPS-1:0][ID_W-1:0]     lookup_id_i,
  input  logic [LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_addr_i,

  // lookup results, a fixed number of cycles later, in lookup order per port
  output logic [LOOKUPS-1:0]               result_valid_o,
  output logic [LOOKUPS-1:0][ID_W-1:0]     result_id_o,
  output logic [LOOKUPS-1:0]               result_owner_o,

  // the owner gives the line up
  input  logic                             release_valid_i,
  input  logic [ID_W-1:0]                  release_id_i,

  // the oldest parked transaction on a released line now owns it
  output logic                             wake_valid_o,
  output logic [ID_W-1:0]                  wake_id_o
);

endmodule
