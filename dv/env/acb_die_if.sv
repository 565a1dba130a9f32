interface acb_die_if (
  input logic clk
);
  import acb_pkg::*;

  logic rst_n = 1'b1;
  logic rst_status;

  // die to bridge, request and snoop channels indexed by CH_REQ and CH_SNP
  logic     [1:0][PEERS_MAX-1:0]                       tx_valid;
  acb_msg_t [1:0][PEERS_MAX-1:0]                       tx_msg;
  logic     [1:0][PEERS_MAX-1:0]                       tx_credit;
  logic     [PEERS_MAX-1:0][DIE_RSP_SLOTS-1:0]         tx_rsp_valid;
  acb_msg_t [PEERS_MAX-1:0][DIE_RSP_SLOTS-1:0]         tx_rsp_msg;
  logic     [PEERS_MAX-1:0][DIE_RSP_CREDIT_W-1:0]      tx_rsp_credit;
  logic          [PEERS_MAX-1:0]                       tx_dat_valid;
  acb_beat_t     [PEERS_MAX-1:0]                       tx_dat_beat;
  logic          [PEERS_MAX-1:0]                       tx_dat_credit;

  // bridge to die
  logic     [1:0][PEERS_MAX-1:0]                       rx_valid;
  acb_msg_t [1:0][PEERS_MAX-1:0]                       rx_msg;
  logic     [1:0][PEERS_MAX-1:0]                       rx_credit;
  logic     [PEERS_MAX-1:0][DIE_RSP_SLOTS-1:0]         rx_rsp_valid;
  acb_msg_t [PEERS_MAX-1:0][DIE_RSP_SLOTS-1:0]         rx_rsp_msg;
  logic     [PEERS_MAX-1:0][DIE_RSP_CREDIT_W-1:0]      rx_rsp_credit;
  logic          [PEERS_MAX-1:0]                       rx_dat_valid;
  acb_beat_t     [PEERS_MAX-1:0]                       rx_dat_beat;
  logic          [PEERS_MAX-1:0]                       rx_dat_credit;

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
