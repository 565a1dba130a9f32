localparam int CH_REQ = 0;
localparam int CH_SNP = 1;
localparam int CH_RSP = 2;
localparam int CH_DAT = 3;

localparam int HN_AGENT = 56;
localparam int SNOOP_AGENT = 1;

localparam int OWNER_CD = 0;
localparam int OWNER_HN = 1;

typedef logic [2*BEAT_W-1:0] acb_line_t;

function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
  if (hi <= lo) return lo;
  return lo + ($urandom % (hi - lo + 1));
endfunction

function automatic bit chance(int pct);
  if (pct <= 0) return 0;
  return ($urandom % 100) < pct;
endfunction

function automatic acb_msg_t new_msg(acb_opcode_e opcode, int txn, longint la, int agent);
  acb_msg_t m;
  m = '0;
  m.opcode = opcode;
  m.resp = RESP_OK;
  m.state = ST_I;
  m.txn = TXN_W'(txn);
  m.addr = LINE_ADDR_W'(la);
  m.agent = AGENT_W'(agent);
  return m;
endfunction

function automatic acb_beat_t new_beat(int txn, int agent, int beat, logic [BEAT_W-1:0] data, bit poison);
  acb_beat_t b;
  b = '0;
  b.tag.txn = TXN_W'(txn);
  b.tag.agent = AGENT_W'(agent);
  b.tag.beat = beat[0];
  b.tag.poison = poison;
  b.tag.byte_en = '1;
  b.data = data;
  return b;
endfunction

// coherent line contents carry the line address and its write count
function automatic logic [BEAT_W-1:0] line_beat(longint la, int value, int beat);
  logic [63:0] word0;
  logic [63:0] word1;
  logic [63:0] word3;
  logic [39:0] addr;
  addr = la[39:0];
  word0 = {value[31:0], addr[31:0]};
  word1 = {beat[7:0], 16'hACB0, addr};
  word3 = {addr, beat[7:0], value[15:0]};
  return {word3, ~word0, word1, word0};
endfunction

function automatic bit line_decode(longint la, int beat, logic [BEAT_W-1:0] data, output int value);
  value = int'(data[63:32]);
  return data == line_beat(la, value, beat);
endfunction

function automatic string describe_line(acb_line_t line);
  return $sformatf("beat 0 carries line %h value %0d, beat 1 line %h value %0d", line[31:0], line[63:32],
                   line[BEAT_W+31:BEAT_W], line[BEAT_W+63:BEAT_W+32]);
endfunction

// device lines start from a pattern the reference can recompute
function automatic acb_line_t device_init(longint la);
  acb_line_t line;
  logic [63:0] word;
  word = 64'h0DE5_1CE0_0000_0000 ^ 64'(la);
  for (int k = 0; k < 8; k++) begin
    line[64*k +: 64] = word ^ (64'h1111_1111_1111_1111 * 64'(k + 1));
  end
  return line;
endfunction

function automatic logic [BEAT_W-1:0] random_beat();
  logic [BEAT_W-1:0] data;
  for (int k = 0; k < BEAT_W / 32; k++) begin
    data[32*k +: 32] = $urandom;
  end
  return data;
endfunction

// message slots of a flit, the header's first
function automatic bit flit_slot_valid(acb_flit_t flit, int slot);
  return slot < HDR_SLOTS ? flit.hdr.hdr_valid[slot]
                          : flit.hdr.kind == FLIT_MSG && flit.hdr.body_valid[slot-HDR_SLOTS];
endfunction

function automatic acb_msg_t flit_slot_msg(acb_flit_t flit, int slot);
  return slot < HDR_SLOTS ? flit.hdr.hdr_msg[slot] : flit.body[MSG_W*(slot-HDR_SLOTS)+:MSG_W];
endfunction

function automatic acb_flit_t flit_with_msg(acb_flit_t flit, int slot, acb_msg_t msg);
  if (slot < HDR_SLOTS) begin
    flit.hdr.hdr_valid[slot] = 1'b1;
    flit.hdr.hdr_msg[slot] = msg;
  end else begin
    flit.hdr.body_valid[slot-HDR_SLOTS] = 1'b1;
    flit.body[MSG_W*(slot-HDR_SLOTS)+:MSG_W] = msg;
  end
  return flit;
endfunction

function automatic bit is_request(acb_opcode_e opcode);
  return opcode inside {OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE, OP_RD_DEVICE, OP_WR_DEVICE,
                        OP_WB_DIRTY, OP_WB_CLEAN, OP_FENCE};
endfunction

function automatic bit is_snoop(acb_opcode_e opcode);
  return opcode inside {OP_SNP_SHARED, OP_SNP_UNIQUE, OP_SNP_INV};
endfunction

function automatic string state_name(acb_state_e state);
  case (state)
    ST_I: return "I";
    ST_S: return "S";
    ST_E: return "E";
    ST_O: return "O";
    ST_M: return "M";
    default: return "?";
  endcase
endfunction

// snoop table: new state and whether dirty data is returned
function automatic acb_state_e snoop_next(acb_opcode_e opcode, acb_state_e state, output bit data);
  data = state inside {ST_M, ST_O};
  if (opcode == OP_SNP_SHARED) begin
    case (state)
      ST_M, ST_O: return ST_O;
      ST_E, ST_S: return ST_S;
      default: return ST_I;
    endcase
  end
  return ST_I;
endfunction

// a waiting point for one outstanding die id
class acb_slot;
  mailbox #(acb_msg_t) msgs;
  mailbox #(acb_beat_t) beats;
  int owner;
  longint la;
  bit aborted;

  function new(int owner, longint la);
    this.owner = owner;
    this.la = la;
    msgs = new();
    beats = new();
  endfunction

  function void abort();
    acb_msg_t m;
    acb_beat_t b;
    aborted = 1;
    m = '0;
    b = '0;
    void'(msgs.try_put(m));
    void'(beats.try_put(b));
    void'(beats.try_put(b));
  endfunction
endclass
