interface acb_link_if (
  input logic clk
);
  import acb_pkg::*;

  logic      tx_valid;
  acb_flit_t tx_flit;
  logic      tx_ready;
  logic      rx_valid;
  acb_flit_t rx_flit;
  logic      up;
endinterface
