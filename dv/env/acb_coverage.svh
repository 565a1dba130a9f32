// places where a message or beat is taken, by receiver
localparam int AT_RT_FROM_DIE = 0;
localparam int AT_SNP_FROM_DIE = 1;
localparam int AT_HT_FROM_DIE = 2;
localparam int AT_RTS_FROM_DIE = 3;
localparam int AT_HT_FROM_LINK = 4;
localparam int AT_RTS_FROM_LINK = 5;
localparam int AT_RT_FROM_LINK = 6;
localparam int AT_SNP_FROM_LINK = 7;
localparam int AT_HN = 8;
localparam int AT_CD = 9;

// a beat is counted as the pseudo-opcode below
localparam int COV_BEAT = 6'h3F;

localparam int LIMIT_POOL = 0;
localparam int LIMIT_CAP = 1;
localparam int LIMIT_RECORDS = 2;
localparam int LIMIT_RECORDS_FULL = 3;

localparam int COV_RECORDS = 64;

class acb_retry_record;
  int agent;
  int limit;
endclass

class acb_coverage;
  acb_cfg cfg;
  acb_route_model route;
  virtual acb_die_if die_vif[];

  // requester-entry classes of each socket, judged from the port
  int rt_floor[SOCKETS_MAX][PEERS_MAX];
  int rt_cap[SOCKETS_MAX][PEERS_MAX];
  int open_class[SOCKETS_MAX][int];
  int open_txn[SOCKETS_MAX][int];
  acb_retry_record waiting[SOCKETS_MAX][int][$];
  logic [31:0] error_info[SOCKETS_MAX];

  int place;
  int opcode;

  covergroup message_cg with function sample(int point);
    cp_message: coverpoint point {
      bins rt_rd_shared = {AT_RT_FROM_DIE * 64 + OP_RD_SHARED};
      bins rt_rd_unique = {AT_RT_FROM_DIE * 64 + OP_RD_UNIQUE};
      bins rt_clean_unique = {AT_RT_FROM_DIE * 64 + OP_CLEAN_UNIQUE};
      bins rt_rd_device = {AT_RT_FROM_DIE * 64 + OP_RD_DEVICE};
      bins rt_wr_device = {AT_RT_FROM_DIE * 64 + OP_WR_DEVICE};
      bins rt_wb_dirty = {AT_RT_FROM_DIE * 64 + OP_WB_DIRTY};
      bins rt_wb_clean = {AT_RT_FROM_DIE * 64 + OP_WB_CLEAN};
      bins rt_fence = {AT_RT_FROM_DIE * 64 + OP_FENCE};
      bins rt_ack_from_cd = {AT_RT_FROM_DIE * 64 + OP_ACK};
      bins rt_beat_from_cd = {AT_RT_FROM_DIE * 64 + COV_BEAT};
      bins snp_snp_shared_from_hn = {AT_SNP_FROM_DIE * 64 + OP_SNP_SHARED};
      bins snp_snp_unique_from_hn = {AT_SNP_FROM_DIE * 64 + OP_SNP_UNIQUE};
      bins snp_snp_inv_from_hn = {AT_SNP_FROM_DIE * 64 + OP_SNP_INV};
      bins snp_wr_go_from_hn = {AT_SNP_FROM_DIE * 64 + OP_WR_GO};
      bins snp_comp_from_hn = {AT_SNP_FROM_DIE * 64 + OP_COMP};
      bins ht_grant_from_hn = {AT_HT_FROM_DIE * 64 + OP_GRANT};
      bins ht_comp_from_hn = {AT_HT_FROM_DIE * 64 + OP_COMP};
      bins ht_wr_go_from_hn = {AT_HT_FROM_DIE * 64 + OP_WR_GO};
      bins ht_beat_from_hn = {AT_HT_FROM_DIE * 64 + COV_BEAT};
      bins rts_snp_resp_from_cd = {AT_RTS_FROM_DIE * 64 + OP_SNP_RESP};
      bins rts_beat_from_cd = {AT_RTS_FROM_DIE * 64 + COV_BEAT};
      bins ht_rd_shared_from_link = {AT_HT_FROM_LINK * 64 + OP_RD_SHARED};
      bins ht_rd_unique_from_link = {AT_HT_FROM_LINK * 64 + OP_RD_UNIQUE};
      bins ht_clean_unique_from_link = {AT_HT_FROM_LINK * 64 + OP_CLEAN_UNIQUE};
      bins ht_rd_device_from_link = {AT_HT_FROM_LINK * 64 + OP_RD_DEVICE};
      bins ht_wr_device_from_link = {AT_HT_FROM_LINK * 64 + OP_WR_DEVICE};
      bins ht_wb_dirty_from_link = {AT_HT_FROM_LINK * 64 + OP_WB_DIRTY};
      bins ht_wb_clean_from_link = {AT_HT_FROM_LINK * 64 + OP_WB_CLEAN};
      bins ht_ack_from_link = {AT_HT_FROM_LINK * 64 + OP_ACK};
      bins ht_beat_from_link = {AT_HT_FROM_LINK * 64 + COV_BEAT};
      bins rts_snp_shared_from_link = {AT_RTS_FROM_LINK * 64 + OP_SNP_SHARED};
      bins rts_snp_unique_from_link = {AT_RTS_FROM_LINK * 64 + OP_SNP_UNIQUE};
      bins rts_snp_inv_from_link = {AT_RTS_FROM_LINK * 64 + OP_SNP_INV};
      bins rt_grant_from_link = {AT_RT_FROM_LINK * 64 + OP_GRANT};
      bins rt_comp_from_link = {AT_RT_FROM_LINK * 64 + OP_COMP};
      bins rt_wr_go_from_link = {AT_RT_FROM_LINK * 64 + OP_WR_GO};
      bins rt_beat_from_link = {AT_RT_FROM_LINK * 64 + COV_BEAT};
      bins snp_snp_resp_from_link = {AT_SNP_FROM_LINK * 64 + OP_SNP_RESP};
      bins snp_beat_from_link = {AT_SNP_FROM_LINK * 64 + COV_BEAT};
      bins hn_rd_shared = {AT_HN * 64 + OP_RD_SHARED};
      bins hn_rd_unique = {AT_HN * 64 + OP_RD_UNIQUE};
      bins hn_rd_device = {AT_HN * 64 + OP_RD_DEVICE};
      bins hn_wr_device = {AT_HN * 64 + OP_WR_DEVICE};
      bins hn_wb_dirty = {AT_HN * 64 + OP_WB_DIRTY};
      bins hn_wb_clean = {AT_HN * 64 + OP_WB_CLEAN};
      bins hn_ack = {AT_HN * 64 + OP_ACK};
      bins hn_snp_resp = {AT_HN * 64 + OP_SNP_RESP};
      bins hn_beat = {AT_HN * 64 + COV_BEAT};
      bins cd_snp_shared = {AT_CD * 64 + OP_SNP_SHARED};
      bins cd_snp_unique = {AT_CD * 64 + OP_SNP_UNIQUE};
      bins cd_snp_inv = {AT_CD * 64 + OP_SNP_INV};
      bins cd_grant = {AT_CD * 64 + OP_GRANT};
      bins cd_comp = {AT_CD * 64 + OP_COMP};
      bins cd_wr_go = {AT_CD * 64 + OP_WR_GO};
      bins cd_retry = {AT_CD * 64 + OP_RETRY};
      bins cd_credit_grant = {AT_CD * 64 + OP_CREDIT_GRANT};
      bins cd_beat = {AT_CD * 64 + COV_BEAT};
    }
  endgroup

  covergroup snoop_state_cg with function sample(acb_opcode_e snoop, acb_state_e state);
    cp_snoop: coverpoint snoop {
      bins snp_shared = {OP_SNP_SHARED};
      bins snp_unique = {OP_SNP_UNIQUE};
      bins snp_inv = {OP_SNP_INV};
    }
    cp_state: coverpoint state {
      bins i = {ST_I};
      bins s = {ST_S};
      bins e = {ST_E};
      bins o = {ST_O};
      bins m = {ST_M};
    }
    x_snoop_state: cross cp_snoop, cp_state;
  endgroup

  covergroup retry_limit_cg with function sample(bit grant, int limit);
    cp_answer: coverpoint grant {
      bins retry = {0};
      bins credit_grant = {1};
    }
    cp_limit: coverpoint limit {
      bins pool = {LIMIT_POOL};
      bins cap = {LIMIT_CAP};
      bins records = {LIMIT_RECORDS};
      bins records_full = {LIMIT_RECORDS_FULL};
    }
    x_answer_limit: cross cp_answer, cp_limit;
  endgroup

  covergroup fence_cg with function sample(int code);
    cp_cause: coverpoint code {
      bins protocol = {ERR_PROTOCOL};
      bins timeout = {ERR_TIMEOUT};
      bins link_down = {ERR_LINK_DOWN};
      bins software = {ERR_FENCE};
    }
  endgroup

  covergroup timeout_cg with function sample(int wait_class);
    cp_wait: coverpoint wait_class {
      bins snoop = {0};
      bins ack_or_write_data = {1};
      bins hn = {2};
      bins remote_home = {3};
    }
  endgroup

  covergroup protocol_error_cg with function sample(int kind);
    cp_kind: coverpoint kind {
      bins opcode = {0};
      bins class_on_link = {1};
      bins credit = {2};
      bins idle_entry = {3};
      bins idle_rt = {4};
      bins idle_ack = {5};
      bins idle_snp = {6};
      bins idle_beat = {7};
      bins grant_write = {8};
      bins wr_go_read = {9};
      bins beat_repeat = {10};
      bins grant_bare_write = {11};
      bins grant_bare_read = {12};
      bins beat1_repeat = {13};
      bins beat1_first = {14};
      bins comp_ok_read = {15};
      bins comp_beat1 = {16};
      bins grant_tag_err = {17};
      bins grant_tag_state = {18};
      bins grant_beat1 = {19};
      bins grant_missing = {20};
      bins credit_messages = {21};
      bins comp_state = {22};
      bins snp_state = {23};
    }
  endgroup

  covergroup reset_cg with function sample(int socket, bit alone);
    cp_socket: coverpoint socket {
      bins s0 = {0};
      bins s1 = {1};
      bins s2 = {2};
      bins s3 = {3};
    }
    cp_alone: coverpoint alone {
      bins alone = {1};
      bins system = {0};
    }
    x_socket_alone: cross cp_socket, cp_alone;
  endgroup

  covergroup die_in_cg with function sample(int lane, int slice);
    cp_lane: coverpoint lane {
      bins l0 = {0};
      bins l1 = {1};
      bins l2 = {2};
    }
    cp_slice: coverpoint slice {
      bins s0 = {0};
      bins s1 = {1};
      bins s2 = {2};
      bins s3 = {3};
    }
    x_lane_slice: cross cp_lane, cp_slice;
  endgroup

  covergroup die_out_cg with function sample(int lane, int slice);
    cp_lane: coverpoint lane {
      bins l0 = {0};
      bins l1 = {1};
      bins l2 = {2};
    }
    cp_slice: coverpoint slice {
      bins s0 = {0};
      bins s1 = {1};
      bins s2 = {2};
      bins s3 = {3};
    }
    x_lane_slice: cross cp_lane, cp_slice;
  endgroup

  covergroup link_in_cg with function sample(int port, int slice, int vc);
    cp_port: coverpoint port {
      bins p0 = {0};
      bins p1 = {1};
      bins p2 = {2};
    }
    cp_slice: coverpoint slice {
      bins s0 = {0};
      bins s1 = {1};
      bins s2 = {2};
      bins s3 = {3};
    }
    cp_vc: coverpoint vc {
      bins req = {VC_REQ};
      bins snp = {VC_SNP};
      bins rsp = {VC_RSP};
      bins dat = {VC_DAT};
    }
    x_port_slice: cross cp_port, cp_slice;
  endgroup

  function new(acb_cfg cfg, acb_route_model route);
    this.cfg = cfg;
    this.route = route;
    message_cg = new();
    snoop_state_cg = new();
    retry_limit_cg = new();
    fence_cg = new();
    timeout_cg = new();
    protocol_error_cg = new();
    reset_cg = new();
    die_in_cg = new();
    die_out_cg = new();
    link_in_cg = new();
    for (int s = 0; s < SOCKETS_MAX; s++) quota_reset(s);
  endfunction

  function void quota_reset(int s);
    int entries;
    int np;
    entries = cfg.rt_depth / NUM_SLICES;
    np = cfg.num_sockets - 1;
    for (int p = 0; p < PEERS_MAX; p++) begin
      rt_floor[s][p] = entries / (2 * np);
      rt_cap[s][p] = entries - (np - 1) * rt_floor[s][p];
    end
    open_class[s].delete();
    open_txn[s].delete();
    waiting[s].delete();
    error_info[s] = '0;
  endfunction

  function int unit_of(logic [TXN_W-1:0] txn);
    return int'(txn_unpack(txn).unit);
  endfunction

  function int slice_of_txn(logic [TXN_W-1:0] txn);
    return int'(txn_unpack(txn).slice);
  endfunction

  function int class_of(int socket, acb_msg_t m, output int peer);
    int home;
    home = route.home(longint'(m.addr));
    if (home < 0 || home == socket) begin
      peer = -1;
      return -1;
    end
    peer = (home - socket - 1 + cfg.num_sockets) % cfg.num_sockets;
    return home * NUM_SLICES + int'(slice_of(m.addr));
  endfunction

  // die to bridge
  function void die_message(int socket, int ch, int lane, acb_msg_t m);
    case (ch)
      CH_REQ: begin
        message_cg.sample(AT_RT_FROM_DIE * 64 + int'(m.opcode));
        die_in_cg.sample(lane, int'(slice_of(m.addr)));
        request_sent(socket, m);
      end
      CH_SNP: begin
        message_cg.sample(AT_SNP_FROM_DIE * 64 + int'(m.opcode));
        die_in_cg.sample(lane, int'(slice_of(m.addr)));
      end
      default: begin
        case (unit_of(m.txn))
          UNIT_HT: message_cg.sample(AT_HT_FROM_DIE * 64 + int'(m.opcode));
          UNIT_RT: message_cg.sample(AT_RT_FROM_DIE * 64 + int'(m.opcode));
          UNIT_SNP: message_cg.sample(AT_SNP_FROM_DIE * 64 + int'(m.opcode));
          default: message_cg.sample(AT_RTS_FROM_DIE * 64 + int'(m.opcode));
        endcase
        die_in_cg.sample(lane, slice_of_txn(m.txn));
      end
    endcase
  endfunction

  function void die_beat(int socket, int lane, acb_beat_t b);
    case (unit_of(b.tag.txn))
      UNIT_HT: message_cg.sample(AT_HT_FROM_DIE * 64 + COV_BEAT);
      UNIT_RT: message_cg.sample(AT_RT_FROM_DIE * 64 + COV_BEAT);
      UNIT_SNP: message_cg.sample(AT_SNP_FROM_DIE * 64 + COV_BEAT);
      default: message_cg.sample(AT_RTS_FROM_DIE * 64 + COV_BEAT);
    endcase
  endfunction

  // bridge to die
  function void bridge_message(int socket, int ch, int lane, acb_msg_t m, bit to_hn);
    case (ch)
      CH_REQ: message_cg.sample(AT_HN * 64 + int'(m.opcode));
      CH_SNP: message_cg.sample(AT_CD * 64 + int'(m.opcode));
      CH_DAT: message_cg.sample((to_hn ? AT_HN : AT_CD) * 64 + COV_BEAT);
      default: begin
        message_cg.sample((m.opcode inside {OP_ACK, OP_SNP_RESP} ? AT_HN : AT_CD) * 64 + int'(m.opcode));
        response_received(socket, m);
      end
    endcase
    if (ch inside {CH_REQ, CH_SNP}) die_out_cg.sample(lane, int'(slice_of(m.addr)));
  endfunction

  // a snoop as the caching domain takes it, with the line's state there
  function void cd_snoop(acb_msg_t m, acb_state_e state);
    snoop_state_cg.sample(m.opcode, state);
  endfunction

  // bridge to bridge, taken by the receiver
  function void link_message(int src, int dst, acb_msg_t m);
    int port;
    port = (src - dst - 1 + cfg.num_sockets) % cfg.num_sockets;
    case (vc_of(m.opcode))
      VC_REQ: begin
        message_cg.sample(AT_HT_FROM_LINK * 64 + int'(m.opcode));
        link_in_cg.sample(port, int'(slice_of(m.addr)), VC_REQ);
      end
      VC_SNP: begin
        message_cg.sample(AT_RTS_FROM_LINK * 64 + int'(m.opcode));
        link_in_cg.sample(port, int'(slice_of(m.addr)), VC_SNP);
      end
      default: begin
        case (unit_of(m.txn))
          UNIT_HT: message_cg.sample(AT_HT_FROM_LINK * 64 + int'(m.opcode));
          UNIT_RT: message_cg.sample(AT_RT_FROM_LINK * 64 + int'(m.opcode));
          UNIT_SNP: message_cg.sample(AT_SNP_FROM_LINK * 64 + int'(m.opcode));
          default: message_cg.sample(AT_RTS_FROM_LINK * 64 + int'(m.opcode));
        endcase
        link_in_cg.sample(port, slice_of_txn(m.txn), VC_RSP);
      end
    endcase
  endfunction

  function void link_beat(int src, int dst, acb_beat_tag_t tag);
    int port;
    port = (src - dst - 1 + cfg.num_sockets) % cfg.num_sockets;
    case (unit_of(tag.txn))
      UNIT_HT: message_cg.sample(AT_HT_FROM_LINK * 64 + COV_BEAT);
      UNIT_RT: message_cg.sample(AT_RT_FROM_LINK * 64 + COV_BEAT);
      UNIT_SNP: message_cg.sample(AT_SNP_FROM_LINK * 64 + COV_BEAT);
      default: message_cg.sample(AT_RTS_FROM_LINK * 64 + COV_BEAT);
    endcase
    link_in_cg.sample(port, slice_of_txn(tag.txn), VC_DAT);
  endfunction

  // A request holds its class from the cycle it leaves the die until its first answer shows
  // that it was retried, or until its GRANT or COMP. This counts requests still in flight to
  // the admission check, so a limit is judged at most a few requests early.
  function void request_sent(int socket, acb_msg_t m);
    int key;
    int peer;
    if (m.opcode == OP_FENCE || m.ordered) return;
    key = class_of(socket, m, peer);
    if (key < 0) return;
    open_txn[socket][int'(m.txn)] = key;
    if (open_class[socket].exists(key)) open_class[socket][key]++;
    else open_class[socket][key] = 1;
  endfunction

  function void response_received(int socket, acb_msg_t m);
    int key;
    int txn;
    int peer;
    txn = int'(m.txn);
    if (m.opcode == OP_CREDIT_GRANT && !m.ordered) begin
      key = int'(m.dst_socket) * NUM_SLICES + slice_of_txn(m.txn);
      if (!waiting[socket].exists(key)) return;
      for (int i = 0; i < waiting[socket][key].size(); i++) begin
        if (waiting[socket][key][i].agent == int'(m.agent)) begin
          retry_limit_cg.sample(1, waiting[socket][key][i].limit);
          waiting[socket][key].delete(i);
          break;
        end
      end
      return;
    end
    if (!open_txn[socket].exists(txn) || !(m.opcode inside {OP_RETRY, OP_GRANT, OP_COMP})) return;
    key = open_txn[socket][txn];
    open_txn[socket].delete(txn);
    open_class[socket][key]--;
    if (m.opcode == OP_RETRY && !m.ordered) begin
      acb_retry_record r;
      r = new();
      r.agent = int'(m.agent);
      peer = (key / NUM_SLICES - socket - 1 + cfg.num_sockets) % cfg.num_sockets;
      if (!waiting[socket].exists(key)) waiting[socket][key] = {};
      if (waiting[socket][key].size() >= COV_RECORDS) r.limit = LIMIT_RECORDS_FULL;
      else if (waiting[socket][key].size() != 0) r.limit = LIMIT_RECORDS;
      else if (open_class[socket][key] >= rt_cap[socket][peer]) r.limit = LIMIT_CAP;
      else if (open_class[socket][key] >= rt_floor[socket][peer]) r.limit = LIMIT_POOL;
      else r.limit = -1;
      retry_limit_cg.sample(0, r.limit);
      waiting[socket][key].push_back(r);
    end
  endfunction

  // register accesses seen at the APB master
  function void apb_access(int socket, bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                           logic [31:0] rdata, bit err);
    int code;
    int peer;
    if (err) return;
    if (write) begin
      if (addr >= 'h200 && addr < 'h200 + 8 * PEERS_MAX && addr[2:0] == 3'h4) begin
        rt_floor[socket][(addr - 'h200) / 8] = int'(wdata[8:0]);
        rt_cap[socket][(addr - 'h200) / 8] = int'(wdata[24:16]);
      end
      return;
    end
    if (addr == 'h040) begin
      error_info[socket] = rdata;
      code = int'(rdata[3:0]);
      peer = int'(rdata[9:8]);
      if (rdata[31] && code inside {ERR_PROTOCOL, ERR_LINK_DOWN, ERR_FENCE}) fence_cg.sample(code);
      if (rdata[31] && code == ERR_TIMEOUT && peer != 3) fence_cg.sample(code);
      if (rdata[31] && code == ERR_TIMEOUT && peer == 3) timeout_cg.sample(2);
    end
    if (addr == 'h04C && error_info[socket][31] && error_info[socket][3:0] == ERR_TIMEOUT &&
        error_info[socket][9:8] != 2'd3) begin
      case (unit_of(rdata[TXN_W-1:0]))
        UNIT_RT: timeout_cg.sample(3);
        UNIT_HT: timeout_cg.sample(1);
        default: timeout_cg.sample(0);
      endcase
    end
  endfunction

  function void protocol_error(string kind);
    case (kind)
      "opcode": protocol_error_cg.sample(0);
      "class": protocol_error_cg.sample(1);
      "credit": protocol_error_cg.sample(2);
      "idle": protocol_error_cg.sample(3);
      "idle_rt": protocol_error_cg.sample(4);
      "idle_ack": protocol_error_cg.sample(5);
      "idle_snp": protocol_error_cg.sample(6);
      "idle_beat": protocol_error_cg.sample(7);
      "grant_write": protocol_error_cg.sample(8);
      "wr_go_read": protocol_error_cg.sample(9);
      "beat_repeat": protocol_error_cg.sample(10);
      "grant_bare_write": protocol_error_cg.sample(11);
      "grant_bare_read": protocol_error_cg.sample(12);
      "beat1_repeat": protocol_error_cg.sample(13);
      "beat1_first": protocol_error_cg.sample(14);
      "comp_ok_read": protocol_error_cg.sample(15);
      "comp_beat1": protocol_error_cg.sample(16);
      "grant_tag_err": protocol_error_cg.sample(17);
      "grant_tag_state": protocol_error_cg.sample(18);
      "grant_beat1": protocol_error_cg.sample(19);
      "grant_missing": protocol_error_cg.sample(20);
      "credit_messages": protocol_error_cg.sample(21);
      "comp_state": protocol_error_cg.sample(22);
      "snp_state": protocol_error_cg.sample(23);
      default: $error("coverage: no bin for protocol-error kind %s", kind);
    endcase
  endfunction

  // a bridge entering reset with die transactions open
  function void bridge_reset(int socket, bit busy);
    bit alone;
    alone = 1;
    foreach (die_vif[s]) if (s != socket && die_vif[s].rst_n !== 1'b1) alone = 0;
    if (busy) reset_cg.sample(socket, alone);
    quota_reset(socket);
  endfunction
endclass
