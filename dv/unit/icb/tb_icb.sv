module tb_icb;
  import acb_pkg::*;

  localparam int unsigned NUM_SOCKETS = 4;
  localparam int unsigned NP = NUM_SOCKETS - 1;
  localparam int unsigned DEPTH = 128;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned SENT_PORTS = NP * FLIT_SLOTS;
  localparam int unsigned WINDOW = 32;
  localparam int unsigned ORD_SOURCES = 1 << ORD_SRC_W;
  localparam int unsigned SOURCES = 6;
  localparam int unsigned PER_SOURCE = 300;
  localparam int unsigned WATCHDOG_CYCLES = 5000;
  localparam int unsigned HOME_SOURCES = 4;
  localparam int unsigned HOME_WRITES = 300;
  localparam int unsigned HALF = DEPTH / 2;
  localparam int unsigned WRITERS = 4;
  localparam int unsigned FIRST_WRITER = 50;
  localparam int unsigned FIRST_FENCE = FIRST_WRITER + WRITERS;

  typedef enum int {
    ST_ISSUED,
    ST_ORDER_WAIT,
    ST_ENTRY_WAIT,
    ST_RESEND,
    ST_ACCEPTED,
    ST_COMPLETED
  } item_state_e;

  typedef struct {
    int unsigned stamp;
    logic        fence;
    logic        error;
    int unsigned peer;
    logic [SLICE_W-1:0] slice;
    int unsigned txn;
    item_state_e state;
    logic        granted;
    logic        entry;
    int unsigned due;
    int unsigned slot;
    logic        failed;
  } item_t;

  logic                                     clk;
  logic                                     rst_n;

  logic                                     req_valid;
  logic                                     req_fence;
  logic                                     req_error;
  logic     [    PEER_W-1:0]                req_peer;
  logic     [   SLICE_W-1:0]                req_slice;
  logic     [   AGENT_W-1:0]                req_agent;
  logic     [ ORD_SRC_W-1:0]                req_src;
  logic     [ ORD_SEQ_W-1:0]                req_seq;
  logic     [     TXN_W-1:0]                req_txn;
  logic                                     req_granted;
  logic                                     req_entry_ok;
  logic                                     req_accept;
  logic                                     req_order_retry;
  logic                                     req_entry_retry;
  logic                                     req_stale;
  logic                                     req_hold;
  logic     [    SLOT_W-1:0]                req_slot;
  logic     [ ORD_SEQ_W-1:0]                req_number;
  logic     [NUM_SLICES-1:0][       NP-1:0] can_alloc;
  logic                                     grant_room;
  logic                                     grant_valid;
  logic                                     grant_write;
  logic     [   AGENT_W-1:0]                grant_agent;
  logic     [ ORD_SRC_W-1:0]                grant_src;
  logic     [ ORD_SEQ_W-1:0]                grant_seq;
  logic     [    PEER_W-1:0]                grant_peer;
  logic     [   SLICE_W-1:0]                grant_slice;
  logic                                     grant_entry;
  logic     [   ORD_SOURCES-1:0]            slot_only;
  logic                                     comp_valid;
  logic     [    SLOT_W-1:0]                comp_slot;
  logic                                     comp_error;
  logic     [    SLOT_W-1:0]                lookup_slot;
  logic     [     TXN_W-1:0]                lookup_txn;
  logic     [   AGENT_W-1:0]                lookup_agent;
  logic     [ ORD_SRC_W-1:0]                lookup_src;
  logic     [ ORD_SEQ_W-1:0]                lookup_seq;
  logic     [SENT_PORTS-1:0]                sent_valid;
  logic     [SENT_PORTS-1:0][ORD_SRC_W-1:0] sent_src;
  logic                                     rel_valid;
  acb_msg_t                                 rel_msg;
  logic                                     rel_ready;

  acb_icb #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .DEPTH      (DEPTH),
      .SENT_PORTS (SENT_PORTS)
  ) u_icb (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .req_valid_i      (req_valid),
      .req_fence_i      (req_fence),
      .req_error_i      (req_error),
      .req_peer_i       (req_peer),
      .req_slice_i      (req_slice),
      .req_agent_i      (req_agent),
      .req_src_i        (req_src),
      .req_seq_i        (req_seq),
      .req_txn_i        (req_txn),
      .req_granted_i    (req_granted),
      .req_entry_ok_i   (req_entry_ok),
      .req_accept_o     (req_accept),
      .req_order_retry_o(req_order_retry),
      .req_entry_retry_o(req_entry_retry),
      .req_stale_o      (req_stale),
      .req_hold_o       (req_hold),
      .req_slot_o       (req_slot),
      .req_number_o     (req_number),
      .wait_valid_i     ('0),
      .wait_src_i       ('0),
      .wait_seq_i       ('0),
      .wait_peer_i      ('0),
      .wait_slice_i     ('0),
      .wait_retry_o     (),
      .can_alloc_i      (can_alloc),
      .grant_room_i     (grant_room),
      .grant_valid_o    (grant_valid),
      .grant_write_o    (grant_write),
      .grant_agent_o    (grant_agent),
      .grant_src_o      (grant_src),
      .grant_seq_o      (grant_seq),
      .grant_peer_o     (grant_peer),
      .grant_slice_o    (grant_slice),
      .grant_entry_o    (grant_entry),
      .slot_only_o      (slot_only),
      .comp_valid_i     (comp_valid),
      .comp_slot_i      (comp_slot),
      .comp_error_i     (comp_error),
      .lookup_slot_i    (lookup_slot),
      .lookup_txn_o     (lookup_txn),
      .lookup_agent_o   (lookup_agent),
      .lookup_src_o     (lookup_src),
      .lookup_seq_o     (lookup_seq),
      .sent_valid_i     (sent_valid),
      .sent_src_i       (sent_src),
      .rel_valid_o      (rel_valid),
      .rel_msg_o        (rel_msg),
      .rel_ready_i      (rel_ready),
      .rel_route_err_o  ()
  );

  // home side
  logic [NUM_SLICES-1:0]                home_valid;
  logic [NUM_SLICES-1:0][   PEER_W-1:0] home_peer;
  logic [NUM_SLICES-1:0][ORD_SRC_W-1:0] home_src;
  logic [NUM_SLICES-1:0][ORD_SEQ_W-1:0] home_seq;
  logic [NUM_SLICES-1:0]                home_turn;
  logic [NUM_SLICES-1:0]                home_take;
  logic [NUM_SLICES-1:0]                home_issue;

  acb_icb_home #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .PORTS      (NUM_SLICES)
  ) u_home (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .check_valid_i(home_valid),
      .check_peer_i (home_peer),
      .check_src_i  (home_src),
      .check_seq_i  (home_seq),
      .check_turn_o (home_turn),
      .issue_i      (home_issue)
  );

  // the HN takes a write in turn when it has a credit
  assign home_issue = home_valid & home_turn & home_take;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned idle_cycles;
  int unsigned errors;

  always @(negedge clk) begin
    cycle++;
    idle_cycles++;
    if (idle_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // the sources, as the caching domain sees them
  item_t       items          [SOURCES] [int];
  int unsigned issued         [SOURCES];
  int unsigned expected       [SOURCES];
  int unsigned released       [SOURCES];
  int unsigned number         [SOURCES] [NP];
  int unsigned open_writes    [SOURCES];
  int unsigned open_home      [SOURCES];
  logic        unsent         [SOURCES];
  logic        failed_since   [SOURCES];
  int unsigned next_txn;
  logic        issue_on;
  logic        slow_release;
  logic        directed;
  int unsigned accepted_count;
  int unsigned order_retries;
  int unsigned entry_retries;
  int unsigned grants;
  int unsigned stale_count;
  int unsigned release_count;
  int unsigned home_waits;
  int unsigned slot_waits;
  int unsigned send_waits;
  int unsigned unsent_ends;
  int unsigned bare_grants;
  int unsigned bare_accepts;
  int unsigned bare_retries;
  int unsigned accepted_at    [SOURCES];

  // completions and link sends pending in the trackers
  int unsigned comp_due       [int];
  int unsigned comp_source    [int];
  int unsigned comp_stamp     [int];
  logic        comp_fail      [int];
  int unsigned sent_due       [SOURCES];

  function automatic logic source_done(int s);
    return released[s] == PER_SOURCE;
  endfunction

  // the previous write holds later ones back until it enters the link or nothing is outstanding
  function automatic logic pending(int s);
    return unsent[s] && open_writes[s] != 0;
  endfunction

  // stamps sent and not yet completed to the source
  function automatic int unsigned in_flight(int s);
    return issued[s] - released[s];
  endfunction

  // request presented this cycle
  int   pick_source;
  int   pick_stamp;
  logic pick_stale;

  always @(negedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (!directed) begin
      int candidates[$];
      candidates.delete();

      // new stamps, unless a retried one waits
      for (int s = 0; s < SOURCES; s++) begin
        if (issue_on && !waiting(
                s
            ) && issued[s] < PER_SOURCE && in_flight(
                s
            ) < WINDOW && $urandom % 3 == 0) begin
          item_t item;
          int unsigned kind;
          kind                = $urandom % 20;
          item.stamp          = issued[s];
          item.fence          = (kind < 2);
          item.error          = (kind == 2);
          item.peer           = (kind < 12) ? s % NP : $urandom % NP;
          item.slice          = SLICE_W'($urandom);
          item.txn            = ++next_txn % (1 << TXN_W);
          item.state          = ST_ISSUED;
          item.granted        = 1'b0;
          item.entry          = 1'b0;
          item.due            = cycle + $urandom % 6;
          item.failed         = 1'b0;
          items[s][issued[s]] = item;
          issued[s]++;
        end
      end

      // any stamp whose lane has delivered it, in any order
      for (int s = 0; s < SOURCES; s++) begin
        int stamps[$];
        stamps_of(s, stamps);
        foreach (stamps[i]) begin
          if ((items[s][stamps[i]].state == ST_ISSUED || items[s][stamps[i]].state == ST_RESEND)
              && items[s][stamps[i]].due <= cycle) begin
            candidates.push_back(s * 1024 + stamps[i]);
          end
        end
      end

      req_valid <= 1'b0;
      pick_stale = 1'b0;
      if (candidates.size() != 0 && $urandom % 8 != 0) begin
        int    choice;
        item_t item;
        choice      = candidates[$urandom%candidates.size()];
        pick_source = choice / 1024;
        pick_stamp  = choice % 1024;
        item        = items[pick_source][pick_stamp];
        req_valid    <= 1'b1;
        req_fence    <= item.fence;
        req_error    <= item.error;
        req_peer     <= PEER_W'(item.fence ? 0 : item.peer);
        req_slice    <= item.slice;
        req_agent    <= AGENT_W'(pick_source + 10);
        req_src      <= ORD_SRC_W'(pick_source);
        req_seq      <= ORD_SEQ_W'(item.stamp);
        req_txn      <= TXN_W'(item.txn);
        req_granted  <= item.granted;
        req_entry_ok <= (item.granted && item.entry) || ($urandom % 4 != 0);
      end else if (expected[0] > 2 && issued[0] < PER_SOURCE && $urandom % 50 == 0) begin
        // a repeated stamp from the die
        pick_stale  = 1'b1;
        pick_source = 0;
        req_valid    <= 1'b1;
        req_fence    <= 1'b0;
        req_error    <= 1'b0;
        req_peer     <= '0;
        req_slice    <= '0;
        req_agent    <= AGENT_W'(10);
        req_src      <= '0;
        req_seq      <= ORD_SEQ_W'(expected[0] - 1 - $urandom % 3);
        req_txn      <= '0;
        req_granted  <= 1'b0;
        req_entry_ok <= 1'b1;
      end
    end
  end

  // Answers are combinational, so they are sampled shortly before the rising edge.
  always @(negedge clk) begin
    #3;
    if (rst_n && req_valid && !directed) begin
      int s;
      int stamp;
      s = int'(req_src);
      stamp = pick_stamp;
      if (pick_stale) begin
        if (!req_stale) begin
          fail($sformatf("source %0d: repeated stamp %0d not refused", s, stamp));
        end
        stale_count++;
      end else begin
        int distance;
        distance = (int'(req_seq) - int'(ORD_SEQ_W'(expected[s]))) & 255;
        if (req_stale) begin
          fail($sformatf("source %0d stamp %0d refused as stale", s, stamp));
        end else if (distance != 0 && !req_order_retry) begin
          fail($sformatf("source %0d stamp %0d at distance %0d not retried", s, stamp, distance));
        end else if (items[s][stamp].granted && (req_order_retry
                     || (req_entry_retry && (items[s][stamp].entry || req_entry_ok)))) begin
          fail($sformatf("source %0d stamp %0d retried after its grant", s, stamp));
        end else if (items[s][stamp].granted && !items[s][stamp].entry && !req_entry_ok
                     && !req_entry_retry) begin
          fail($sformatf("source %0d stamp %0d: resend without an entry not entry-retried", s,
                         stamp));
        end
        if (items[s][stamp].granted && !items[s][stamp].entry) begin
          if (req_accept) begin
            bare_accepts++;
          end else if (req_entry_retry) begin
            bare_retries++;
          end
        end
        if (req_accept && items[s][stamp].granted && items[s][stamp].slot != int'(req_slot)) begin
          fail($sformatf("source %0d stamp %0d: accepted in slot %0d, reserved %0d", s, stamp,
                         req_slot, items[s][stamp].slot));
        end
        if (req_accept) begin
          accept(s, stamp);
        end else if (req_order_retry) begin
          items[s][stamp].state = ST_ORDER_WAIT;
          order_retries++;
          if (distance == 0 && !items[s][stamp].fence && !items[s][stamp].error
              && open_writes[s] != 0 && open_home[s] != items[s][stamp].peer) begin
            home_waits++;
          end else if (distance == 0 && !items[s][stamp].fence && !items[s][stamp].error
                       && pending(s) && (cycle - accepted_at[s] >= 16)) begin
            send_waits++;
          end else if (distance == 0) begin
            slot_waits++;
          end
        end else if (req_entry_retry) begin
          if (distance != 0 || items[s][stamp].fence || items[s][stamp].error) begin
            fail($sformatf("source %0d stamp %0d: entry retry out of place", s, stamp));
          end
          if (items[s][stamp].granted && items[s][stamp].slot != int'(req_slot)) begin
            fail($sformatf("source %0d stamp %0d: entry retry gave up slot %0d", s, stamp,
                           items[s][stamp].slot));
          end
          items[s][stamp].state = ST_ENTRY_WAIT;
          items[s][stamp].due   = cycle + 5 + $urandom % 20;
          items[s][stamp].slot  = int'(req_slot);
          entry_retries++;
        end
      end
    end
  end

  task automatic accept(int s, int stamp);
    item_t item;
    item = items[s][stamp];
    idle_cycles = 0;
    accepted_count++;
    if (!item.fence && !item.error) begin
      if (open_writes[s] != 0 && open_home[s] != item.peer) begin
        fail($sformatf(
             "source %0d stamp %0d: write to home %0d while home %0d has writes",
             s,
             stamp,
             item.peer,
             open_home[s]
             ));
      end
      if (pending(s)) begin
        fail($sformatf("source %0d stamp %0d: accepted before its predecessor left", s, stamp));
      end
      if (unsent[s]) begin
        unsent_ends++;
      end
      if (int'(req_number) != (number[s][item.peer] & 255)) begin
        fail($sformatf(
             "source %0d stamp %0d: link number %0d, expected %0d",
             s,
             stamp,
             req_number,
             number[s][item.peer] & 255
             ));
      end
      number[s][item.peer]++;
      open_writes[s]++;
      open_home[s] = item.peer;
      unsent[s] = 1'b1;
      accepted_at[s] = cycle;
      sent_due[s] = cycle + 1 + (($urandom % 8 == 0) ? $urandom % 40 : $urandom % 8);
      comp_due[int'(req_slot)] = cycle + 4 + $urandom % 40;
      comp_fail[int'(req_slot)] = 1'b0;
      // A write to a home fenced before it leaves never enters the link and ends with an error.
      // Any other write completes only after it has entered the link.
      if ($urandom % 12 == 0) begin
        sent_due[s] = '1;
        comp_fail[int'(req_slot)] = 1'b1;
      end else if (comp_due[int'(req_slot)] <= sent_due[s]) begin
        comp_due[int'(req_slot)] = sent_due[s] + 1;
      end
      comp_source[int'(req_slot)] = s;
      comp_stamp[int'(req_slot)] = stamp;
    end
    item.state = item.fence || item.error ? ST_COMPLETED : ST_ACCEPTED;
    item.slot = int'(req_slot);
    items[s][stamp] = item;
    expected[s]++;
  endtask

  // stamps of a source still held by the caching domain
  function automatic void stamps_of(int s, ref int stamps[$]);
    int stamp;
    stamps.delete();
    if (items[s].first(stamp)) begin
      do begin stamps.push_back(stamp);
          end while (items[s].next(stamp));
    end
  endfunction

  // a source sends nothing new while one of its requests waits to be resent
  function automatic logic waiting(int s);
    int stamps[$];
    stamps_of(s, stamps);
    foreach (stamps[i]) begin
      if (items[s][stamps[i]].state inside {ST_ORDER_WAIT, ST_ENTRY_WAIT, ST_RESEND}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // order grants and the port's ordinary grants
  always @(negedge clk) begin
    if (rst_n && !directed) begin
      grant_room <= ($urandom % 5 != 0);
      for (int c = 0; c < NUM_SLICES; c++) begin
        for (int p = 0; p < NP; p++) begin
          can_alloc[c][p] <= ($urandom % 5 != 0);
        end
      end
      for (int s = 0; s < SOURCES; s++) begin
        int stamps[$];
        stamps_of(s, stamps);
        foreach (stamps[i]) begin
          if (items[s][stamps[i]].state == ST_ENTRY_WAIT && items[s][stamps[i]].due <= cycle) begin
            items[s][stamps[i]].state   = ST_RESEND;
            items[s][stamps[i]].granted = 1'b1;
            items[s][stamps[i]].entry   = 1'b1;
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    #3;
    if (rst_n && grant_valid && !directed) begin
      int s;
      int stamp;
      s = int'(grant_src);
      stamp = (s < SOURCES) ? expected[s] : 0;
      grants++;
      idle_cycles = 0;
      if (s >= SOURCES || int'(grant_seq) != (stamp & 255)) begin
        fail($sformatf("order grant for source %0d stamp %0d ahead of %0d", s, grant_seq, stamp));
      end else if (!items[s].exists(stamp) || items[s][stamp].state != ST_ORDER_WAIT) begin
        fail($sformatf("order grant for source %0d stamp %0d that waits for none", s, stamp));
      end else if (grant_agent != AGENT_W'(s + 10)) begin
        fail($sformatf("order grant for source %0d to agent %0d", s, grant_agent));
      end else begin
        item_t item;
        item = items[s][stamp];
        if (grant_write != !(item.fence || item.error)) begin
          fail($sformatf("order grant for source %0d stamp %0d: wrong kind", s, stamp));
        end
        if (grant_write && (int'(grant_peer) != item.peer || grant_slice != item.slice)) begin
          fail($sformatf("order grant for source %0d stamp %0d: wrong home or slice", s, stamp));
        end
        if (grant_write && pending(s)) begin
          fail($sformatf("order grant for source %0d stamp %0d before its predecessor left", s, stamp));
        end
        if (grant_write && open_writes[s] != 0 && open_home[s] != item.peer) begin
          fail($sformatf(
               "order grant for source %0d stamp %0d while another home has writes", s, stamp));
        end
        if (grant_entry != (grant_write && can_alloc[grant_slice][grant_peer])) begin
          fail($sformatf("order grant for source %0d stamp %0d: entry %0b", s, stamp,
                         grant_entry));
        end
        if (grant_write && !grant_entry) begin
          bare_grants++;
        end
        items[s][stamp].state   = ST_RESEND;
        items[s][stamp].granted = 1'b1;
        items[s][stamp].entry   = grant_entry || !grant_write;
        items[s][stamp].due     = cycle + 1 + $urandom % 4;
        items[s][stamp].slot    = int'(u_icb.new_slot);
      end
    end
  end

  // trackers: completions and link sends
  always @(negedge clk) begin
    if (!rst_n) begin
      comp_valid <= 1'b0;
      sent_valid <= '0;
    end else if (!directed) begin
      int ready[$];
      ready.delete();
      comp_valid <= 1'b0;
      foreach (comp_due[slot]) begin
        if (comp_due[slot] <= cycle) begin
          ready.push_back(slot);
        end
      end
      if (ready.size() != 0) begin
        int   slot;
        int   s;
        int   stamp;
        logic error;
        slot  = ready[$urandom%ready.size()];
        s     = comp_source[slot];
        stamp = comp_stamp[slot];
        error = comp_fail[slot] || ($urandom % 10 == 0);
        comp_valid <= 1'b1;
        comp_slot  <= SLOT_W'(slot);
        comp_error <= error;
        items[s][stamp].state  = ST_COMPLETED;
        items[s][stamp].failed = error;
        open_writes[s]--;
        comp_due.delete(slot);
        comp_fail.delete(slot);
      end

      sent_valid <= '0;
      begin
        logic [SENT_PORTS-1:0] used;
        int                    port;
        int                    count;
        used  = '0;
        count = 0;
        for (int s = 0; s < SOURCES && count < SENT_PORTS; s++) begin
          if (unsent[s] && sent_due[s] <= cycle) begin
            port = $urandom % SENT_PORTS;
            while (used[port]) port = (port + 1) % SENT_PORTS;
            used[port] = 1'b1;
            sent_valid[port] <= 1'b1;
            sent_src[port]   <= ORD_SRC_W'(s);
            unsent[s] = 1'b0;
            count++;
          end
        end
      end

      rel_ready   <= slow_release ? ($urandom % 10 == 0) : ($urandom % 4 != 0);
      lookup_slot <= SLOT_W'($urandom);
    end
  end

  // completions returned to the sources
  always @(negedge clk) begin
    #3;
    if (rst_n && rel_valid && rel_ready && !directed) begin
      int s;
      int stamp;
      s = int'(rel_msg.ord_src);
      stamp = int'(rel_msg.ord_seq);
      idle_cycles = 0;
      release_count++;
      if (s >= SOURCES || stamp != (released[s] & 255)) begin
        fail($sformatf(
             "completion of source %0d stamp %0d, expected stamp %0d",
             s,
             stamp,
             (s < SOURCES) ? released[s] & 255 : 0
             ));
      end else begin
        item_t item;
        logic  expect_error;
        item = items[s][released[s]];
        if (item.state != ST_COMPLETED) begin
          fail($sformatf("source %0d stamp %0d completed before its tracker", s, stamp));
        end
        if (item.fence) begin
          expect_error    = failed_since[s];
          failed_since[s] = 1'b0;
        end else begin
          expect_error = item.error || item.failed;
          if (expect_error) begin
            failed_since[s] = 1'b1;
          end
        end
        if (rel_msg.opcode != OP_COMP || !rel_msg.ordered || rel_msg.txn != TXN_W'(item.txn)
            || rel_msg.agent != AGENT_W'(s + 10)
            || (rel_msg.resp == RESP_ERR) != expect_error) begin
          fail($sformatf("source %0d stamp %0d: completion fields", s, stamp));
        end
        items[s].delete(released[s]);
        released[s]++;
      end
    end
  end

  // slot contents for the write's WR_GO
  always @(negedge clk) begin
    if (rst_n && comp_due.exists(int'(lookup_slot))) begin
      int s;
      s = comp_source[int'(lookup_slot)];
      if (lookup_src != ORD_SRC_W'(s)
          || lookup_seq != ORD_SEQ_W'(comp_stamp[int'(lookup_slot)])
          || lookup_txn != TXN_W'(items[s][comp_stamp[int'(lookup_slot)]].txn)) begin
        fail($sformatf("slot %0d holds the wrong write", lookup_slot));
      end
    end
  end

  // writes of each peer and source reach the home in number order, in either slice
  int unsigned home_arrived [        NP] [HOME_SOURCES];
  int unsigned home_released[        NP] [HOME_SOURCES];
  int unsigned home_pool    [NUM_SLICES] [           $];
  int          home_pick    [NUM_SLICES];
  int unsigned home_count;

  always @(negedge clk) begin
    if (!rst_n) begin
      home_valid <= '0;
      home_take  <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        for (int s = 0; s < HOME_SOURCES; s++) begin
          if (home_arrived[p][s] < HOME_WRITES && $urandom % 3 == 0) begin
            home_pool[$urandom%NUM_SLICES].push_back(
                (p * HOME_SOURCES + s) * 1024 + home_arrived[p][s]);
            home_arrived[p][s]++;
          end
        end
      end
      for (int k = 0; k < NUM_SLICES; k++) begin
        home_valid[k] <= 1'b0;
        home_pick[k] = -1;
        if (home_pool[k].size() != 0) begin
          int index;
          int write;
          index        = $urandom % home_pool[k].size();
          write        = home_pool[k][index];
          home_pick[k] = index;
          home_valid[k] <= 1'b1;
          home_peer[k]  <= PEER_W'(write / 1024 / HOME_SOURCES);
          home_src[k]   <= ORD_SRC_W'(write / 1024 % HOME_SOURCES);
          home_seq[k]   <= ORD_SEQ_W'(write % 1024);
        end
      end
      home_take <= NUM_SLICES'($urandom);
    end
  end

  always @(negedge clk) begin
    #3;
    if (rst_n) begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (home_valid[k]) begin
          int p;
          int s;
          p = int'(home_peer[k]);
          s = int'(home_src[k]);
          if (home_turn[k] != (int'(home_seq[k]) == (home_released[p][s] & 255))) begin
            fail($sformatf(
                 "home: peer %0d source %0d number %0d, turn %0b with %0d next",
                 p,
                 s,
                 home_seq[k],
                 home_turn[k],
                 home_released[p][s]
                 ));
          end
        end
      end
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (home_issue[k]) begin
          home_released[int'(home_peer[k])][int'(home_src[k])]++;
          home_count++;
          home_pool[k].delete(home_pick[k]);
          idle_cycles = 0;
        end
      end
    end
  end


  // directed cases, run after the random traffic has drained
  typedef enum int {
    ANS_ACCEPT,
    ANS_ORDER_RETRY,
    ANS_ENTRY_RETRY,
    ANS_STALE,
    ANS_HOLD
  } answer_e;

  typedef struct {
    int unsigned src;
    int unsigned seq;
    logic        write;
    int unsigned peer;
    logic [SLICE_W-1:0] slice;
    logic        entry;
  } grant_t;

  grant_t      seen_grants  [$];
  int unsigned seen_releases[$];
  logic        seen_errors  [$];

  always @(negedge clk) begin
    #3;
    if (rst_n && directed) begin
      if (grant_valid) begin
        seen_grants.push_back('{int'(grant_src), int'(grant_seq), grant_write, int'(grant_peer),
                               grant_slice, grant_entry});
      end
      if (rel_valid && rel_ready) begin
        seen_releases.push_back(int'(rel_msg.ord_src) * 256 + int'(rel_msg.ord_seq));
        seen_errors.push_back(rel_msg.resp == RESP_ERR);
      end
    end
  end

  // Ends the cycle. The single-cycle inputs are cleared just after the rising edge, so that a task
  // driving them at the next falling edge is their only assignment in that time step.
  task automatic tick(int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      req_valid  <= 1'b0;
      comp_valid <= 1'b0;
      sent_valid <= '0;
      @(negedge clk);
    end
  endtask

  // an ordered write presented at admission this cycle, answered before the next edge
  task automatic present(int s, int seq, int peer, logic [SLICE_W-1:0] slice, logic granted, logic entry_ok,
                         logic error, output answer_e answer, output int slot);
    req_valid    <= 1'b1;
    req_fence    <= 1'b0;
    req_error    <= error;
    req_peer     <= PEER_W'(peer);
    req_slice    <= slice;
    req_agent    <= AGENT_W'(s + 10);
    req_src      <= ORD_SRC_W'(s);
    req_seq      <= ORD_SEQ_W'(seq);
    req_txn      <= TXN_W'(s * 256 + seq);
    req_granted  <= granted;
    req_entry_ok <= entry_ok;
    #3;
    slot = int'(req_slot);
    unique case (1'b1)
      req_accept:      answer = ANS_ACCEPT;
      req_order_retry: answer = ANS_ORDER_RETRY;
      req_entry_retry: answer = ANS_ENTRY_RETRY;
      req_stale:       answer = ANS_STALE;
      default:         answer = ANS_HOLD;
    endcase
    tick();
  endtask

  // a lane keeps presenting a held write
  task automatic offer(int s, int seq, int peer, logic [SLICE_W-1:0] slice, logic granted, logic entry_ok,
                       answer_e expected, output int slot, input logic error = 1'b0);
    answer_e answer;
    int      held;
    held = 0;
    do begin
      present(s, seq, peer, slice, granted, entry_ok, error, answer, slot);
      held++;
    end while (answer == ANS_HOLD && held < 40);
    if (answer != expected) begin
      fail($sformatf("directed: source %0d stamp %0d answered %s, expected %s", s, seq,
                     answer.name(), expected.name()));
    end
  endtask

  task automatic complete(int slot, logic error);
    comp_valid <= 1'b1;
    comp_slot  <= SLOT_W'(slot);
    comp_error <= error;
    tick();
  endtask

  task automatic report_sent(int s);
    sent_valid[0] <= 1'b1;
    sent_src[0]   <= ORD_SRC_W'(s);
    tick();
  endtask

  // the next order grant, due within a few cycles
  task automatic expect_grant(int s, int seq, int peer, logic [SLICE_W-1:0] slice, logic entry);
    grant_t grant;
    for (int wait_cycles = 0; wait_cycles < 8 && seen_grants.size() == 0; wait_cycles++) begin
      tick();
    end
    if (seen_grants.size() == 0) begin
      fail($sformatf("directed: no order grant for source %0d stamp %0d", s, seq));
      return;
    end
    grant = seen_grants.pop_front();
    if (grant.src != s || grant.seq != seq || !grant.write || grant.peer != peer
        || grant.slice != slice || grant.entry != entry) begin
      fail($sformatf(
           "directed: order grant source %0d stamp %0d peer %0d slice %0b entry %0b",
           grant.src,
           grant.seq,
           grant.peer,
           grant.slice,
           grant.entry
           ));
    end
  endtask

  task automatic expect_no_grant(int cycles);
    tick(cycles);
    if (seen_grants.size() != 0) begin
      fail($sformatf("directed: order grant for source %0d stamp %0d too early",
                     seen_grants[0].src, seen_grants[0].seq));
      seen_grants.delete();
    end
  endtask

  task automatic expect_releases(int s, int first, int count, logic error_first);
    tick(10);
    for (int k = 0; k < count; k++) begin
      if (seen_releases.size() == 0) begin
        fail($sformatf("directed: source %0d stamp %0d not completed", s, first + k));
        return;
      end
      if (seen_releases[0] != s * 256 + first + k || seen_errors[0] != (error_first && k == 0))
      begin
        fail($sformatf("directed: completion %0d error %0b, expected source %0d stamp %0d",
                       seen_releases[0], seen_errors[0], s, first + k));
      end
      void'(seen_releases.pop_front());
      void'(seen_errors.pop_front());
    end
  endtask

  task automatic run_directed();
    int slot_first;
    int slot_second;
    int slot_kept;
    directed = 1'b1;
    tick();
    grant_room <= 1'b1;
    rel_ready  <= 1'b1;
    can_alloc  <= '1;
    tick();

    // predecessor that never enters the link
    offer(40, 0, 0, 1'b0, 1'b0, 1'b1, ANS_ACCEPT, slot_first);
    offer(40, 1, 0, 1'b0, 1'b0, 1'b1, ANS_ORDER_RETRY, slot_second);
    expect_no_grant(60);
    complete(slot_first, 1'b1);
    expect_grant(40, 1, 0, 1'b0, 1'b1);
    offer(40, 1, 0, 1'b0, 1'b1, 1'b1, ANS_ACCEPT, slot_second);
    complete(slot_second, 1'b0);
    expect_releases(40, 0, 2, 1'b1);

    // records that never drain, then an entry retry and a credit grant
    can_alloc <= '0;
    offer(41, 1, 1, 1'b1, 1'b0, 1'b0, ANS_ORDER_RETRY, slot_second);
    offer(41, 0, 1, 1'b1, 1'b0, 1'b1, ANS_ACCEPT, slot_first);
    expect_no_grant(4);
    report_sent(41);
    expect_grant(41, 1, 1, 1'b1, 1'b0);
    if (slot_only != ORD_SOURCES'(1) << 41) begin
      fail("directed: order grant without an entry not kept as such");
    end
    offer(41, 1, 1, 1'b1, 1'b1, 1'b0, ANS_ENTRY_RETRY, slot_kept);
    if (slot_only != '0 || !u_icb.reserved_q[41]) begin
      fail("directed: entry retry did not keep the slot alone");
    end
    expect_no_grant(30);
    offer(41, 1, 1, 1'b1, 1'b1, 1'b1, ANS_ACCEPT, slot_second);
    if (slot_second != slot_kept) begin
      fail($sformatf("directed: accepted in slot %0d, the entry retry kept %0d", slot_second,
                     slot_kept));
    end
    report_sent(41);
    complete(slot_first, 1'b0);
    complete(slot_second, 1'b0);
    expect_releases(41, 0, 2, 1'b0);

    // entry free again by the resend
    offer(42, 1, 2, 1'b0, 1'b0, 1'b0, ANS_ORDER_RETRY, slot_second);
    offer(42, 0, 2, 1'b0, 1'b0, 1'b1, ANS_ACCEPT, slot_first);
    report_sent(42);
    expect_grant(42, 1, 2, 1'b0, 1'b0);
    offer(42, 1, 2, 1'b0, 1'b1, 1'b1, ANS_ACCEPT, slot_second);
    report_sent(42);
    complete(slot_first, 1'b0);
    complete(slot_second, 1'b0);
    expect_releases(42, 0, 2, 1'b0);

    // home fenced before the resend
    offer(43, 1, 0, 1'b1, 1'b0, 1'b0, ANS_ORDER_RETRY, slot_second);
    offer(43, 0, 0, 1'b1, 1'b0, 1'b1, ANS_ACCEPT, slot_first);
    report_sent(43);
    expect_grant(43, 1, 0, 1'b1, 1'b0);
    offer(43, 1, 0, 1'b1, 1'b1, 1'b0, ANS_ACCEPT, slot_second, 1'b1);
    complete(slot_first, 1'b0);
    tick(10);
    if (seen_releases.size() != 2 || seen_errors[0] || !seen_errors[1]) begin
      fail("directed: completions of the write to a fenced home");
    end
    seen_releases.delete();
    seen_errors.delete();

    // grant with an entry
    can_alloc <= '1;
    offer(44, 1, 1, 1'b0, 1'b0, 1'b0, ANS_ORDER_RETRY, slot_second);
    offer(44, 0, 1, 1'b0, 1'b0, 1'b1, ANS_ACCEPT, slot_first);
    report_sent(44);
    expect_grant(44, 1, 1, 1'b0, 1'b1);
    if (slot_only != '0) begin
      fail("directed: order grant with an entry taken as slot only");
    end
    offer(44, 1, 1, 1'b0, 1'b1, 1'b1, ANS_ACCEPT, slot_second);
    report_sent(44);
    complete(slot_first, 1'b0);
    complete(slot_second, 1'b0);
    expect_releases(44, 0, 2, 1'b0);
    tick(5);
  endtask

  // a FENCE of a new source and a completion in the same cycle
  task automatic fence_with_completion(int s, int completed, output int slot);
    comp_valid   <= 1'b1;
    comp_slot    <= SLOT_W'(completed);
    comp_error   <= 1'b0;
    req_valid    <= 1'b1;
    req_fence    <= 1'b1;
    req_error    <= 1'b0;
    req_peer     <= '0;
    req_slice    <= 1'b0;
    req_agent    <= AGENT_W'(s + 10);
    req_src      <= ORD_SRC_W'(s);
    req_seq      <= '0;
    req_txn      <= TXN_W'(s * 256);
    req_granted  <= 1'b0;
    req_entry_ok <= 1'b1;
    #3;
    slot = int'(req_slot);
    if (!req_accept) begin
      fail($sformatf("directed: FENCE of source %0d not accepted", s));
    end
    tick();
  endtask

  // A reset comes first because the case needs both halves ready before any release.
  task automatic run_halves();
    int slot;
    int next_stamp[WRITERS];
    rel_ready <= 1'b0;
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick();
    seen_releases.delete();
    seen_errors.delete();

    // lower half held by writes
    for (int stamp = 0; stamp < HALF / WRITERS; stamp++) begin
      for (int w = 0; w < WRITERS; w++) begin
        offer(FIRST_WRITER + w, stamp, w % NP, 1'b0, 1'b0, 1'b1, ANS_ACCEPT, slot);
        if (slot != stamp * WRITERS + w) begin
          fail($sformatf("directed: write %0d of source %0d in slot %0d", stamp,
                         FIRST_WRITER + w, slot));
        end
        report_sent(FIRST_WRITER + w);
      end
    end

    // both halves ready in one cycle, then more heads while the die waits
    for (int w = 0; w < WRITERS; w++) begin
      fence_with_completion(FIRST_FENCE + w, w, slot);
      if (slot != HALF + w) begin
        fail($sformatf("directed: FENCE of source %0d in slot %0d", FIRST_FENCE + w, slot));
      end
    end
    rel_ready <= 1'b1;
    tick(20);

    // upper half first, then in turn
    if (seen_releases.size() != 2 * WRITERS) begin
      fail($sformatf("directed: %0d completions of the two halves", seen_releases.size()));
    end else if (seen_releases[0] != FIRST_FENCE * 256 || seen_releases[1] != FIRST_WRITER * 256)
    begin
      fail($sformatf("directed: first completions %0d and %0d, expected the FENCE's first",
                     seen_releases[0], seen_releases[1]));
    end
    foreach (seen_releases[k]) begin
      if ((seen_releases[k] / 256 >= FIRST_FENCE) != (k % 2 == 0)) begin
        fail($sformatf("directed: completion %0d out of turn at position %0d", seen_releases[k],
                       k));
      end
    end
    seen_releases.delete();
    seen_errors.delete();

    // drain the writes
    for (int slot_left = WRITERS; slot_left < HALF; slot_left++) begin
      complete(slot_left, 1'b0);
    end
    tick(20);
    for (int w = 0; w < WRITERS; w++) begin
      next_stamp[w] = 1;
    end
    foreach (seen_releases[k]) begin
      int w;
      w = seen_releases[k] / 256 - FIRST_WRITER;
      if (w < 0 || w >= WRITERS || seen_releases[k] % 256 != next_stamp[w]) begin
        fail($sformatf("directed: completion %0d out of stamp order", seen_releases[k]));
      end else begin
        next_stamp[w]++;
      end
    end
    if (seen_releases.size() != HALF - WRITERS) begin
      fail($sformatf("directed: %0d writes completed, expected %0d", seen_releases.size(),
                     HALF - WRITERS));
    end
    seen_releases.delete();
    seen_errors.delete();
    tick(5);
  endtask

  initial begin
    rst_n        = 1'b0;
    directed     = 1'b0;
    issue_on     = 1'b0;
    slow_release = 1'b0;
    cycle        = 0;
    errors       = 0;
    idle_cycles  = 0;
    next_txn     = 0;
    home_count   = 0;
    for (int p = 0; p < NP; p++) begin
      for (int s = 0; s < HOME_SOURCES; s++) begin
        home_arrived[p][s]  = 0;
        home_released[p][s] = 0;
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      issued[s]       = 0;
      expected[s]     = 0;
      released[s]     = 0;
      open_writes[s]  = 0;
      open_home[s]    = 0;
      unsent[s]       = 1'b0;
      failed_since[s] = 1'b0;
      for (int p = 0; p < NP; p++) begin
        number[s][p] = 0;
      end
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    issue_on = 1'b1;

    // a slow die fills the slots
    repeat (2000) @(negedge clk);
    slow_release = 1'b1;
    repeat (1500) @(negedge clk);
    slow_release = 1'b0;

    while (release_count < SOURCES * PER_SOURCE || home_count < NP * HOME_SOURCES * HOME_WRITES) begin
      @(negedge clk);
    end
    repeat (50) @(negedge clk);
    run_directed();
    run_halves();

    $display("icb: %0d accepted, %0d order retries (%0d for another home), %0d entry retries",
             accepted_count, order_retries, home_waits, entry_retries);
    $display("icb: %0d order grants, %0d stale stamps, %0d completions, %0d waits for a slot",
             grants, stale_count, release_count, slot_waits);
    $display("icb: %0d writes released to the HN in number order", home_count);
    $display("icb: %0d writes retried behind a predecessor that had not left", send_waits);
    $display("icb: %0d writes accepted after a predecessor that never left had completed",
             unsent_ends);
    $display("icb: %0d order grants without an entry, then %0d accepted and %0d entry-retried",
             bare_grants, bare_accepts, bare_retries);
    if (order_retries == 0 || entry_retries == 0 || grants == 0 || stale_count == 0
        || home_waits == 0 || slot_waits == 0 || send_waits == 0 || unsent_ends == 0
        || bare_grants == 0 || bare_accepts == 0 || bare_retries == 0) begin
      fail("a case was never reached");
    end
    if (u_icb.listed_q != '0 || u_icb.reserved_q != '0 || slot_only != '0
        || u_icb.slot_used != '0) begin
      fail("commit buffer not empty after the drain");
    end
    if (errors == 0) begin
      $display("PASS icb");
    end else begin
      $fatal(1, "icb: %0d errors", errors);
    end
    $finish;
  end

endmodule
