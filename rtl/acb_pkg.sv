package acb_pkg;

  // build ranges
  localparam int unsigned SOCKETS_MIN = 2;
  localparam int unsigned SOCKETS_MAX = 4;
  localparam int unsigned PEERS_MAX = SOCKETS_MAX - 1;
  localparam int unsigned DEPTH_MIN = 64;
  localparam int unsigned DEPTH_MAX = 384;
  localparam int unsigned DEPTH_STEP = 32;
  localparam int unsigned SF_ENTRIES_MIN = 1024;
  localparam int unsigned SF_ENTRIES_MAX = 262144;
  localparam int unsigned SF_WAYS_MIN = 4;
  localparam int unsigned SF_WAYS_MAX = 16;
  localparam int unsigned NUM_SLICES = 4;
  localparam int unsigned SLICE_W = $clog2(NUM_SLICES);
  localparam int unsigned SF_BANKS = 8;
  localparam int unsigned SF_BANKS_PER_SLICE = SF_BANKS / NUM_SLICES;

  // defaults
  localparam int unsigned DEF_NUM_SOCKETS = 4;
  localparam int unsigned DEF_HT_DEPTH = 384;
  localparam int unsigned DEF_RT_DEPTH = 384;
  localparam int unsigned DEF_SF_ENTRIES = 262144;
  localparam int unsigned DEF_SF_WAYS = 16;

  // widths
  localparam int unsigned PADDR_W = 46;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = PADDR_W - LINE_OFFSET_W;
  localparam int unsigned SOCKET_W = 2;
  localparam int unsigned PEER_W = 2;
  localparam int unsigned AGENT_W = 6;
  localparam int unsigned ORD_SRC_W = 6;
  localparam int unsigned ORD_SEQ_W = 8;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned BEATS_PER_LINE = 2;
  localparam int unsigned MSG_W = 128;

  // transaction ids: {unit, slice, index}, always in the receiver's own space
  localparam int unsigned TXN_INDEX_W = 9;
  localparam int unsigned TXN_W = 2 + SLICE_W + TXN_INDEX_W;

  typedef enum logic [1:0] {
    UNIT_HT  = 2'd0,
    UNIT_RT  = 2'd1,
    UNIT_SNP = 2'd2,
    UNIT_RTS = 2'd3
  } acb_unit_e;

  typedef struct packed {
    acb_unit_e              unit;
    logic [SLICE_W-1:0]     slice;
    logic [TXN_INDEX_W-1:0] index;
  } acb_txn_t;

  // opcodes, grouped by class
  typedef enum logic [5:0] {
    OP_NOP          = 6'h00,
    // requests
    OP_RD_SHARED    = 6'h01,
    OP_RD_UNIQUE    = 6'h02,
    OP_CLEAN_UNIQUE = 6'h03,
    OP_RD_DEVICE    = 6'h04,
    OP_WR_DEVICE    = 6'h05,
    OP_WB_DIRTY     = 6'h06,
    OP_WB_CLEAN     = 6'h07,
    OP_FENCE        = 6'h08,
    // snoops
    OP_SNP_SHARED   = 6'h10,
    OP_SNP_UNIQUE   = 6'h11,
    OP_SNP_INV      = 6'h12,
    // responses
    OP_GRANT        = 6'h20,
    OP_COMP         = 6'h21,
    OP_WR_GO        = 6'h22,
    OP_ACK          = 6'h23,
    OP_SNP_RESP     = 6'h24,
    OP_RETRY        = 6'h25,
    OP_CREDIT_GRANT = 6'h26
  } acb_opcode_e;

  typedef enum logic [1:0] {
    VC_REQ = 2'd0,
    VC_SNP = 2'd1,
    VC_RSP = 2'd2,
    VC_DAT = 2'd3
  } acb_vc_e;

  localparam int unsigned NUM_VCS = 4;

  typedef enum logic [2:0] {
    ST_I = 3'd0,
    ST_S = 3'd1,
    ST_E = 3'd2,
    ST_O = 3'd3,
    ST_M = 3'd4
  } acb_state_e;

  typedef enum logic [1:0] {
    RESP_OK  = 2'd0,
    RESP_ERR = 2'd1
  } acb_resp_e;

  // one message slot, the same on die and on the link
  localparam int unsigned MSG_USED_W = 6 + 2 + 3 + 5 + 2 * SOCKET_W + AGENT_W + 2 * TXN_W
                                       + ORD_SRC_W + ORD_SEQ_W + LINE_ADDR_W;
  localparam int unsigned MSG_RSVD_W = MSG_W - MSG_USED_W;

  typedef struct packed {
    acb_opcode_e             opcode;
    acb_resp_e               resp;
    acb_state_e              state;
    logic                    data_follows;
    logic                    dirty;
    logic                    device;
    logic                    ordered;
    logic                    granted;
    logic [SOCKET_W-1:0]     src_socket;
    logic [SOCKET_W-1:0]     dst_socket;
    logic [AGENT_W-1:0]      agent;
    logic [TXN_W-1:0]        txn;
    logic [TXN_W-1:0]        rtxn;
    logic [ORD_SRC_W-1:0]    ord_src;
    logic [ORD_SEQ_W-1:0]    ord_seq;
    logic [LINE_ADDR_W-1:0]  addr;
    logic [MSG_RSVD_W-1:0]   rsvd;
  } acb_msg_t;

  // one data beat with its tag
  typedef struct packed {
    logic [AGENT_W-1:0]    agent;
    logic [TXN_W-1:0]      txn;
    logic                  beat;
    logic                  poison;
    logic [BEAT_BYTES-1:0] byte_en;
  } acb_beat_tag_t;

  typedef struct packed {
    acb_beat_tag_t     tag;
    logic [BEAT_W-1:0] data;
  } acb_beat_t;

  // link flits
  localparam int unsigned HDR_SLOTS = 2;
  localparam int unsigned BODY_SLOTS = BEAT_W / MSG_W;
  localparam int unsigned FLIT_SLOTS = HDR_SLOTS + BODY_SLOTS;
  localparam int unsigned CREDIT_RET_W = 3;

  typedef enum logic {
    FLIT_MSG  = 1'b0,
    FLIT_DATA = 1'b1
  } acb_flit_kind_e;

  typedef struct packed {
    logic [CREDIT_RET_W-1:0] req;
    logic [CREDIT_RET_W-1:0] snp;
    logic [CREDIT_RET_W-1:0] rsp;
    logic [CREDIT_RET_W-1:0] dat;
  } acb_credit_ret_t;

  // a read's GRANT in the flit of its beat 0, standing for the message on the link
  typedef struct packed {
    logic             valid;
    acb_state_e       state;
    acb_resp_e        resp;
    logic [TXN_W-1:0] rtxn;
  } acb_grant_tag_t;

  typedef struct packed {
    acb_flit_kind_e              kind;
    acb_credit_ret_t             credit;
    logic [HDR_SLOTS-1:0]        hdr_valid;
    acb_msg_t [HDR_SLOTS-1:0]    hdr_msg;
    logic [BODY_SLOTS-1:0]       body_valid;
    acb_grant_tag_t              grant;
    acb_beat_tag_t               tag;
  } acb_flit_hdr_t;

  typedef struct packed {
    acb_flit_hdr_t     hdr;
    logic [BEAT_W-1:0] body;
  } acb_flit_t;

  // link credits each receiver advertises after reset
  localparam int unsigned LINK_CREDITS_REQ = 64;
  localparam int unsigned LINK_CREDITS_SNP = 64;
  localparam int unsigned LINK_CREDITS_RSP = 128;
  localparam int unsigned LINK_CREDITS_DAT = 128;
  localparam int unsigned LINK_CREDIT_W = 8;

  // on-die credits the bridge advertises per lane and channel
  localparam int unsigned ODP_CREDITS_REQ = 16;
  localparam int unsigned ODP_CREDITS_SNP = 16;
  localparam int unsigned ODP_CREDITS_RSP = 32;
  localparam int unsigned ODP_CREDITS_DAT = 32;
  localparam int unsigned ODP_CREDIT_W = 6;

  // response lanes carry up to two messages a cycle, slot 0 first, and return up to two credits
  localparam int unsigned DIE_RSP_SLOTS = 2;
  localparam int unsigned DIE_RSP_CREDIT_W = 2;

  // routing
  localparam int unsigned ROUTE_RANGES = 8;
  localparam int unsigned ROUTE_INTLV = 16;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_W = PADDR_W - PAGE_OFFSET_W;

  typedef struct packed {
    logic                valid;
    logic                device;
    logic [SOCKET_W-1:0] home;
    logic [PAGE_W-1:0]   base;
    logic [PAGE_W-1:0]   limit;
  } acb_route_range_t;

  typedef struct packed {
    logic [SOCKET_W-1:0] home;
    logic                device;
    logic                error;
  } acb_route_t;

  // snoop filter record
  typedef struct packed {
    logic [PEERS_MAX-1:0] present;
    logic                 owner_valid;
    logic [PEER_W-1:0]    owner;
    acb_state_e           bridge_state;
  } acb_sf_rec_t;

  typedef enum logic [1:0] {
    SF_OP_LOOKUP  = 2'd0,
    SF_OP_ALLOC   = 2'd1,
    SF_OP_UPDATE  = 2'd2,
    SF_OP_VB_FREE = 2'd3
  } acb_sf_op_e;

  localparam int unsigned SF_VB_DEPTH = 96;
  // victim-buffer records that evictions held for a fenced peer may take per slice
  localparam int unsigned SF_VB_HELD = SF_VB_DEPTH / 4;
  localparam int unsigned SF_ID_W = 10;

  // apb
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // quota classes
  localparam int unsigned QOS_CNT_W = 9;
  localparam int unsigned QOS_WEIGHT_W = 4;

  typedef struct packed {
    logic [QOS_CNT_W-1:0] floor;
    logic [QOS_CNT_W-1:0] cap;
  } acb_quota_t;

  // register events, error codes and timeout limits
  localparam int unsigned STAT_INC_W = $clog2(NUM_SLICES + 1);
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned TIMEOUT_TICK_W = 10;
  localparam int unsigned ERROR_CODES = 8;
  localparam int unsigned ROUTE_ERR_W = $clog2(PEERS_MAX + 2);

  // containment timers, indexes of the wait classes
  localparam int unsigned WAIT_CLASSES = 3;
  localparam int unsigned WAIT_COUNT_W = 4;
  localparam int unsigned WAIT_SNOOP = 0;
  localparam int unsigned WAIT_HN = 1;
  localparam int unsigned WAIT_HOME = 2;

  typedef struct packed {
    logic                  flit;
    logic                  data_flit;
    logic [STAT_INC_W-1:0] request;
    logic [STAT_INC_W-1:0] retry;
    logic [STAT_INC_W-1:0] snoop;
    logic [STAT_INC_W-1:0] eviction;
    logic [STAT_INC_W-1:0] back_invalidation;
    logic                  timeout;
    logic                  fence;
    logic                  poisoned;
  } acb_stat_t;

  typedef enum logic [3:0] {
    ERR_NONE      = 4'd0,
    ERR_ROUTE     = 4'd1,
    ERR_PROTOCOL  = 4'd2,
    ERR_REFUSED   = 4'd3,
    ERR_TIMEOUT   = 4'd4,
    ERR_LINK_DOWN = 4'd5,
    ERR_FENCE     = 4'd6,
    ERR_POISON    = 4'd7,
    ERR_SNP_STATE = 4'd8
  } acb_error_e;

  // helpers
  function automatic acb_vc_e vc_of(acb_opcode_e opcode);
    case (opcode)
      OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE, OP_RD_DEVICE, OP_WR_DEVICE, OP_WB_DIRTY,
      OP_WB_CLEAN, OP_FENCE: return VC_REQ;
      OP_SNP_SHARED, OP_SNP_UNIQUE, OP_SNP_INV: return VC_SNP;
      default: return VC_RSP;
    endcase
  endfunction

  // Neighbouring lines go to different slices, and the higher groups spread strided streams.
  function automatic logic [SLICE_W-1:0] slice_of(logic [LINE_ADDR_W-1:0] line_addr);
    return line_addr[1:0] ^ line_addr[12:11] ^ line_addr[23:22] ^ line_addr[34:33];
  endfunction

  function automatic acb_txn_t txn_unpack(logic [TXN_W-1:0] txn);
    return acb_txn_t'(txn);
  endfunction

  function automatic logic [PEER_W-1:0] peer_of(logic [SOCKET_W-1:0] own, logic [SOCKET_W-1:0] socket,
                                                 logic [2:0] num_sockets);
    logic [SOCKET_W:0] diff;
    diff = {1'b0, socket} - {1'b0, own} - 1'b1;
    if (diff[SOCKET_W]) begin
      diff = diff + num_sockets;
    end
    return diff[PEER_W-1:0];
  endfunction

  function automatic logic [SOCKET_W-1:0] socket_of(logic [SOCKET_W-1:0] own, logic [PEER_W-1:0] peer,
                                                     logic [2:0] num_sockets);
    logic [SOCKET_W+1:0] sum;
    sum = {2'b0, own} + {2'b0, peer} + 1'b1;
    if (sum >= {1'b0, num_sockets}) begin
      sum = sum - {1'b0, num_sockets};
    end
    return sum[SOCKET_W-1:0];
  endfunction

endpackage
