package acb_rt_pkg;

  import acb_pkg::*;

  typedef enum logic [2:0] {
    KIND_READ,
    KIND_DEVICE_READ,
    KIND_WRITE,
    KIND_CLEAN,
    KIND_ERROR
  } kind_e;

  typedef struct packed {
    acb_opcode_e            opcode;
    acb_state_e             state;
    logic                   dirty;
    logic                   device;
    logic [AGENT_W-1:0]     agent;
    logic [TXN_W-1:0]       cd_txn;
    logic [LINE_ADDR_W-1:0] addr;
    logic [PEER_W-1:0]      peer;
    logic                   ordered;
    logic [ORD_SRC_W-1:0]   ord_src;
    logic [ORD_SEQ_W-1:0]   ord_seq;
  } request_t;

  typedef struct packed {
    logic       comp;
    acb_resp_e  resp;
    acb_state_e state;
    logic       dirty;
    logic       data_follows;
  } answer_t;

  function automatic kind_e kind_of(acb_opcode_e opcode, logic ordered);
    if (ordered && (opcode != OP_WR_DEVICE)) begin
      return KIND_ERROR;
    end
    case (opcode)
      OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE: return KIND_READ;
      OP_RD_DEVICE: return KIND_DEVICE_READ;
      OP_WR_DEVICE, OP_WB_DIRTY: return KIND_WRITE;
      OP_WB_CLEAN: return KIND_CLEAN;
      default: return KIND_ERROR;
    endcase
  endfunction

endpackage
