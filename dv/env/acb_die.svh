typedef class acb_home_node;
typedef class acb_caching_domain;

class acb_die;
  int socket;
  acb_cfg cfg;
  acb_scoreboard sb;
  acb_route_model route;
  virtual acb_die_if vif;
  acb_die_port port;
  acb_home_node hn;
  acb_caching_domain cd;

  acb_slot slots[int];
  int next_id;
  int epoch;

  function new(int socket, virtual acb_die_if vif, acb_cfg cfg, acb_scoreboard sb, acb_route_model route);
    this.socket = socket;
    this.vif = vif;
    this.cfg = cfg;
    this.sb = sb;
    this.route = route;
    port = new(vif, cfg, sb, socket);
    port.die = this;
    hn = new(this);
    cd = new(this);
    next_id = 1;
  endfunction

  function int alloc_id(acb_slot slot);
    for (int n = 0; n < 4096; n++) begin
      int id;
      id = next_id;
      next_id = (next_id + 1) % 4096;
      if (!slots.exists(id)) begin
        slots[id] = slot;
        return id;
      end
    end
    $fatal(1, "s%0d: die ids exhausted", socket);
    return 0;
  endfunction

  function void free_id(int id);
    acb_msg_t m;
    acb_beat_t b;
    if (!slots.exists(id)) return;
    if (!slots[id].aborted) begin
      if (slots[id].msgs.try_get(m) != 0) sb.fail($sformatf("s%0d id %h: unexpected %s", socket, id, m.opcode.name()));
      if (slots[id].beats.try_get(b) != 0) sb.fail($sformatf("s%0d id %h: unexpected beat", socket, id));
    end
    slots.delete(id);
  endfunction

  function void send(int ch, acb_msg_t m);
    if (sb.traced(m.addr)) begin
      sb.trace(m.addr, $sformatf("s%0d die -> %s txn %h rtxn %h state %s data %0d", socket, m.opcode.name(), m.txn,
                                 m.rtxn, state_name(m.state), m.data_follows));
    end
    port.send(ch, m);
  endfunction

  function void send_beat(acb_beat_t b);
    port.send_beat(b);
  endfunction

  function void send_line(int txn, int agent, acb_line_t line, bit poison);
    send_beat(new_beat(txn, agent, 0, line[BEAT_W-1:0], poison));
    send_beat(new_beat(txn, agent, 1, line[2*BEAT_W-1:BEAT_W], poison));
  endfunction

  function acb_line_t coherent_line(longint la, int value);
    return {line_beat(la, value, 1), line_beat(la, value, 0)};
  endfunction

  // dispatch of everything the bridge sends to the die
  function void receive(int ch, acb_msg_t m);
    acb_opcode_e opcode;
    opcode = m.opcode;
    if (sb.traced(m.addr)) begin
      sb.trace(m.addr, $sformatf("s%0d die <- %s txn %h rtxn %h state %s data %0d", socket, opcode.name(), m.txn,
                                 m.rtxn, state_name(m.state), m.data_follows));
    end
    case (ch)
      CH_REQ: begin
        if (!is_request(opcode) || opcode == OP_CLEAN_UNIQUE || opcode == OP_FENCE) begin
          sb.fail($sformatf("s%0d: %s on the request channel to the HN", socket, opcode.name()));
        end else begin
          sb.ord.hn_request(socket, m);
          if (!port.hold_inbound(ch, m)) hn.receive_request(m);
        end
      end
      CH_SNP: begin
        if (!is_snoop(opcode)) sb.fail($sformatf("s%0d: %s on the snoop channel", socket, opcode.name()));
        else if (!port.hold_inbound(ch, m)) cd.receive_snoop(m);
      end
      default: begin
        if (port.hold_inbound(ch, m)) return;
        if (opcode == OP_CREDIT_GRANT && m.ordered) begin
          sb.ord.order_grant(socket, m);
          cd.receive_order_grant(m);
        end else if (opcode == OP_CREDIT_GRANT) begin
          sb.die_credit_grant(socket, m, port.cycle);
          cd.receive_credit_grant(m);
        end else if (opcode inside {OP_GRANT, OP_COMP, OP_WR_GO, OP_RETRY, OP_ACK, OP_SNP_RESP}) begin
          int owner;
          owner = opcode inside {OP_ACK, OP_SNP_RESP} ? OWNER_HN : OWNER_CD;
          if (!slots.exists(int'(m.txn)) || slots[int'(m.txn)].owner != owner) begin
            sb.fail($sformatf("s%0d: %s for id %h, which is not open", socket, opcode.name(), m.txn));
          end else begin
            if (opcode == OP_RETRY && !m.ordered) begin
              sb.die_retry(socket, m, port.cycle);
              cd.note_retry(m);
            end
            void'(slots[int'(m.txn)].msgs.try_put(m));
          end
        end else begin
          sb.fail($sformatf("s%0d: %h on the response channel", socket, m.opcode));
        end
      end
    endcase
  endfunction

  function void receive_beat(acb_beat_t b);
    int id;
    id = int'(b.tag.txn);
    if (!slots.exists(id)) begin
      sb.fail($sformatf("s%0d: beat for id %h, which is not open", socket, id));
      return;
    end
    void'(slots[id].beats.try_put(b));
  endfunction

  // collect the two beats of a line in either order
  task automatic get_line(acb_slot slot, int txn, int agent, bit check_byte_en, output acb_line_t line,
                          output bit poison, output logic [63:0] byte_en);
    bit have[2];
    acb_beat_t b;
    poison = 0;
    line = '0;
    byte_en = '0;
    have[0] = 0;
    have[1] = 0;
    for (int n = 0; n < 2; n++) begin
      slot.beats.get(b);
      if (slot.aborted) return;
      if (have[b.tag.beat]) sb.fail($sformatf("s%0d id %h: beat %0d twice", socket, txn, b.tag.beat));
      have[b.tag.beat] = 1;
      if (b.tag.agent != agent) sb.fail($sformatf("s%0d id %h: beat agent %0d, expected %0d", socket, txn,
                                                  b.tag.agent, agent));
      if (check_byte_en && b.tag.byte_en != '1) sb.fail($sformatf("s%0d id %h: partial byte enables", socket, txn));
      // a fenced home's missing beats arrive poisoned beside a clean one
      if (n == 1 && b.tag.poison != poison && !sb.error_allowed(socket, slot.la)) begin
        sb.fail($sformatf("s%0d id %h: poison differs between beats", socket, txn));
      end
      poison |= b.tag.poison;
      line[BEAT_W*b.tag.beat +: BEAT_W] = b.data;
      byte_en[32*b.tag.beat +: 32] = b.tag.byte_en;
    end
  endtask

  function bit decode_line(longint la, acb_line_t line, output int value);
    int value1;
    bit ok;
    ok = line_decode(la, 0, line[BEAT_W-1:0], value);
    ok &= line_decode(la, 1, line[2*BEAT_W-1:BEAT_W], value1);
    ok &= value == value1;
    return ok;
  endfunction

  function void on_reset();
    epoch++;
    foreach (slots[id]) slots[id].abort();
    slots.delete();
    sb.die_reset(socket);
    cd.on_reset();
    hn.on_reset();
  endfunction

  function bit idle();
    return slots.size() == 0 && port.idle() && hn.idle() && cd.idle();
  endfunction
endclass
