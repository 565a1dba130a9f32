package acb_ht_pkg;

  import acb_pkg::*;

  typedef enum logic [4:0] {
    HT_IDLE,
    HT_LOOKUP,
    HT_PARKED,
    HT_WRGO,
    HT_DATA_WAIT,
    HT_HN_REQ,
    HT_HN_WAIT,
    HT_HN_DATA,
    HT_HN_COMP,
    HT_SF_REQ,
    HT_SF_WAIT,
    HT_SNOOP,
    HT_GATHER,
    HT_REPLY,
    HT_ACK_WAIT,
    HT_WB_HOLD,
    HT_WB_READ,
    HT_WB_READ_WAIT,
    HT_REC_REQ,
    HT_REC_WAIT,
    HT_RELEASE,
    HT_HOLD
  } ht_state_e;

  function automatic logic is_cacheable_read(acb_opcode_e opcode);
    return (opcode == OP_RD_SHARED) || (opcode == OP_RD_UNIQUE) || (opcode == OP_CLEAN_UNIQUE);
  endfunction

  function automatic ht_state_e first_step(acb_opcode_e opcode);
    case (opcode)
      OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE, OP_RD_DEVICE: return HT_HN_REQ;
      OP_WR_DEVICE, OP_WB_DIRTY: return HT_WRGO;
      OP_WB_CLEAN: return HT_SF_REQ;
      default: return HT_REPLY;
    endcase
  endfunction

endpackage
