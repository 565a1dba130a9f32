module tb_link;
  import acb_pkg::*;

  // testbench integers are wider than the fields they carry
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned SIDES = 2;
  localparam int unsigned REQ_SRC = 2;
  localparam int unsigned SNP_SRC = 2;
  localparam int unsigned RSP_SRC = 4;
  localparam int unsigned DAT_SRC = 4;
  localparam int unsigned MSG_VCS = 3;
  localparam int unsigned MAX_SRC = 4;
  localparam int unsigned LATENCY_MAX = 24;
  localparam int unsigned WATCHDOG = 3000;

  // phases, in cycles after the link comes up
  localparam int unsigned MIXED_END = 12000;
  localparam int unsigned REQ_BLOCK_START = 4000;
  localparam int unsigned REQ_BLOCK_END = 6000;
  localparam int unsigned SNP_BLOCK_START = 7000;
  localparam int unsigned SNP_BLOCK_END = 8000;
  localparam int unsigned TX_HOLD_START = 9000;
  localparam int unsigned TX_HOLD_END = 9600;
  localparam int unsigned DAT_BLOCK_START = 10000;
  localparam int unsigned DAT_BLOCK_END = 11000;
  localparam int unsigned MEASURE_START = MIXED_END + 500;
  localparam int unsigned MEASURE_END = MEASURE_START + 5000;
  localparam int unsigned MIX_START = MEASURE_END + 500;
  localparam int unsigned MIX_END = MIX_START + 5000;
  localparam int unsigned SPARSE_START = MIX_END + 500;
  localparam int unsigned SPARSE_END = SPARSE_START + 5000;
  localparam int unsigned MIX_FRACTION_MIN = 85;
  localparam int unsigned DATA_FRACTION_MIN = 95;
  localparam int unsigned SHARE_TOLERANCE = 2;
  localparam int unsigned FENCE_HOLD = 40;
  localparam int unsigned FENCE_CYCLES = 200;

  localparam int unsigned CREDITS[NUM_VCS] = '{
      LINK_CREDITS_REQ,
      LINK_CREDITS_SNP,
      LINK_CREDITS_RSP,
      LINK_CREDITS_DAT
  };

  logic        clk;
  // the testbench samples the reset on the clock, the units use it asynchronously
  // verilator lint_off SYNCASYNCNET
  logic        rst_n;
  // verilator lint_on SYNCASYNCNET
  logic        start;
  logic        link_up;
  int unsigned cycle;
  int unsigned up_cycle;
  int unsigned last_progress;
  int unsigned errors;
  logic        sources_on;
  logic        expect_errors;
  logic        hold_requests;
  logic        hold_data;
  int unsigned proto_err_count[SIDES];
  logic        data_only;
  logic        read_mix;
  logic        sparse;
  logic        [SIDES-1:0][QOS_WEIGHT_W-1:0] weight;
  int unsigned home_beats[SIDES];
  int unsigned own_beats[SIDES];

  // fence phase
  logic fence_offer;
  logic tx_hold    [SIDES];
  logic tx_fence   [SIDES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // link ports
  logic                                        tx_valid      [SIDES];
  acb_flit_t                                   tx_flit       [SIDES];
  logic                                        tx_ready      [SIDES];
  logic                                        rx_valid      [SIDES];
  acb_flit_t                                   rx_flit       [SIDES];
  acb_credit_ret_t                             owe           [SIDES];
  acb_credit_ret_t                             owe_taken     [SIDES];
  logic                                        stat_flit     [SIDES];
  logic                                        stat_data_flit[SIDES];
  logic                                        proto_err     [SIDES];
  logic                                        credit_err    [SIDES];
  logic                                        idle_err      [SIDES];

  // ordered-write reports
  logic [SIDES-1:0][FLIT_SLOTS-1:0]                ord_sent_valid;
  logic [SIDES-1:0][FLIT_SLOTS-1:0][ORD_SRC_W-1:0] ord_sent_src;

  // sources
  logic            [SIDES-1:0][   REQ_SRC-1:0] req_valid;
  acb_msg_t        [SIDES-1:0][   REQ_SRC-1:0] req_msg;
  logic            [SIDES-1:0][   REQ_SRC-1:0] req_ready;
  logic            [SIDES-1:0][   SNP_SRC-1:0] snp_valid;
  acb_msg_t        [SIDES-1:0][   SNP_SRC-1:0] snp_msg;
  logic            [SIDES-1:0][   SNP_SRC-1:0] snp_ready;
  logic            [SIDES-1:0][   RSP_SRC-1:0] rsp_valid;
  acb_msg_t        [SIDES-1:0][   RSP_SRC-1:0] rsp_msg;
  logic            [SIDES-1:0][   RSP_SRC-1:0] rsp_ready;
  logic            [SIDES-1:0][   DAT_SRC-1:0] dat_valid;
  acb_beat_t       [SIDES-1:0][   DAT_SRC-1:0] dat_beat;
  acb_grant_tag_t  [SIDES-1:0][   DAT_SRC-1:0] dat_grant_tag;
  logic            [SIDES-1:0][   DAT_SRC-1:0] dat_ready;

  // handshakes seen on the last rising edge
  logic            [SIDES-1:0][   REQ_SRC-1:0] req_taken;
  logic            [SIDES-1:0][   SNP_SRC-1:0] snp_taken;
  logic            [SIDES-1:0][   RSP_SRC-1:0] rsp_taken;
  logic            [SIDES-1:0][   DAT_SRC-1:0] dat_taken;

  // slice side of each unpacker
  logic            [SIDES-1:0][NUM_SLICES-1:0] out_req_valid;
  acb_msg_t        [SIDES-1:0]                 out_req_msg;
  logic            [SIDES-1:0][NUM_SLICES-1:0] out_req_ready;
  logic            [SIDES-1:0][NUM_SLICES-1:0] out_snp_valid;
  acb_msg_t        [SIDES-1:0]                 out_snp_msg;
  logic            [SIDES-1:0][NUM_SLICES-1:0] out_snp_ready;
  logic            [SIDES-1:0][NUM_SLICES-1:0] out_rsp_valid;
  acb_msg_t        [SIDES-1:0]                 out_rsp_msg;
  logic            [SIDES-1:0][NUM_SLICES-1:0] out_dat_valid;
  acb_beat_t       [SIDES-1:0]                 out_dat_beat;
  acb_grant_tag_t  [SIDES-1:0]                 out_dat_grant_tag;
  logic            [SIDES-1:0][NUM_SLICES-1:0] out_dat_ready;

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    acb_fpk #(
        .NUM_SOCKETS(4),
        .REQ_SRC    (REQ_SRC),
        .SNP_SRC    (SNP_SRC),
        .RSP_SRC    (RSP_SRC),
        .DAT_SRC    (DAT_SRC)
    ) u_fpk (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .link_up_i       (link_up),
        .fence_i         (tx_fence[side]),
        .weight_i        (weight[side]),
        .tx_valid_o      (tx_valid[side]),
        .tx_flit_o       (tx_flit[side]),
        .tx_ready_i      (tx_ready[side]),
        .ord_sent_valid_o(ord_sent_valid[side]),
        .ord_sent_src_o  (ord_sent_src[side]),
        .rx_valid_i      (rx_valid[side]),
        .rx_credit_i     (rx_flit[side].hdr.credit),
        .owe_i           (owe[side]),
        .owe_taken_o     (owe_taken[side]),
        .credit_err_o    (credit_err[side]),
        .req_valid_i     (req_valid[side]),
        .req_msg_i       (req_msg[side]),
        .req_ready_o     (req_ready[side]),
        .snp_valid_i     (snp_valid[side]),
        .snp_msg_i       (snp_msg[side]),
        .snp_ready_o     (snp_ready[side]),
        .rsp_valid_i     (rsp_valid[side]),
        .rsp_msg_i       (rsp_msg[side]),
        .rsp_ready_o     (rsp_ready[side]),
        .dat_valid_i     (dat_valid[side]),
        .dat_beat_i      (dat_beat[side]),
        .dat_grant_tag_i (dat_grant_tag[side]),
        .dat_ready_o     (dat_ready[side]),
        .stat_flit_o     (stat_flit[side]),
        .stat_data_flit_o(stat_data_flit[side])
    );

    acb_fup #(
        .NUM_SOCKETS(4)
    ) u_fup (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .start_i      (start),
        .link_up_i    (link_up),
        .fence_i      (1'b0),
        .fence_hold_i ('0),
        .rx_valid_i   (rx_valid[side]),
        .rx_flit_i    (rx_flit[side]),
        .owe_o        (owe[side]),
        .owe_taken_i  (owe_taken[side]),
        .req_valid_o  (out_req_valid[side]),
        .req_msg_o    (out_req_msg[side]),
        .req_ready_i  (out_req_ready[side]),
        .snp_valid_o  (out_snp_valid[side]),
        .snp_msg_o    (out_snp_msg[side]),
        .snp_ready_i  (out_snp_ready[side]),
        .rsp_valid_o  (out_rsp_valid[side]),
        .rsp_msg_o    (out_rsp_msg[side]),
        .dat_valid_o  (out_dat_valid[side]),
        .dat_beat_o   (out_dat_beat[side]),
        .dat_grant_tag_o(out_dat_grant_tag[side]),
        .dat_ready_i  (out_dat_ready[side]),
        .credit_err_i (credit_err[side]),
        .idle_err_i   (idle_err[side]),
        .proto_err_o  (proto_err[side])
    );
  end

  // a beat with the GRANT tag of its flit
  typedef struct packed {
    acb_grant_tag_t grant;
    acb_beat_t      beat;
  } link_beat_t;

  // scoreboard: what each side sent, per VC and source, in order
  acb_msg_t                      sent_msg        [  SIDES] [MSG_VCS] [MAX_SRC] [$];
  link_beat_t                    sent_beat       [  SIDES] [DAT_SRC] [      $];
  int                            in_flight       [  SIDES] [NUM_VCS];
  int                            delivered;
  int                            delivered_total [NUM_VCS];
  int                            in_flight_peak  [NUM_VCS];
  logic                          credit_seen     [  SIDES] [NUM_VCS];
  logic                          credit_exhausted[NUM_VCS];
  logic      [LINK_CREDIT_W-1:0] sender_credit   [  SIDES] [NUM_VCS];

  for (genvar side = 0; side < SIDES; side++) begin : g_credit_probe
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign sender_credit[side][vc] = g_side[side].u_fpk.credit_q[vc];
    end
  end
  int sequence_number;
  int unsigned dat_full_cycles;

  // ordered writes taken from the sources and reported at the transfer
  int unsigned ordered_taken   [SIDES] [REQ_SRC];
  int unsigned ordered_reported[SIDES] [REQ_SRC];
  logic        ordered_held    [SIDES];
  logic        report_due      [SIDES];
  acb_flit_t   report_flit     [SIDES];
  int unsigned held_reports    [SIDES];
  int unsigned fenced_dropped;

  // the data staging must fill up to the credits while side 0 holds its beats
  always @(posedge clk) begin
    if (rst_n && g_side[0].u_fup.dat_full) dat_full_cycles++;
  end

  // delay lines, in order, one flit per cycle
  typedef struct {
    acb_flit_t   flit;
    int unsigned due;
  } line_entry_t;

  line_entry_t line[SIDES][$];
  int unsigned line_last_due[SIDES];
  int unsigned latency[SIDES];

  // data-flit figure
  int unsigned measured_flits;
  int unsigned measured_data_flits;
  int unsigned mix_flits;
  int unsigned mix_data_flits;

  // header-first packing, seen at the link with every flit taken at once
  logic        last_msg_flit    [SIDES];
  int unsigned last_msg_count   [SIDES];
  int unsigned small_msg_flits;
  int unsigned data_flits_with_msgs;
  int unsigned header_first_misses;
  int unsigned grant_flits;

  function automatic acb_opcode_e random_opcode(input int vc);
    case (vc)
      int'(VC_REQ): begin
        case ($urandom % 7)
          0: return OP_RD_SHARED;
          1: return OP_RD_UNIQUE;
          2: return OP_CLEAN_UNIQUE;
          3: return OP_RD_DEVICE;
          4: return OP_WR_DEVICE;
          5: return OP_WB_DIRTY;
          default: return OP_WB_CLEAN;
        endcase
      end
      int'(VC_SNP): begin
        case ($urandom % 3)
          0: return OP_SNP_SHARED;
          1: return OP_SNP_UNIQUE;
          default: return OP_SNP_INV;
        endcase
      end
      default: begin
        case ($urandom % 4)
          0: return OP_COMP;
          1: return OP_WR_GO;
          2: return OP_ACK;
          default: return OP_SNP_RESP;
        endcase
      end
    endcase
  endfunction

  // the unit a peer's response must name
  function automatic acb_unit_e unit_of(input acb_opcode_e opcode);
    case (opcode)
      OP_ACK: return UNIT_HT;
      OP_SNP_RESP: return UNIT_SNP;
      default: return UNIT_RT;
    endcase
  endfunction

  function automatic acb_msg_t random_msg(input int vc, input int src);
    acb_msg_t msg;
    msg            = '0;
    msg.opcode     = random_opcode(vc);
    msg.resp       = acb_resp_e'($urandom % 2);
    msg.state      = acb_state_e'($urandom % 5);
    msg.src_socket = SOCKET_W'($urandom);
    msg.dst_socket = SOCKET_W'($urandom);
    msg.agent      = AGENT_W'($urandom);
    msg.txn        = TXN_W'($urandom);
    if (vc == int'(VC_RSP)) msg.txn[TXN_W-1-:2] = unit_of(msg.opcode);
    msg.rtxn       = TXN_W'($urandom);
    msg.ordered    = 1'($urandom);
    msg.ord_src    = ORD_SRC_W'(src);
    msg.ord_seq    = ORD_SEQ_W'(sequence_number);
    if (fence_offer && vc == int'(VC_REQ)) begin
      msg.opcode  = OP_WR_DEVICE;
      msg.ordered = 1'b1;
    end
    msg.addr       = {8'($urandom), $urandom};
    msg.rsvd       = MSG_RSVD_W'(sequence_number);
    sequence_number++;
    return msg;
  endfunction

  // read data to a requester entry carries the GRANT on beat 0
  function automatic acb_grant_tag_t grant_for(input acb_beat_t beat);
    acb_grant_tag_t grant;
    grant = '0;
    if (txn_unpack(beat.tag.txn).unit == UNIT_RT && !beat.tag.beat) begin
      grant.valid = 1'b1;
      grant.state = acb_state_e'($urandom % 5);
      grant.rtxn  = TXN_W'($urandom);
    end
    return grant;
  endfunction

  function automatic logic grant_tag_ok(input acb_flit_t flit);
    if (flit.hdr.kind == FLIT_DATA && txn_unpack(flit.hdr.tag.txn).unit == UNIT_RT
        && !flit.hdr.tag.beat) begin
      return flit.hdr.grant.valid === 1'b1;
    end
    return flit.hdr.grant === '0;
  endfunction

  function automatic int header_msgs(input acb_flit_t flit);
    return int'(flit.hdr.hdr_valid[0]) + int'(flit.hdr.hdr_valid[1]);
  endfunction

  function automatic acb_beat_t random_beat(input int src);
    acb_beat_t beat;
    beat.tag.agent   = AGENT_W'(src);
    beat.tag.txn     = TXN_W'($urandom);
    beat.tag.txn[TXN_W-1-:2] = acb_unit_e'($urandom % 3);
    beat.tag.beat    = 1'($urandom);
    beat.tag.poison  = ($urandom % 16) == 0;
    beat.tag.byte_en = {$urandom, $urandom} == 0 ? '0 : '1;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      beat.data[word*32+:32] = $urandom;
    end
    return beat;
  endfunction

  function automatic acb_msg_t slot_msg(input acb_flit_t flit, input int slot);
    if (slot < HDR_SLOTS) return flit.hdr.hdr_msg[slot];
    return flit.body[(slot-HDR_SLOTS)*MSG_W+:MSG_W];
  endfunction

  // slots that carry an ordered write
  function automatic logic [FLIT_SLOTS-1:0] ordered_slots(input acb_flit_t flit);
    logic [FLIT_SLOTS-1:0] found = '0;
    for (int slot = 0; slot < FLIT_SLOTS; slot++) begin
      acb_msg_t msg = slot_msg(flit, slot);
      logic used = (slot < HDR_SLOTS) ? flit.hdr.hdr_valid[slot]
                 : (flit.hdr.kind == FLIT_MSG) && flit.hdr.body_valid[slot-HDR_SLOTS];
      found[slot] = used && msg.ordered && (msg.opcode == OP_WR_DEVICE);
    end
    return found;
  endfunction

  function automatic int slots_of_vc(input acb_flit_t flit, input int vc);
    int count = 0;
    for (int slot = 0; slot < HDR_SLOTS; slot++) begin
      if (flit.hdr.hdr_valid[slot] && vc_of(flit.hdr.hdr_msg[slot].opcode) == acb_vc_e'(vc)) begin
        count++;
      end
    end
    if (flit.hdr.kind == FLIT_MSG) begin
      for (int slot = 0; slot < BODY_SLOTS; slot++) begin
        acb_msg_t msg = flit.body[slot*MSG_W+:MSG_W];
        if (flit.hdr.body_valid[slot] && vc_of(msg.opcode) == acb_vc_e'(vc)) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // offered load per source and cycle, in percent
  // The read mix offers per cycle one beat, one response and half a request, as a loaded link
  // does when it carries grants, acknowledgements and requests beside the read data.
  function automatic int offer_rate(input int vc);
    if (read_mix) begin
      return (vc == int'(VC_DAT)) ? 100 : (vc == int'(VC_SNP)) ? 0 : 25;
    end
    // gaps between beats, with a few messages that fit in the headers
    if (sparse) begin
      return (vc == int'(VC_DAT)) ? 15 : (vc == int'(VC_RSP)) ? 8 : 4;
    end
    if (data_only) begin
      return (vc == int'(VC_DAT)) ? 100 : 2;
    end
    if (fence_offer) begin
      return (vc == int'(VC_REQ)) ? 100 : 0;
    end
    return (vc == int'(VC_DAT)) ? 30 : 25;
  endfunction

  task automatic check_msg(input int side, input acb_msg_t msg, input int slice, input int vc);
    int sender = 1 - side;
    int src = int'(msg.ord_src);
    acb_msg_t expected;
    if (vc_of(msg.opcode) != acb_vc_e'(vc)) begin
      fail($sformatf("side %0d: opcode %s on the wrong VC %0d", side, msg.opcode.name(), vc));
      return;
    end
    if (src >= MAX_SRC || sent_msg[sender][vc][src].size() == 0) begin
      fail($sformatf("side %0d: unexpected message vc %0d src %0d", side, vc, src));
      return;
    end
    expected = sent_msg[sender][vc][src].pop_front();
    if (msg !== expected) begin
      fail($sformatf(
           "side %0d vc %0d src %0d: got seq %0d, expected seq %0d",
           side,
           vc,
           src,
           msg.rsvd,
           expected.rsvd
           ));
    end
    if (vc == int'(VC_RSP) ? (int'(txn_unpack(
            msg.txn
        ).slice) != slice) : (int'(slice_of(
            msg.addr
        )) != slice)) begin
      fail($sformatf("side %0d vc %0d: message steered to the wrong slice %0d", side, vc, slice));
    end
    in_flight[sender][vc]--;
    delivered++;
    delivered_total[vc]++;
  endtask

  task automatic check_beat(input int side, input acb_beat_t beat, input acb_grant_tag_t grant,
                            input int slice);
    int sender = 1 - side;
    int src = int'(beat.tag.agent);
    link_beat_t expected;
    if (src >= DAT_SRC || sent_beat[sender][src].size() == 0) begin
      fail($sformatf("side %0d: unexpected beat from source %0d", side, src));
      return;
    end
    expected = sent_beat[sender][src].pop_front();
    if (beat !== expected.beat)
      fail($sformatf("side %0d: beat from source %0d differs", side, src));
    if (grant !== expected.grant)
      fail($sformatf("side %0d: GRANT tag of a beat from source %0d differs", side, src));
    if (int'(txn_unpack(beat.tag.txn).slice) != slice) fail("beat steered to the wrong slice");
    in_flight[sender][VC_DAT]--;
    delivered++;
    delivered_total[VC_DAT]++;
  endtask

  // stimulus on the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      req_valid     <= '0;
      snp_valid     <= '0;
      rsp_valid     <= '0;
      dat_valid     <= '0;
      tx_ready      <= '{default: 1'b0};
      rx_valid      <= '{default: 1'b0};
      out_req_ready <= '0;
      out_snp_ready <= '0;
      out_dat_ready <= '0;
    end else begin
      automatic int since_up = link_up ? int'(cycle - up_cycle) : 0;
      for (int side = 0; side < SIDES; side++) begin
        // a source holds its message until taken, then may offer the next
        for (int src = 0; src < REQ_SRC; src++) begin
          if (!req_valid[side][src] || req_taken[side][src]) begin
            req_valid[side][src] <= (sources_on || (fence_offer && side == 0))
                                    && ($urandom % 100 < offer_rate(int'(VC_REQ)));
            req_msg[side][src]   <= random_msg(int'(VC_REQ), src);
          end
        end
        for (int src = 0; src < SNP_SRC; src++) begin
          if (!snp_valid[side][src] || snp_taken[side][src]) begin
            snp_valid[side][src] <= sources_on && ($urandom % 100 < offer_rate(int'(VC_SNP)));
            snp_msg[side][src]   <= random_msg(int'(VC_SNP), src);
          end
        end
        for (int src = 0; src < RSP_SRC; src++) begin
          if (!rsp_valid[side][src] || rsp_taken[side][src]) begin
            rsp_valid[side][src] <= sources_on && ($urandom % 100 < offer_rate(int'(VC_RSP)));
            rsp_msg[side][src]   <= random_msg(int'(VC_RSP), src);
          end
        end
        for (int src = 0; src < DAT_SRC; src++) begin
          if (!dat_valid[side][src] || dat_taken[side][src]) begin
            automatic acb_beat_t beat = random_beat(src);
            dat_valid[side][src]     <= sources_on && ($urandom % 100 < offer_rate(int'(VC_DAT)));
            dat_beat[side][src]      <= beat;
            dat_grant_tag[side][src] <= grant_for(beat);
          end
        end

        // link stalls, none while measuring, and side 1 held long enough to starve side 0 of credits
        if (tx_hold[side]) begin
          tx_ready[side] <= 1'b0;
        end else if (data_only || sparse) begin
          tx_ready[side] <= 1'b1;
        end else if (side == 1 && since_up >= TX_HOLD_START && since_up < TX_HOLD_END) begin
          tx_ready[side] <= 1'b0;
        end else begin
          tx_ready[side] <= ($urandom % 100) < ((since_up / 1000) % 3 == 1 ? 50 : 90);
        end

        // slices: side 1 holds its requests, then its snoops, for a while
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          out_req_ready[side][slice] <= !hold_requests && !(side == 1 && since_up >= REQ_BLOCK_START
                                          && since_up < REQ_BLOCK_END) && ($urandom % 4 != 0);
          out_snp_ready[side][slice] <= !(side == 1 && since_up >= SNP_BLOCK_START
                                          && since_up < SNP_BLOCK_END) && ($urandom % 4 != 0);
          // line-buffer banks: side 0 takes no beat for a while, so its staging fills
          out_dat_ready[side][slice] <= !hold_data && (data_only || read_mix || sparse
                                          || (!(side == 0 && since_up >= DAT_BLOCK_START
                                                && since_up < DAT_BLOCK_END)
                                          && ($urandom % 4 != 0)));
        end

        // delay line output
        if (link_up && line[1-side].size() != 0 && line[1-side][0].due <= cycle + 1) begin
          automatic line_entry_t entry = line[1-side].pop_front();
          rx_valid[side] <= 1'b1;
          rx_flit[side]  <= entry.flit;
        end else begin
          rx_valid[side] <= 1'b0;
          rx_flit[side]  <= 'x;
        end
      end
    end
  end

  // checks on the rising edge, before the registers move
  // The scoreboard is updated with blocking assignments in the same step as the checks.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int side = 0; side < SIDES; side++) begin
        // source handshakes
        for (int src = 0; src < REQ_SRC; src++) begin
          req_taken[side][src] = req_valid[side][src] && req_ready[side][src];
          if (req_taken[side][src] && !fence_offer)
            sent_msg[side][VC_REQ][src].push_back(req_msg[side][src]);
          if (req_taken[side][src] && req_msg[side][src].ordered
              && req_msg[side][src].opcode == OP_WR_DEVICE) begin
            if (tx_fence[side]) fenced_dropped++;
            else ordered_taken[side][src]++;
          end
        end
        for (int src = 0; src < SNP_SRC; src++) begin
          snp_taken[side][src] = snp_valid[side][src] && snp_ready[side][src];
          if (snp_taken[side][src]) sent_msg[side][VC_SNP][src].push_back(snp_msg[side][src]);
        end
        for (int src = 0; src < RSP_SRC; src++) begin
          rsp_taken[side][src] = rsp_valid[side][src] && rsp_ready[side][src];
          if (rsp_taken[side][src]) sent_msg[side][VC_RSP][src].push_back(rsp_msg[side][src]);
        end
        for (int src = 0; src < DAT_SRC; src++) begin
          dat_taken[side][src] = dat_valid[side][src] && dat_ready[side][src];
          if (dat_taken[side][src])
            sent_beat[side][src].push_back('{grant: dat_grant_tag[side][src],
                                             beat: dat_beat[side][src]});
        end

        // flits into the delay line
        if (tx_valid[side] && !link_up) fail("flit sent while the link is down");
        if (tx_valid[side] && tx_ready[side]) begin
          automatic int unsigned due = cycle + 1 + latency[side];
          if (due <= line_last_due[side]) due = line_last_due[side] + 1;
          line_last_due[side] = due;
          line[side].push_back('{flit: tx_flit[side], due: due});
          for (int vc = 0; vc < MSG_VCS; vc++) begin
            in_flight[side][vc] += slots_of_vc(tx_flit[side], vc);
          end
          if (tx_flit[side].hdr.kind == FLIT_DATA) in_flight[side][VC_DAT]++;
          if ($urandom % 64 == 0) latency[side] = $urandom % LATENCY_MAX;

          // only beat 0 of read data carries a GRANT, and a message flit none
          if (!grant_tag_ok(tx_flit[side]))
            fail($sformatf("side %0d: GRANT tag %h on a flit of kind %0d, beat %0d", side,
                           tx_flit[side].hdr.grant, tx_flit[side].hdr.kind,
                           tx_flit[side].hdr.tag.beat));
          if (tx_flit[side].hdr.grant.valid) grant_flits++;
        end

        // A message flit with at most two messages is spent only when no data flit with room for
        // them follows in the next cycle.
        if (sparse && cycle - up_cycle >= SPARSE_START && cycle - up_cycle < SPARSE_END) begin
          if (!(tx_valid[side] && tx_ready[side])) begin
            last_msg_flit[side] = 1'b0;
          end else begin
            automatic int count = 0;
            for (int vc = 0; vc < MSG_VCS; vc++) count += slots_of_vc(tx_flit[side], vc);
            if (tx_flit[side].hdr.kind == FLIT_DATA) begin
              if (count != 0) data_flits_with_msgs++;
              if (last_msg_flit[side] && last_msg_count[side] + header_msgs(tx_flit[side])
                  <= HDR_SLOTS) begin
                header_first_misses++;
                fail($sformatf("side %0d: a message flit of %0d went before a data flit with room",
                               side, last_msg_count[side]));
              end
              last_msg_flit[side] = 1'b0;
            end else begin
              last_msg_flit[side]  = (count != 0) && (count <= HDR_SLOTS);
              last_msg_count[side] = count;
              if (last_msg_flit[side]) small_msg_flits++;
            end
          end
        end
        if (tx_valid[side] && tx_fence[side])
          fail($sformatf("side %0d: flit sent while fenced", side));

        // ordered-write reports: the ordered writes of the flit transferred in the cycle before
        // and nothing else
        begin
          automatic logic [FLIT_SLOTS-1:0] expected = '0;
          if (report_due[side]) expected = ordered_slots(report_flit[side]);
          if (ord_sent_valid[side] !== expected)
            fail($sformatf("side %0d: ordered writes reported %b, transferred %b", side,
                           ord_sent_valid[side], expected));
          for (int slot = 0; slot < FLIT_SLOTS; slot++) begin
            if (expected[slot]) begin
              automatic int src = int'(slot_msg(report_flit[side], slot).ord_src);
              if (ord_sent_src[side][slot] !== ORD_SRC_W'(src))
                fail($sformatf("side %0d slot %0d: reported source %0d, flit holds %0d", side, slot,
                               ord_sent_src[side][slot], src));
              if (src < REQ_SRC) ordered_reported[side][src]++;
            end
          end
          if (tx_valid[side] && tx_ready[side]) begin
            if (ordered_held[side] && ordered_slots(tx_flit[side]) != '0) held_reports[side]++;
            ordered_held[side] = 1'b0;
          end else if (tx_valid[side] && ordered_slots(tx_flit[side]) != '0) begin
            ordered_held[side] = 1'b1;
          end
          report_due[side]  = tx_valid[side] && tx_ready[side];
          report_flit[side] = tx_flit[side];
        end

        // deliveries at the unpacker
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (out_req_valid[side][slice] && out_req_ready[side][slice])
            check_msg(side, out_req_msg[side], slice, int'(VC_REQ));
          if (out_snp_valid[side][slice] && out_snp_ready[side][slice])
            check_msg(side, out_snp_msg[side], slice, int'(VC_SNP));
          if (out_rsp_valid[side][slice]) check_msg(side, out_rsp_msg[side], slice, int'(VC_RSP));
          if (out_dat_valid[side][slice] && out_dat_ready[side][slice])
            check_beat(side, out_dat_beat[side], out_dat_grant_tag[side], slice);
        end

        // the sender never has more outstanding than the receiver buffers
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (in_flight[side][vc] > in_flight_peak[vc]) in_flight_peak[vc] = in_flight[side][vc];
          if (sender_credit[side][vc] != 0) credit_seen[side][vc] = 1'b1;
          if (credit_seen[side][vc] && sender_credit[side][vc] == 0) credit_exhausted[vc] = 1'b1;
          if (in_flight[side][vc] > int'(CREDITS[vc]) || in_flight[side][vc] < 0)
            fail($sformatf("side %0d vc %0d: %0d outstanding", side, vc, in_flight[side][vc]));
        end
        if (proto_err[side]) begin
          proto_err_count[side]++;
          if (!expect_errors) fail($sformatf("protocol error at side %0d", side));
        end

        if (data_only && link_up && cycle - up_cycle >= MEASURE_START
            && cycle - up_cycle < MEASURE_END) begin
          measured_flits += int'(stat_flit[side]);
          measured_data_flits += int'(stat_data_flit[side]);
          for (int src = 0; src < DAT_SRC; src++) begin
            if (dat_taken[side][src] && src % 2 == 0) home_beats[side]++;
            if (dat_taken[side][src] && src % 2 == 1) own_beats[side]++;
          end
        end
        if (read_mix && cycle - up_cycle >= MIX_START && cycle - up_cycle < MIX_END) begin
          mix_flits += int'(stat_flit[side]);
          mix_data_flits += int'(stat_data_flit[side]);
        end
      end
    end
  end
  function automatic int outstanding_total();
    int total = 0;
    for (int side = 0; side < SIDES; side++) begin
      for (int vc = 0; vc < MSG_VCS; vc++) begin
        for (int src = 0; src < MAX_SRC; src++) total += sent_msg[side][vc][src].size();
      end
      for (int src = 0; src < DAT_SRC; src++) total += sent_beat[side][src].size();
    end
    return total;
  endfunction

  // progress: any delivery, or nothing left to deliver
  always @(posedge clk) begin
    if (rst_n) begin
      if (outstanding_total() == 0 || delivered != 0) last_progress = cycle;
      delivered = 0;
      if (cycle - last_progress > WATCHDOG)
        $fatal(1, "watchdog: no delivery for %0d cycles", WATCHDOG);
    end
  end
  // verilator lint_on BLKSEQ

  // case 0: unknown opcode, case 1: messages in a data flit body, case 2: more requests than
  // credits, case 3: more beats than credits, case 4: a request beside a CREDIT_GRANT, case 5: a
  // COMP for a home entry, case 6: a beat for a requester snoop entry, case 7: credits returned
  // beyond the buffers, case 8: a tracker reports a message for an idle entry, case 9: read data
  // beat 0 without its GRANT, case 10: a GRANT with beat 1, case 11: a GRANT message announcing
  // data, case 12: a GRANT message without data for a requester entry
  // A dropped message or beat that reached a slice would fail the scoreboard, which holds nothing
  // from side 1 at this point.
  task automatic inject_error_flit(input int error_case);
    acb_flit_t   flit;
    acb_msg_t    msg;
    int unsigned errors_before = proto_err_count[0];
    int unsigned limit = 3;
    flit = '0;
    msg  = random_msg(int'(VC_REQ), 0);
    case (error_case)
      4: begin
        flit.hdr.hdr_valid = 2'b11;
        flit.hdr.hdr_msg[0] = msg;
        flit.hdr.hdr_msg[1] = msg;
        flit.hdr.hdr_msg[1].opcode = OP_CREDIT_GRANT;
        line[1].push_back('{flit: flit, due: cycle});
      end
      5: begin
        flit.hdr.body_valid = 2'b10;
        msg.opcode = OP_COMP;
        msg.txn[TXN_W-1-:2] = UNIT_HT;
        flit.body[MSG_W+:MSG_W] = msg;
        line[1].push_back('{flit: flit, due: cycle});
      end
      6: begin
        flit.hdr.kind = FLIT_DATA;
        flit.hdr.tag = random_beat(0).tag;
        flit.hdr.tag.txn[TXN_W-1-:2] = UNIT_RTS;
        line[1].push_back('{flit: flit, due: cycle});
      end
      7: begin
        if (g_side[0].u_fpk.credit_q[VC_RSP] != LINK_CREDIT_W'(LINK_CREDITS_RSP))
          fail("response credits not full before the excess return");
        flit.hdr.credit.rsp = 3'd1;
        line[1].push_back('{flit: flit, due: cycle});
      end
      8: begin
        @(negedge clk);
        idle_err[0] = 1'b1;
        @(negedge clk);
        idle_err[0] = 1'b0;
      end
      9: begin
        flit.hdr.kind = FLIT_DATA;
        flit.hdr.tag = random_beat(0).tag;
        flit.hdr.tag.txn[TXN_W-1-:2] = UNIT_RT;
        flit.hdr.tag.beat = 1'b0;
        line[1].push_back('{flit: flit, due: cycle});
      end
      10: begin
        flit.hdr.kind = FLIT_DATA;
        flit.hdr.tag = random_beat(0).tag;
        flit.hdr.tag.txn[TXN_W-1-:2] = UNIT_RT;
        flit.hdr.tag.beat = 1'b1;
        flit.hdr.grant.valid = 1'b1;
        flit.hdr.grant.state = ST_S;
        line[1].push_back('{flit: flit, due: cycle});
      end
      11: begin
        flit.hdr.hdr_valid = 2'b10;
        msg.opcode = OP_GRANT;
        msg.data_follows = 1'b1;
        msg.txn[TXN_W-1-:2] = UNIT_RT;
        flit.hdr.hdr_msg[1] = msg;
        line[1].push_back('{flit: flit, due: cycle});
      end
      12: begin
        flit.hdr.body_valid = 2'b01;
        msg.opcode = OP_GRANT;
        msg.state = ST_S;
        msg.txn[TXN_W-1-:2] = UNIT_RT;
        flit.body[0+:MSG_W] = msg;
        line[1].push_back('{flit: flit, due: cycle});
      end
      0: begin
        flit.hdr.hdr_valid = 2'b01;
        flit.hdr.hdr_msg[0] = msg;
        flit.hdr.hdr_msg[0].opcode = acb_opcode_e'(6'h3f);
        line[1].push_back('{flit: flit, due: cycle});
      end
      1: begin
        flit.hdr.kind = FLIT_DATA;
        flit.hdr.body_valid = 2'b01;
        flit.hdr.tag.agent = AGENT_W'(0);
        line[1].push_back('{flit: flit, due: cycle});
      end
      3: begin
        hold_data = 1'b1;
        repeat (4) @(posedge clk);
        flit.hdr.kind      = FLIT_DATA;
        flit.hdr.tag.agent = AGENT_W'(0);
        for (int count = 0; count <= LINK_CREDITS_DAT; count++) begin
          line[1].push_back('{flit: flit, due: cycle});
        end
        repeat (LINK_CREDITS_DAT) @(posedge clk);
      end
      default: begin
        hold_requests = 1'b1;
        repeat (4) @(posedge clk);
        flit.hdr.hdr_valid  = '1;
        flit.hdr.body_valid = '1;
        flit.hdr.hdr_msg    = {msg, msg};
        flit.body           = {msg, msg};
        for (int count = 0; count <= LINK_CREDITS_REQ / FLIT_SLOTS; count++) begin
          line[1].push_back('{flit: flit, due: cycle});
        end
      end
    endcase
    if (error_case <= 3) limit = 20;
    repeat (limit) @(posedge clk);
    if (proto_err_count[0] == errors_before)
      fail($sformatf("error case %0d not reported within %0d cycles", error_case, limit));
    if (error_case == 7 && g_side[0].u_fpk.credit_q[VC_RSP] != LINK_CREDIT_W'(LINK_CREDITS_RSP))
      fail("an excess credit return was counted");
    repeat (20) @(posedge clk);
  endtask

  // sequence
  initial begin
    automatic int unsigned start_delay;
    automatic int unsigned up_delay;
    rst_n               = 1'b0;
    start               = 1'b0;
    link_up             = 1'b0;
    sources_on          = 1'b0;
    expect_errors       = 1'b0;
    hold_requests       = 1'b0;
    hold_data           = 1'b0;
    proto_err_count     = '{default: 0};
    idle_err            = '{default: 1'b0};
    data_only           = 1'b0;
    cycle               = 0;
    errors              = 0;
    measured_flits      = 0;
    measured_data_flits = 0;
    mix_flits           = 0;
    mix_data_flits      = 0;
    read_mix            = 1'b0;
    sparse              = 1'b0;
    last_msg_flit       = '{default: 1'b0};
    last_msg_count      = '{default: 0};
    small_msg_flits     = 0;
    data_flits_with_msgs = 0;
    header_first_misses = 0;
    grant_flits         = 0;
    sequence_number     = 0;
    dat_full_cycles     = 0;
    latency             = '{default: 0};
    home_beats          = '{default: 0};
    own_beats           = '{default: 0};
    weight[0]           = QOS_WEIGHT_W'(1 + $urandom % 15);
    weight[1]           = '0;
    line_last_due       = '{default: 0};
    in_flight           = '{default: 0};
    delivered_total     = '{default: 0};
    in_flight_peak      = '{default: 0};
    credit_seen         = '{default: 1'b0};
    credit_exhausted    = '{default: 1'b0};
    fence_offer         = 1'b0;
    tx_hold             = '{default: 1'b0};
    tx_fence            = '{default: 1'b0};
    ordered_taken       = '{default: 0};
    ordered_reported    = '{default: 0};
    ordered_held        = '{default: 1'b0};
    report_due          = '{default: 1'b0};
    held_reports        = '{default: 0};
    fenced_dropped      = 0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // sources offer traffic before the link is up and before credits are advertised
    start_delay = 20 + $urandom % 100;
    up_delay    = 20 + $urandom % 100;
    @(negedge clk);
    sources_on = 1'b1;
    for (int unsigned wait_cycle = 0; wait_cycle < 250; wait_cycle++) begin
      @(negedge clk);
      if (wait_cycle == start_delay) start = 1'b1;
      if (wait_cycle == up_delay) begin
        link_up  = 1'b1;
        up_cycle = cycle;
      end
    end

    // mixed traffic with stalls, then saturated data with few messages
    while (cycle - up_cycle < MIXED_END) @(posedge clk);
    @(negedge clk);
    data_only = 1'b1;
    while (cycle - up_cycle < MEASURE_END) @(posedge clk);
    @(negedge clk);
    read_mix = 1'b1;
    while (cycle - up_cycle < MIX_END) @(posedge clk);
    @(negedge clk);
    read_mix = 1'b0;
    sparse   = 1'b1;
    while (cycle - up_cycle < SPARSE_END) @(posedge clk);
    @(negedge clk);
    sources_on = 1'b0;
    data_only  = 1'b0;
    sparse     = 1'b0;

    // drain, then every credit must be back at its sender
    while (outstanding_total() != 0 || req_valid != '0 || snp_valid != '0 || rsp_valid != '0
           || dat_valid != '0) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    for (int side = 0; side < SIDES; side++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (in_flight[side][vc] != 0) fail($sformatf("side %0d vc %0d not drained", side, vc));
      end
      for (int vc = 0; vc < MSG_VCS; vc++) begin
        for (int src = 0; src < MAX_SRC; src++) begin
          if (sent_msg[side][vc][src].size() != 0)
            fail($sformatf(
                 "side %0d vc %0d src %0d: %0d messages lost",
                 side,
                 vc,
                 src,
                 sent_msg[side][vc][src].size()
                 ));
        end
      end
      for (int src = 0; src < DAT_SRC; src++) begin
        if (sent_beat[side][src].size() != 0)
          fail($sformatf(
               "side %0d data src %0d: %0d beats lost", side, src, sent_beat[side][src].size()));
      end
    end
    for (int side = 0; side < SIDES; side++) begin
      for (int src = 0; src < REQ_SRC; src++) begin
        if (ordered_reported[side][src] != ordered_taken[side][src])
          fail($sformatf("side %0d src %0d: %0d ordered writes taken, %0d reported", side, src,
                         ordered_taken[side][src], ordered_reported[side][src]));
        if (ordered_taken[side][src] < 100)
          fail($sformatf("side %0d src %0d: too few ordered writes", side, src));
      end
      $display("side %0d: %0d reports of ordered writes after their flit was held", side,
               held_reports[side]);
      if (held_reports[side] == 0)
        fail($sformatf("side %0d: no ordered write held by the link before its report", side));
    end
    if (g_side[0].u_fpk.credit_q[VC_REQ] != LINK_CREDIT_W'(LINK_CREDITS_REQ)
        || g_side[0].u_fpk.credit_q[VC_DAT] != LINK_CREDIT_W'(LINK_CREDITS_DAT)
        || g_side[1].u_fpk.credit_q[VC_RSP] != LINK_CREDIT_W'(LINK_CREDITS_RSP)
        || g_side[1].u_fpk.credit_q[VC_SNP] != LINK_CREDIT_W'(LINK_CREDITS_SNP))
      fail("credits not all returned after drain");

    for (int vc = 0; vc < NUM_VCS; vc++) begin
      $display("vc %0d: %0d delivered, at most %0d of %0d credits in the line and buffer", vc,
               delivered_total[vc], in_flight_peak[vc], CREDITS[vc]);
      if (delivered_total[vc] < 1000) fail($sformatf("too little traffic on vc %0d", vc));
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (!credit_exhausted[vc]) fail($sformatf("vc %0d never ran out of credits", vc));
    end
    $display("data staging full for %0d cycles", dat_full_cycles);
    if (dat_full_cycles == 0) fail("data staging never full");
    if (in_flight_peak[VC_DAT] != int'(LINK_CREDITS_DAT))
      fail("data credits never all held by waiting beats");
    $display("data flits %0d of %0d while data was saturated (%0d.%01d%%)", measured_data_flits,
             measured_flits, measured_data_flits * 100 / measured_flits,
             (measured_data_flits * 1000 / measured_flits) % 10);
    if (measured_data_flits * 100 < DATA_FRACTION_MIN * measured_flits)
      fail("data flit fraction below the bound");
    // saturated beat sources: the home side's share is w/(w+1), a weight of 0 counting as 1
    for (int side = 0; side < SIDES; side++) begin
      automatic int home_weight = (weight[side] == 0) ? 1 : int'(weight[side]);
      automatic int total = int'(home_beats[side] + own_beats[side]);
      automatic int expected = 1000 * home_weight / (home_weight + 1);
      automatic int measured = (total == 0) ? 0 : int'(home_beats[side]) * 1000 / total;
      $display("side %0d weight %0d: home side %0d of %0d beats, %0d per mille, expected %0d",
               side, weight[side], home_beats[side], total, measured, expected);
      if (total < 1000 || measured > expected + 10 * SHARE_TOLERANCE
          || measured + 10 * SHARE_TOLERANCE < expected)
        fail($sformatf("side %0d: weighted beat share off", side));
    end
    $display("data flits %0d of %0d with the read mix (%0d.%01d%%)", mix_data_flits, mix_flits,
             mix_data_flits * 100 / mix_flits, (mix_data_flits * 1000 / mix_flits) % 10);
    if (mix_data_flits * 100 < MIX_FRACTION_MIN * mix_flits)
      fail("data flit fraction with the read mix below the bound");
    $display("sparse data: %0d message flits of at most %0d messages, %0d data flits with messages",
             small_msg_flits, HDR_SLOTS, data_flits_with_msgs);
    $display("sparse data: %0d message flits just before a data flit with room for them",
             header_first_misses);
    if (small_msg_flits == 0 || data_flits_with_msgs == 0)
      fail("sparse data phase packed no small message flit or no data flit with messages");
    $display("%0d flits with a GRANT tag", grant_flits);
    if (grant_flits < 1000) fail("too few GRANT tags on the link");
    // malformed traffic into side 0 must raise a protocol error
    expect_errors = 1'b1;
    for (int error_case = 4; error_case <= 12; error_case++) inject_error_flit(error_case);
    inject_error_flit(0);
    inject_error_flit(1);
    inject_error_flit(2);
    inject_error_flit(3);
    if (proto_err_count[1] != 0) fail("protocol error on the clean side");

    // Side 0 holds a flit of ordered writes when it is fenced. The packer then drops every
    // request it is offered and reports none, the held flit included.
    @(negedge clk);
    fence_offer = 1'b1;
    tx_hold[0]  = 1'b1;
    repeat (FENCE_HOLD) @(negedge clk);
    if (!tx_valid[0] || ordered_slots(tx_flit[0]) == '0)
      fail("no flit of ordered writes held before the fence");
    tx_fence[0] = 1'b1;
    repeat (2) @(negedge clk);
    tx_hold[0] = 1'b0;
    repeat (FENCE_CYCLES) @(negedge clk);
    $display("%0d ordered writes dropped by the fenced packer", fenced_dropped);
    if (fenced_dropped == 0) fail("the fenced packer dropped no ordered write");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS link");
    $finish;
  end

endmodule
