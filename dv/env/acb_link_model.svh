class acb_link_entry;
  acb_flit_t flit;
  longint due;
endclass

class acb_link_model;
  virtual acb_link_if vif;
  virtual acb_die_if src_die;
  virtual acb_die_if dst_die;
  acb_cfg cfg;
  acb_scoreboard sb;
  acb_link_model reverse;
  int src;
  int dst;

  acb_link_entry pipe[$];
  longint cycle;
  int credits[4];
  int credit_limit[4];
  bit up;
  bit forced_down;
  // the flits of a silent sender are taken from it and lost
  bit silent;

  // flits injected toward the receiver
  acb_flit_t inject[$];
  longint injected;

  // throughput window
  bit window;
  longint window_cycles;
  longint data_flits;
  longint msg_flits;
  longint data_flit_msgs;
  longint back_invalidations;
  longint data_credit_empty;
  longint total_data_flits;
  longint total_data_flit_msgs;
  longint total_msgs;

  function new(virtual acb_link_if vif, virtual acb_die_if src_die, virtual acb_die_if dst_die, acb_cfg cfg,
               acb_scoreboard sb, int src, int dst);
    this.vif = vif;
    this.src_die = src_die;
    this.dst_die = dst_die;
    this.cfg = cfg;
    this.sb = sb;
    this.src = src;
    this.dst = dst;
    credit_limit[VC_REQ] = LINK_CREDITS_REQ;
    credit_limit[VC_SNP] = LINK_CREDITS_SNP;
    credit_limit[VC_RSP] = LINK_CREDITS_RSP;
    credit_limit[VC_DAT] = LINK_CREDITS_DAT;
  endfunction

  function void clear_stats();
    window_cycles = 0;
    data_flits = 0;
    msg_flits = 0;
    data_flit_msgs = 0;
    back_invalidations = 0;
    data_credit_empty = 0;
  endfunction

  function real data_slot_figure();
    if (window_cycles == 0) return 0.0;
    return real'(data_flits) / real'(window_cycles);
  endfunction

  task run();
    vif.tx_ready = 1'b0;
    vif.rx_valid = 1'b0;
    vif.rx_flit = '0;
    vif.up = 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (window) begin
        window_cycles++;
        if (credits[VC_DAT] == 0) data_credit_empty++;
      end
      if (src_die.rst_status === 1'b1 && vif.tx_valid === 1'b1) begin
        sb.fail($sformatf("link %0d->%0d: flit valid while the sender is in reset or sweep", src, dst));
      end
      if (up && vif.tx_ready && vif.tx_valid === 1'b1 && !silent) take(vif.tx_flit);

      @(negedge vif.clk);
      if (src_die.rst_status !== 1'b0 || dst_die.rst_status !== 1'b0 || !src_die.rst_n || !dst_die.rst_n) begin
        if (up || pipe.size() != 0) begin
          pipe.delete();
          for (int vc = 0; vc < 4; vc++) credits[vc] = 0;
        end
        up = 0;
      end else if (forced_down) begin
        if (up || pipe.size() != 0) begin
          pipe.delete();
          for (int vc = 0; vc < 4; vc++) credits[vc] = 0;
        end
        up = 0;
      end else begin
        up = 1;
      end
      vif.up = up;
      vif.tx_ready = up && !chance(cfg.link_stall_pct);
      if (up && pipe.size() != 0 && pipe[0].due <= cycle) begin
        acb_link_entry e;
        e = pipe.pop_front();
        vif.rx_valid = 1'b1;
        vif.rx_flit = e.flit;
        deliver(e.flit);
      end else if (up && inject.size() != 0) begin
        vif.rx_valid = 1'b1;
        vif.rx_flit = inject.pop_front();
        injected++;
      end else begin
        vif.rx_valid = 1'b0;
      end
    end
  endtask

  function void spend(int vc, string what);
    credits[vc]--;
    if (credits[vc] < 0) begin
      sb.fail($sformatf("link %0d->%0d: %s sent without a credit", src, dst, what));
      credits[vc] = 0;
    end
  endfunction

  function void observe(acb_msg_t m);
    sb.link_msg(src, dst, m);
    if (window && m.opcode == OP_SNP_INV) back_invalidations++;
  endfunction

  function void take(acb_flit_t flit);
    acb_link_entry e;
    int msgs;
    msgs = 0;
    e = new();
    e.flit = flit;
    e.due = cycle + cfg.link_latency;
    pipe.push_back(e);

    // message slots in send order
    for (int i = 0; i < HDR_SLOTS; i++) begin
      if (flit.hdr.hdr_valid[i]) begin
        msgs++;
        spend(int'(vc_of(flit.hdr.hdr_msg[i].opcode)), flit.hdr.hdr_msg[i].opcode.name());
        observe(flit.hdr.hdr_msg[i]);
      end
    end
    if (flit.hdr.kind == FLIT_MSG) begin
      if (flit.hdr.tag != '0) sb.fail($sformatf("link %0d->%0d: message flit with a tag", src, dst));
      for (int i = 0; i < BODY_SLOTS; i++) begin
        if (flit.hdr.body_valid[i]) begin
          acb_msg_t m;
          m = flit.body[MSG_W*i +: MSG_W];
          msgs++;
          spend(int'(vc_of(m.opcode)), m.opcode.name());
          observe(m);
        end
      end
      if (window) msg_flits++;
    end else begin
      if (flit.hdr.body_valid != '0) sb.fail($sformatf("link %0d->%0d: data flit with body slots valid", src, dst));
      spend(VC_DAT, "beat");
      total_data_flits++;
      total_data_flit_msgs += msgs;
      if (window) begin
        data_flits++;
        data_flit_msgs += msgs;
      end
    end
    total_msgs += msgs;
  endfunction

  // credits in a flit to dst are for dst's own sends back to src
  function void deliver(acb_flit_t flit);
    int ret[4];
    ret[VC_REQ] = flit.hdr.credit.req;
    ret[VC_SNP] = flit.hdr.credit.snp;
    ret[VC_RSP] = flit.hdr.credit.rsp;
    ret[VC_DAT] = flit.hdr.credit.dat;
    for (int vc = 0; vc < 4; vc++) begin
      reverse.credits[vc] += ret[vc];
      if (reverse.credits[vc] > credit_limit[vc]) begin
        sb.fail($sformatf("link %0d->%0d: more than %0d credits returned on VC %0d", dst, src, credit_limit[vc], vc));
        reverse.credits[vc] = credit_limit[vc];
      end
    end
  endfunction
endclass
