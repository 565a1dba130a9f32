interface acb_die_if (
  input logic clk
);
  import acb_pkg::*;

  logic rst_n = 1'b1;
  logic rst_status;

  // die to bridge, message channels indexed request, snoop, response
  logic     [2:0][PEERS_MAX-1:0] tx_valid;
  acb_msg_t [2:0][PEERS_MAX-1:0] tx_msg;
  logic     [2:0][PEERS_MAX-1:0] tx_credit;
  logic          [PEERS_MAX-1:0] tx_dat_valid;
  acb_beat_t     [PEERS_MAX-1:0] tx_dat_beat;
  logic          [PEERS_MAX-1:0] tx_dat_credit;

  // bridge to die
  logic     [2:0][PEERS_MAX-1:0] rx_valid;
  acb_msg_t [2:0][PEERS_MAX-1:0] rx_msg;
  logic     [2:0][PEERS_MAX-1:0] rx_credit;
  logic          [PEERS_MAX-1:0] rx_dat_valid;
  acb_beat_t     [PEERS_MAX-1:0] rx_dat_beat;
  logic          [PEERS_MAX-1:0] rx_dat_credit;

  // apb
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [APB_ADDR_W-1:0]   paddr;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0]              pprot;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;
endinterface
