class acb_hn_job;
  bit from_bridge;
  acb_msg_t msg;
  acb_opcode_e opcode;
  longint la;
  bit write;
  mailbox #(int) done;
endclass

class acb_hn_line;
  acb_hn_job jobs[$];
  bit busy;
endclass

class acb_home_node;
  acb_die die;
  acb_cfg cfg;
  acb_scoreboard sb;
  int socket;

  int mem_value[longint];
  bit mem_poison[longint];
  acb_line_t dev_mem[longint];
  acb_state_e bridge_state[longint];
  acb_hn_line lines[longint];
  int epoch;

  function new(acb_die die);
    this.die = die;
    cfg = die.cfg;
    sb = die.sb;
    socket = die.socket;
  endfunction

  function acb_state_e dir(longint la);
    if (bridge_state.exists(la)) return bridge_state[la];
    return ST_I;
  endfunction

  function void set_dir(longint la, acb_state_e state);
    if (sb.traced(la)) sb.trace(la, $sformatf("s%0d HN bridge state -> %s", socket, state_name(state)));
    if (state == ST_I) bridge_state.delete(la);
    else bridge_state[la] = state;
  endfunction

  function int memory(longint la);
    if (mem_value.exists(la)) return mem_value[la];
    return 0;
  endfunction

  function bit memory_poison(longint la);
    return mem_poison.exists(la);
  endfunction

  function void write_memory(longint la, int value, bit poison);
    mem_value[la] = value;
    if (poison) mem_poison[la] = 1;
  endfunction

  function acb_line_t device(longint la);
    if (dev_mem.exists(la)) return dev_mem[la];
    return device_init(la);
  endfunction

  function void write_device(longint la, acb_line_t data, logic [63:0] byte_en);
    acb_line_t line;
    line = device(la);
    for (int k = 0; k < 64; k++) begin
      if (byte_en[k]) line[8*k +: 8] = data[8*k +: 8];
    end
    dev_mem[la] = line;
  endfunction

  function bit idle();
    return lines.size() == 0;
  endfunction

  function void on_reset();
    epoch++;
    foreach (lines[la]) begin
      foreach (lines[la].jobs[n]) begin
        if (!lines[la].jobs[n].from_bridge) void'(lines[la].jobs[n].done.try_put(0));
      end
    end
    lines.delete();
  endfunction

  // every bridge request and local request is serialized per line
  function void submit(acb_hn_job job);
    acb_hn_line line;
    if (!lines.exists(job.la)) begin
      line = new();
      lines[job.la] = line;
    end
    line = lines[job.la];
    line.jobs.push_back(job);
    if (!line.busy) begin
      line.busy = 1;
      fork
        automatic int fork_epoch = epoch;
        automatic longint fork_line = job.la;
        serve(line, fork_line, fork_epoch);
      join_none
    end
  endfunction

  task automatic serve(acb_hn_line line, longint la, int start_epoch);
    while (line.jobs.size() != 0) begin
      acb_hn_job job;
      job = line.jobs.pop_front();
      repeat (cfg.hn_latency + rand_range(0, cfg.hn_delay_max)) @(posedge die.vif.clk);
      if (epoch != start_epoch) begin
        if (!job.from_bridge) void'(job.done.try_put(0));
        return;
      end
      if (job.from_bridge) serve_bridge(job.msg);
      else serve_local(job);
      if (epoch != start_epoch) return;
    end
    line.busy = 0;
    if (lines.exists(la) && lines[la] == line) lines.delete(la);
  endtask

  function void receive_request(acb_msg_t m);
    acb_hn_job job;
    bit device;
    int home;
    home = die.route.home_of(m.addr, device);
    if (home != socket) begin
      sb.fail($sformatf("s%0d HN: %s for line %h homed at %0d", socket, m.opcode.name(), m.addr, home));
      return;
    end
    if (device != (m.opcode inside {OP_RD_DEVICE, OP_WR_DEVICE})) begin
      sb.fail($sformatf("s%0d HN: %s for line %h of the wrong range kind", socket, m.opcode.name(), m.addr));
      return;
    end
    if (m.agent != 0) sb.fail($sformatf("s%0d HN: request with agent %0d", socket, m.agent));
    job = new();
    job.from_bridge = 1;
    job.msg = m;
    job.la = m.addr;
    submit(job);
  endfunction

  task automatic serve_bridge(acb_msg_t m);
    acb_slot slot;
    acb_msg_t r;
    acb_msg_t a;
    acb_line_t line;
    logic [63:0] byte_en;
    bit poison;
    bit dirty;
    int value;
    int id;
    longint la;
    acb_state_e held;
    acb_state_e grant;
    la = m.addr;
    held = dir(la);
    slot = new(OWNER_HN, la);
    id = die.alloc_id(slot);
    case (m.opcode)
      OP_RD_SHARED, OP_RD_UNIQUE: begin
        die.cd.internal_snoop(la, m.opcode == OP_RD_UNIQUE, dirty, value, poison);
        if (dirty) write_memory(la, value, poison);
        if (m.opcode == OP_RD_UNIQUE) grant = held inside {ST_O, ST_M} ? ST_M : ST_E;
        else if (held inside {ST_E, ST_O, ST_M}) grant = held;
        else if (die.cd.state_of(la) == ST_I && chance(cfg.hn_exclusive_pct)) grant = ST_E;
        else grant = ST_S;
        r = new_msg(OP_GRANT, m.txn, la, HN_AGENT);
        r.rtxn = TXN_W'(id);
        r.state = grant;
        r.data_follows = 1;
        set_dir(la, grant);
        die.send(CH_RSP, r);
        die.send_line(m.txn, HN_AGENT, die.coherent_line(la, memory(la)), memory_poison(la));
        slot.msgs.get(a);
        if (slot.aborted) return;
        if (a.opcode != OP_ACK) sb.fail($sformatf("s%0d HN: %s where ACK was due for %h", socket, a.opcode.name(), la));
        if (a.agent != HN_AGENT) sb.fail($sformatf("s%0d HN: ACK agent %0d not echoed", socket, a.agent));
      end
      OP_RD_DEVICE: begin
        r = new_msg(OP_GRANT, m.txn, la, HN_AGENT);
        r.rtxn = TXN_W'(id);
        r.state = ST_I;
        r.data_follows = 1;
        die.send(CH_RSP, r);
        die.send_line(m.txn, HN_AGENT, device(la), 0);
      end
      OP_WR_DEVICE, OP_WB_DIRTY: begin
        if (m.opcode == OP_WR_DEVICE && sb.ord.take_hn_fail(la)) begin
          r = new_msg(OP_COMP, m.txn, la, HN_AGENT);
          r.rtxn = TXN_W'(id);
          r.resp = RESP_ERR;
          sb.ord.hn_expect.delete(longint'(socket) * 4096 + m.txn);
          die.send(CH_RSP, r);
          die.free_id(id);
          return;
        end
        r = new_msg(OP_WR_GO, m.txn, la, HN_AGENT);
        r.rtxn = TXN_W'(id);
        die.send(CH_RSP, r);
        die.get_line(slot, id, HN_AGENT, m.opcode != OP_WR_DEVICE, line, poison, byte_en);
        if (slot.aborted) return;
        if (m.opcode == OP_WR_DEVICE) begin
          sb.ord.hn_data(socket, int'(m.txn), line, byte_en);
          write_device(la, line, byte_en);
        end else if (held == ST_I) begin
          sb.stale_writebacks++;
        end else begin
          if (!poison) begin
            if (!die.decode_line(la, line, value)) sb.fail($sformatf("s%0d HN: writeback data of %h corrupt: %s", socket, la,
                                                                            describe_line(line)));
            sb.check_value(socket, la, value, poison, "HN writeback");
          end
          write_memory(la, value, poison);
          if (!(m.state inside {ST_S, ST_I})) sb.fail($sformatf("s%0d HN: WB_DIRTY with state %s", socket,
                                                                state_name(m.state)));
          set_dir(la, m.state);
        end
        r = new_msg(OP_COMP, m.txn, la, HN_AGENT);
        r.rtxn = TXN_W'(id);
        die.send(CH_RSP, r);
      end
      OP_WB_CLEAN: begin
        if (m.state != ST_I) sb.fail($sformatf("s%0d HN: WB_CLEAN with state %s", socket, state_name(m.state)));
        set_dir(la, ST_I);
        r = new_msg(OP_COMP, m.txn, la, HN_AGENT);
        r.rtxn = TXN_W'(id);
        die.send(CH_RSP, r);
      end
      default: sb.fail($sformatf("s%0d HN: unexpected %s", socket, m.opcode.name()));
    endcase
    die.free_id(id);
  endtask

  // a local request that reaches this HN without the bridge
  task automatic local_request(acb_opcode_e opcode, longint la, bit write, output int status);
    acb_hn_job job;
    int token;
    job = new();
    job.from_bridge = 0;
    job.opcode = opcode;
    job.la = la;
    job.write = write;
    job.done = new();
    submit(job);
    job.done.get(token);
    status = token == 1 ? 0 : 2;
  endtask

  // One snoop of the bridge and its answer. A directed test may also call it outside the line's
  // queue, to snoop while a bridge request of the line waits at this HN.
  task automatic snoop_bridge(acb_opcode_e opcode, longint la, output acb_msg_t r, output bit ok);
    acb_slot slot;
    acb_msg_t s;
    acb_line_t line;
    logic [63:0] byte_en;
    bit poison;
    bit exclusive;
    int value;
    int id;
    ok = 0;
    exclusive = opcode != OP_SNP_SHARED;
    slot = new(OWNER_HN, la);
    id = die.alloc_id(slot);
    s = new_msg(opcode, id, la, HN_AGENT);
    die.send(CH_SNP, s);
    sb.hn_snoops++;
    slot.msgs.get(r);
    if (slot.aborted) return;
    if (r.opcode != OP_SNP_RESP) sb.fail($sformatf("s%0d HN: %s where SNP_RESP was due for %h", socket,
                                                   r.opcode.name(), la));
    if (r.agent != HN_AGENT) sb.fail($sformatf("s%0d HN: SNP_RESP agent %0d not echoed", socket, r.agent));
    if (exclusive && r.state != ST_I) sb.fail($sformatf("s%0d HN: bridge kept %s after %s of %h", socket,
                                                     state_name(r.state), s.opcode.name(), la));
    if (!exclusive && !(r.state inside {ST_I, ST_S, ST_O})) sb.fail($sformatf("s%0d HN: bridge answered %s to SNP_SHARED",
                                                                          socket, state_name(r.state)));
    if (r.data_follows) begin
      if (!r.dirty) sb.fail($sformatf("s%0d HN: snoop data of %h not dirty", socket, la));
      die.get_line(slot, id, HN_AGENT, 1, line, poison, byte_en);
      if (slot.aborted) return;
      if (poison) begin
        if (sb.strict_hn_poison && !sb.poison_allowed(la)) begin
          sb.fail($sformatf("s%0d HN: snoop data of %h poisoned with no fenced owner", socket, la));
        end
        sb.poison(la);
        write_memory(la, memory(la), 1);
      end else begin
        if (!die.decode_line(la, line, value)) sb.fail($sformatf("s%0d HN: snoop data of %h corrupt: %s", socket, la,
                                                                              describe_line(line)));
        sb.check_value(socket, la, value, 0, "HN snoop data");
        write_memory(la, value, 0);
      end
    end
    set_dir(la, r.state);
    die.free_id(id);
    ok = 1;
  endtask

  task automatic serve_local(acb_hn_job job);
    acb_msg_t r;
    bit ok;
    longint la;
    acb_state_e held;
    acb_state_e grant;
    bit exclusive;
    la = job.la;
    held = dir(la);
    exclusive = job.opcode != OP_RD_SHARED;

    // snoop the bridge when it may hold what the request needs
    if (exclusive ? held != ST_I : held inside {ST_E, ST_O, ST_M}) begin
      snoop_bridge(exclusive ? (chance(cfg.hn_snp_inv_pct) ? OP_SNP_INV : OP_SNP_UNIQUE) : OP_SNP_SHARED, la, r, ok);
      if (!ok) begin
        job.done.put(0);
        return;
      end
    end

    // grant to the local caching domain
    if (exclusive) grant = ST_E;
    else if (dir(la) == ST_I && chance(cfg.hn_exclusive_pct)) grant = ST_E;
    else grant = ST_S;
    die.cd.local_install(la, job.opcode, grant, memory(la), memory_poison(la), job.write);
    job.done.put(1);
  endtask

  function void local_writeback(longint la, int value, bit poison);
    write_memory(la, value, poison);
  endfunction
endclass
