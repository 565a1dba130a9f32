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

  typedef logic [(1 << $bits(acb_state_e))-1:0] state_set_t;

  // states a home grants each read with its data
  function automatic state_set_t grant_states(acb_opcode_e opcode);
    state_set_t states;
    states = '0;
    case (opcode)
      OP_RD_SHARED: begin
        states[ST_S] = 1'b1;
        states[ST_E] = 1'b1;
        states[ST_O] = 1'b1;
        states[ST_M] = 1'b1;
      end
      OP_RD_UNIQUE, OP_CLEAN_UNIQUE: begin
        states[ST_E] = 1'b1;
        states[ST_M] = 1'b1;
      end
      OP_RD_DEVICE: states[ST_I] = 1'b1;
      default: states = '0;
    endcase
    return states;
  endfunction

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
