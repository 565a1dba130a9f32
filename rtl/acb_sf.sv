module acb_sf
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
    parameter int unsigned SF_WAYS = DEF_SF_WAYS,
    parameter int unsigned VB_DEPTH = SF_VB_DEPTH,
    parameter int unsigned PORTS = 2,
    // port-0 ids that may hold a pin, one per home entry
    parameter int unsigned PIN_IDS = DEF_HT_DEPTH / NUM_SLICES,
    // Ids of evictions on the ports after port 0, EVICT_ID_BASE + k for buffer entry k. The snoop
    // engine numbers its four on-die snoops first.
    parameter int unsigned EVICT_ID_BASE = 4,
    localparam int unsigned VB_W = $clog2(VB_DEPTH)
) (
    input  logic clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic sweep_done_o,

    // peers whose lines are held after a fence, displaced last
    input logic [NUM_SOCKETS-2:0] hold_i,

    // one operation per port per cycle, allocations on port 0 only
    input  logic        [PORTS-1:0]                  req_valid_i,
    output logic        [PORTS-1:0]                  req_ready_o,
    input  acb_sf_op_e  [PORTS-1:0]                  req_op_i,
    input  logic        [PORTS-1:0][LINE_ADDR_W-1:0] req_addr_i,
    input  acb_sf_rec_t [PORTS-1:0]                  req_rec_i,
    input  logic        [PORTS-1:0][    SF_ID_W-1:0] req_id_i,

    // in request order per port, fixed latency
    output logic        [PORTS-1:0]              rsp_valid_o,
    output logic        [PORTS-1:0][SF_ID_W-1:0] rsp_id_o,
    output logic        [PORTS-1:0]              rsp_hit_o,
    output logic        [PORTS-1:0]              rsp_retry_o,
    output acb_sf_rec_t [PORTS-1:0]              rsp_rec_o,

    // a record displaced by an allocation, now held in the victim buffer
    output logic                          evict_valid_o,
    output logic        [LINE_ADDR_W-1:0] evict_addr_o,
    output acb_sf_rec_t                   evict_rec_o,
    output logic        [       VB_W-1:0] evict_vb_index_o,
    output logic        [   VB_DEPTH-1:0] vb_busy_o,
    // the displaced record lists a held peer and takes a place of the held share
    output logic                          evict_held_o
);

  `include "acb_assert.svh"

  localparam int unsigned BANKS = SF_BANKS_PER_SLICE;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SETS = SF_ENTRIES / (SF_BANKS * SF_WAYS);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(SF_WAYS);
  localparam int unsigned TAG_W = LINE_ADDR_W - BANK_W - SET_W;
  localparam int unsigned PLRU_W = SF_WAYS - 1;
  localparam logic [PEERS_MAX-1:0] PEER_MASK = PEERS_MAX'((1 << (NUM_SOCKETS - 1)) - 1);

  typedef struct packed {
    logic [TAG_W-SLICE_W-1:0] tag_high;
    logic [SET_W-1:0] set;
    logic [BANK_W-1:0] bank;
    logic [SLICE_W-1:0] tag_low;
  } line_t;

  typedef struct packed {
    logic             valid;
    logic             pin;
    logic [TAG_W-1:0] tag;
    acb_sf_rec_t      rec;
  } entry_t;

  typedef struct packed {
    logic        valid;
    line_t       addr;
    acb_sf_rec_t rec;
  } vb_entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // sweep
  logic             sweep_done_q;
  logic [SET_W-1:0] sweep_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
      sweep_set_q  <= '0;
    end else if (!sweep_done_q) begin
      sweep_set_q  <= sweep_set_q + 1'b1;
      sweep_done_q <= (sweep_set_q == SET_W'(SETS - 1));
    end
  end

  assign sweep_done_o = sweep_done_q;

  // stage registers of every port, read across ports for forwarding
  logic        [   PORTS-1:0]               s2_valid;
  line_t       [   PORTS-1:0]               s2_addr;
  logic        [   PORTS-1:0]               s3_valid;
  logic        [   PORTS-1:0][  BANK_W-1:0] s3_bank;
  logic        [   PORTS-1:0][   SET_W-1:0] s3_set;
  logic        [   PORTS-1:0]               s3_way_we;
  logic        [   PORTS-1:0][   WAY_W-1:0] s3_way;
  logic        [   PORTS-1:0]               s3_pin_take;
  entry_t      [   PORTS-1:0]               s3_entry;
  logic        [   PORTS-1:0]               s3_plru_we;
  logic        [   PORTS-1:0][  PLRU_W-1:0] s3_plru;
  logic        [   PORTS-1:0]               s3_vb_we;
  logic        [   PORTS-1:0]               s3_vb_insert;
  logic        [   PORTS-1:0]               s3_vb_held;
  logic        [   PORTS-1:0]               s3_vb_write_held;
  logic                                     vb_share_full;
  vb_entry_t   [   PORTS-1:0]               s3_vb_entry;
  logic        [   PORTS-1:0][VB_DEPTH-1:0] s3_vb_hit;
  logic        [   PORTS-1:0]               s3_retry;
  logic        [   PORTS-1:0]               s3_way_write;
  logic        [   PORTS-1:0]               s3_plru_write;
  logic        [   PORTS-1:0]               s3_vb_write;
  logic        [   PORTS-1:0][VB_DEPTH-1:0] s3_vb_target;

  // victim buffer
  logic        [VB_DEPTH-1:0]               vb_valid;
  acb_sf_rec_t [VB_DEPTH-1:0]               vb_rec;
  logic                                     vb_room;
  logic        [    VB_W-1:0]               vb_free_index;
  logic        [VB_DEPTH-1:0]               vb_free_onehot;

  // each bank sees at most one operation per stage, so stage 3 feeds the bank ports by bank
  logic        [   BANKS-1:0]               write_way_en;
  logic        [   BANKS-1:0][   SET_W-1:0] write_set;
  logic        [   BANKS-1:0][   WAY_W-1:0] write_way;
  entry_t      [   BANKS-1:0]               write_entry;
  logic        [   BANKS-1:0]               write_plru_en;
  logic        [   BANKS-1:0][  PLRU_W-1:0] write_plru;
  logic        [   BANKS-1:0]               write_waits;

  always_comb begin
    write_way_en  = '0;
    write_set     = '0;
    write_way     = '0;
    write_entry   = '0;
    write_plru_en = '0;
    write_plru    = '0;
    write_waits   = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (s3_valid[port] && (s3_bank[port] == BANK_W'(bank))) begin
          write_way_en[bank]  = s3_way_write[port];
          write_set[bank]     = s3_set[port];
          write_way[bank]     = s3_way[port];
          write_entry[bank]   = s3_entry[port];
          write_plru_en[bank] = s3_plru_write[port];
          write_plru[bank]    = s3_plru[port];
          write_waits[bank]   = s3_way_we[port] || s3_plru_we[port];
        end
      end
    end
  end

  // stage 0: bank choice, oldest request first
  logic   [PORTS-1:0]              accept;
  line_t  [PORTS-1:0]              req_line;
  logic   [BANKS-1:0]              bank_read;
  logic   [BANKS-1:0][  SET_W-1:0] bank_read_set;
  entry_t [BANKS-1:0][SF_WAYS-1:0] bank_entry;
  logic   [BANKS-1:0][ PLRU_W-1:0] bank_plru;
  logic   [BANKS-1:0]              pending;
  logic   [BANKS-1:0]              bank_busy;
  logic   [BANKS-1:0][  SET_W-1:0] pending_set;
  logic   [BANKS-1:0]              pending_way_en;
  logic   [BANKS-1:0][  WAY_W-1:0] pending_way;
  entry_t [BANKS-1:0]              pending_entry;
  logic   [BANKS-1:0]              pending_plru_en;
  logic   [BANKS-1:0][ PLRU_W-1:0] pending_plru;

  // older_q[a][b] is set when the request of port a is older than that of port b
  logic   [PORTS-1:0][  PORTS-1:0] older_q;
  logic   [PORTS-1:0]              carry;

  // a bank holds back one write behind a read, so it takes no read while a second write arrives
  assign bank_busy = write_waits & pending;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      req_line[port] = line_t'(req_addr_i[port]);
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      req_ready_o[port] = sweep_done_q && !bank_busy[req_line[port].bank];
      for (int unsigned other = 0; other < PORTS; other++) begin
        if ((other != port) && req_valid_i[other] && older_q[other][port]
            && (req_line[other].bank == req_line[port].bank)) begin
          req_ready_o[port] = 1'b0;
        end
      end
    end
  end

  assign accept = req_valid_i & req_ready_o;
  assign carry  = req_valid_i & ~req_ready_o;

  // Set and line matches for the forwarding in stage 1 are taken here, so that stage 1 keeps only
  // the tag compare. The write a bank holds in stage 1 is the one arriving now, if any, because the read
  // of an accepted request keeps the bank from draining it.
  logic [PORTS-1:0][SF_WAYS-1:0] req_pending_way;
  logic [PORTS-1:0]              req_pending_plru;
  logic [PORTS-1:0][  PORTS-1:0] req_write_match;
  logic [PORTS-1:0][  PORTS-1:0] req_write_same;
  logic [PORTS-1:0][  BANKS-1:0] req_bank_onehot;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      logic [BANK_W-1:0] bank;
      logic              match;
      bank = req_line[port].bank;
      req_bank_onehot[port] = BANKS'(1) << bank;
      if (write_way_en[bank] || write_plru_en[bank]) begin
        match = (write_set[bank] == req_line[port].set);
        req_pending_way[port] = SF_WAYS'(match && write_way_en[bank]) << write_way[bank];
        req_pending_plru[port] = match && write_plru_en[bank];
      end else begin
        match = pending[bank] && (pending_set[bank] == req_line[port].set);
        req_pending_way[port] = SF_WAYS'(match && pending_way_en[bank]) << pending_way[bank];
        req_pending_plru[port] = match && pending_plru_en[bank];
      end
      for (int unsigned other = 0; other < PORTS; other++) begin
        req_write_match[port][other] = s2_valid[other]
            && (s2_addr[other].bank == req_line[port].bank)
            && (s2_addr[other].set == req_line[port].set);
        req_write_same[port][other] = (s2_addr[other] == req_line[port]);
      end
    end
  end

  // A waiting request is older than any request that arrives after it. Requests that arrive
  // together go by port number, highest first, which keeps an engine update ahead of a tracker
  // access registered in the same cycle. Reset sets the same order, because requests held through
  // the sweep keep it and would otherwise all be taken to one bank when the sweep ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned other = 0; other < PORTS; other++) begin
          older_q[port][other] <= (port > other);
        end
      end
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned other = 0; other < PORTS; other++) begin
          if (carry[port] && carry[other]) begin
            older_q[port][other] <= older_q[port][other];
          end else if (carry[port] || carry[other]) begin
            older_q[port][other] <= carry[port];
          end else begin
            older_q[port][other] <= (port > other);
          end
        end
      end
    end
  end

  // pin table of the reads on port 0, set by an allocation and cleared by the read's update
  localparam int unsigned PIN_W = (PIN_IDS > 1) ? $clog2(PIN_IDS) : 1;
  // padded to a power of two, and entries past PIN_IDS are never set
  localparam int unsigned PIN_SLOTS = 1 << PIN_W;

  logic [PIN_SLOTS-1:0]             pin_valid_q;
  logic [PIN_SLOTS-1:0][ WAY_W-1:0] pin_way_q;
  logic                           pin_set;
  logic [  PIN_W-1:0]             pin_set_id;
  logic                           pin_clear;
  logic [  PIN_W-1:0]             pin_clear_id;

  logic [  PORTS-1:0][VB_DEPTH-1:0] req_vb_hit;
  logic [  PORTS-1:0]             req_pin;
  logic [  PORTS-1:0][ WAY_W-1:0] req_pin_way;
  logic [  PORTS-1:0]             req_read;

  always_comb begin
    req_pin     = '0;
    req_pin_way = '0;
    if ((req_op_i[0] == SF_OP_UPDATE) && (32'(req_id_i[0]) < PIN_IDS)) begin
      req_pin[0]     = pin_valid_q[PIN_W'(req_id_i[0])];
      req_pin_way[0] = pin_way_q[PIN_W'(req_id_i[0])];
    end
  end

  assign pin_set      = s3_valid[0] && s3_pin_take[0] && !s3_retry[0];
  assign pin_set_id   = PIN_W'(rsp_id_o[0]);
  assign pin_clear    = accept[0] && req_pin[0];
  assign pin_clear_id = PIN_W'(req_id_i[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= '0;
    end else begin
      if (pin_clear) begin
        pin_valid_q[pin_clear_id] <= 1'b0;
      end
      if (pin_set) begin
        pin_valid_q[pin_set_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pin_set) begin
      pin_way_q[pin_set_id] <= s3_way[0];
    end
  end

  // An eviction's lookup and free and a read's update of its pinned way need no way from the RAM,
  // so they leave its cycle to a held write. Both are known from the operation and its id, which
  // keeps the buffer compare off the path into the RAM enable.
  logic [PORTS-1:0] req_evict;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      req_evict[port] = (port != 0) && (32'(req_id_i[port]) >= EVICT_ID_BASE)
                        && (32'(req_id_i[port]) < EVICT_ID_BASE + VB_DEPTH);
      req_read[port] = (req_op_i[port] == SF_OP_ALLOC)
                       || ((req_op_i[port] == SF_OP_LOOKUP) && !req_evict[port])
                       || ((req_op_i[port] == SF_OP_UPDATE) && !req_pin[port]);
    end
  end

  always_comb begin
    bank_read     = '0;
    bank_read_set = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (accept[port] && req_read[port] && (req_line[port].bank == BANK_W'(bank))) begin
          bank_read[bank]     = 1'b1;
          bank_read_set[bank] = req_line[port].set;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    acb_sf_bank #(
        .SETS   (SETS),
        .WAYS   (SF_WAYS),
        .ENTRY_W(ENTRY_W)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .sweep_i          (!sweep_done_q),
        .sweep_set_i      (sweep_set_q),
        .read_i           (bank_read[bank]),
        .read_set_i       (bank_read_set[bank]),
        .read_entry_o     (bank_entry[bank]),
        .read_plru_o      (bank_plru[bank]),
        .write_set_i      (write_set[bank]),
        .write_way_en_i   (write_way_en[bank]),
        .write_way_i      (write_way[bank]),
        .write_entry_i    (write_entry[bank]),
        .write_plru_en_i  (write_plru_en[bank]),
        .write_plru_i     (write_plru[bank]),
        .pending_o        (pending[bank]),
        .pending_set_o    (pending_set[bank]),
        .pending_way_en_o (pending_way_en[bank]),
        .pending_way_o    (pending_way[bank]),
        .pending_entry_o  (pending_entry[bank]),
        .pending_plru_en_o(pending_plru_en[bank]),
        .pending_plru_o   (pending_plru[bank])
    );
  end

  // stage 3 writes, none when an allocation finds no free buffer entry
  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      s3_retry[port]      = s3_valid[port] && s3_vb_insert[port] && !vb_room;
      s3_way_write[port]  = s3_valid[port] && s3_way_we[port] && !s3_retry[port];
      s3_plru_write[port] = s3_valid[port] && s3_plru_we[port] && !s3_retry[port];
      s3_vb_write[port]   = s3_valid[port] && s3_vb_we[port] && !s3_retry[port];
      s3_vb_target[port]  = s3_vb_insert[port] ? vb_free_onehot : s3_vb_hit[port];
    end
  end

  // past the share, a held victim's eviction goes on as if no peer were held
  assign s3_vb_write_held = s3_vb_write & s3_vb_insert & s3_vb_held & {PORTS{!vb_share_full}};

  // the buffer compare of stage 0, one wide compare per entry
  logic        [PORTS-1:0]               vb_insert;
  logic        [PORTS-1:0]               vb_entry_valid;
  line_t       [PORTS-1:0]               vb_entry_addr;
  acb_sf_rec_t [PORTS-1:0]               vb_entry_rec;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      vb_insert[port]      = s3_vb_insert[port];
      vb_entry_valid[port] = s3_vb_entry[port].valid;
      vb_entry_addr[port]  = s3_vb_entry[port].addr;
      vb_entry_rec[port]   = s3_vb_entry[port].rec;
    end
  end

  acb_sf_vb #(
      .DEPTH(VB_DEPTH),
      .PORTS(PORTS)
  ) u_vb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (s3_vb_write),
      .write_insert_i(vb_insert),
      .write_target_i(s3_vb_target),
      .write_valid_i (vb_entry_valid),
      .write_addr_i  (vb_entry_addr),
      .write_rec_i   (vb_entry_rec),
      .write_held_i  (s3_vb_write_held),
      .lookup_addr_i (req_line),
      .lookup_hit_o  (req_vb_hit),
      .room_o        (vb_room),
      .free_index_o  (vb_free_index),
      .free_onehot_o (vb_free_onehot),
      .valid_o       (vb_valid),
      .rec_o         (vb_rec),
      .share_full_o  (vb_share_full)
  );

  // stages 1 to 3 of every port
  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    acb_sf_port #(
        .SF_ENTRIES(SF_ENTRIES),
        .SF_WAYS   (SF_WAYS),
        .VB_DEPTH  (VB_DEPTH),
        .PORTS     (PORTS),
        .PORT      (port),
        .PIN_IDS   (PIN_IDS)
    ) u_port (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .hold_i            (PEERS_MAX'(hold_i)),
        .accept_i          (accept[port]),
        .req_op_i          (req_op_i[port]),
        .req_read_i        (req_read[port]),
        .req_pin_i         (req_pin[port]),
        .req_pin_way_i     (req_pin_way[port]),
        .req_addr_i        (req_addr_i[port]),
        .req_rec_i         (req_rec_i[port]),
        .req_id_i          (req_id_i[port]),
        .req_bank_onehot_i (req_bank_onehot[port]),
        .req_pending_way_i (req_pending_way[port]),
        .req_pending_plru_i(req_pending_plru[port]),
        .req_write_match_i (req_write_match[port]),
        .req_write_same_i  (req_write_same[port]),
        .req_vb_hit_i      (req_vb_hit[port]),
        .bank_entry_i      (bank_entry),
        .bank_plru_i       (bank_plru),
        .pending_entry_i   (pending_entry),
        .pending_plru_i    (pending_plru),
        .s2_valid_i        (s2_valid),
        .s2_addr_i         (s2_addr),
        .s3_way_write_i    (s3_way_write),
        .s3_way_i          (s3_way),
        .s3_entry_i        (s3_entry),
        .s3_plru_write_i   (s3_plru_write),
        .s3_plru_i         (s3_plru),
        .s3_vb_write_i     (s3_vb_write),
        .s3_vb_insert_i    (s3_vb_insert),
        .s3_vb_entry_i     (s3_vb_entry),
        .s3_vb_target_i    (s3_vb_target),
        .vb_rec_i          (vb_rec),
        .s2_valid_o        (s2_valid[port]),
        .s2_addr_o         (s2_addr[port]),
        .s3_valid_o        (s3_valid[port]),
        .s3_bank_o         (s3_bank[port]),
        .s3_set_o          (s3_set[port]),
        .s3_way_we_o       (s3_way_we[port]),
        .s3_way_o          (s3_way[port]),
        .s3_pin_take_o     (s3_pin_take[port]),
        .s3_entry_o        (s3_entry[port]),
        .s3_plru_we_o      (s3_plru_we[port]),
        .s3_plru_o         (s3_plru[port]),
        .s3_vb_we_o        (s3_vb_we[port]),
        .s3_vb_insert_o    (s3_vb_insert[port]),
        .s3_vb_held_o      (s3_vb_held[port]),
        .s3_vb_entry_o     (s3_vb_entry[port]),
        .s3_vb_hit_o       (s3_vb_hit[port]),
        .rsp_id_o          (rsp_id_o[port]),
        .rsp_hit_o         (rsp_hit_o[port]),
        .rsp_rec_o         (rsp_rec_o[port])
    );
  end

  // responses three cycles after the request is accepted
  assign rsp_valid_o      = s3_valid;
  assign rsp_retry_o      = s3_retry;

  assign evict_valid_o    = s3_vb_write[0] && s3_vb_insert[0];
  assign evict_addr_o     = s3_vb_entry[0].addr;
  assign evict_rec_o      = s3_vb_entry[0].rec;
  assign evict_vb_index_o = vb_free_index;
  assign vb_busy_o        = vb_valid;
  assign evict_held_o     = s3_vb_write_held[0];

`ifndef SYNTHESIS
  // A bank is busy for at most three cycles in a row and then free for three, and a request
  // waits for at most one older request of every other port.
  localparam int unsigned WAIT_MAX = 2 + PORTS + 3 * ((PORTS - 1) / 3);

  logic bank_clash;
  logic collision;
  int unsigned wait_cycles[PORTS];

  always_comb begin
    bank_clash = 1'b0;
    collision  = 1'b0;
    for (int unsigned first = 0; first < PORTS; first++) begin
      for (int unsigned second = first + 1; second < PORTS; second++) begin
        if (req_line[first].bank == req_line[second].bank) begin
          bank_clash = bank_clash || (accept[first] && accept[second]);
          collision  = collision || (accept[first] && carry[second])
                                 || (carry[first] && accept[second]);
        end
      end
    end
  end

  // wait of a request that is held, counted from its first cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        wait_cycles[port] <= 0;
      end
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        wait_cycles[port] <= (carry[port] && sweep_done_q) ? wait_cycles[port] + 1 : 0;
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : gen_port_check
    `ACB_ASSERT(wait_bounded, wait_cycles[port] <= WAIT_MAX)
    `ACB_ASSERT(
        req_held,
        carry[port] |=> req_valid_i[port] && $stable(req_addr_i[port]) && $stable(req_op_i[port]))
    `ACB_ASSERT(req_op_known,
                req_valid_i[port] |-> ((port == 0) ?
                (req_op_i[port] inside {SF_OP_LOOKUP, SF_OP_ALLOC, SF_OP_UPDATE, SF_OP_VB_FREE}) :
                (req_op_i[port] inside {SF_OP_LOOKUP, SF_OP_UPDATE, SF_OP_VB_FREE})))
    `ACB_ASSERT(update_peers_in_range,
                req_valid_i[port] && (req_op_i[port] == SF_OP_UPDATE)
                |-> (req_rec_i[port].present & ~PEER_MASK) == '0)
  end

  // A read's pin: its id holds one pin at a time, and the read's blind write goes to the way and
  // line that its allocation pinned.
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [SET_W-1:0]  set;
    logic [TAG_W-1:0]  tag;
  } pin_line_t;

  pin_line_t [PIN_SLOTS-1:0] pin_line_q;
  pin_line_t               s3_line;
  logic                    s1_blind_q;
  logic                    s2_blind_q;
  logic                    s3_blind_q;

  assign s3_line = '{bank: s3_bank[0], set: s3_set[0], tag: s3_entry[0].tag};

  always_ff @(posedge clk_i) begin
    if (pin_set) begin
      pin_line_q[pin_set_id] <= s3_line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_blind_q <= 1'b0;
      s2_blind_q <= 1'b0;
      s3_blind_q <= 1'b0;
    end else begin
      s1_blind_q <= pin_clear;
      s2_blind_q <= s1_blind_q;
      s3_blind_q <= s2_blind_q;
    end
  end

  // Pin bits of the ways as stage 3 writes them, and the sweep, which writes every way invalid
  // and unpinned. They are kept through a reset, as the RAMs keep theirs.
  localparam int unsigned PIN_COUNT_W = $clog2(BANKS * SETS * SF_WAYS + 1);

  logic [BANKS-1:0][SETS-1:0][SF_WAYS-1:0] way_pin_q;
  logic [PIN_COUNT_W-1:0]                  way_pins_q;
  logic [PIN_COUNT_W-1:0]                  way_pins_d;
  logic [PIN_COUNT_W-1:0]                  pins_owed;

  always_comb begin
    way_pins_d = way_pins_q;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (s3_way_write[port]) begin
        way_pins_d = way_pins_d + PIN_COUNT_W'(s3_entry[port].pin)
                     - PIN_COUNT_W'(way_pin_q[s3_bank[port]][s3_set[port]][s3_way[port]]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sweep_done_q) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        way_pin_q[bank][sweep_set_q] <= '0;
      end
      way_pins_q <= '0;
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (s3_way_write[port]) begin
          way_pin_q[s3_bank[port]][s3_set[port]][s3_way[port]] <= s3_entry[port].pin;
        end
      end
      way_pins_q <= way_pins_d;
    end
  end

  // pins whose table entry an accepted update has cleared and whose way is not yet written
  assign pins_owed = PIN_COUNT_W'($countones(pin_valid_q)) + PIN_COUNT_W'(s1_blind_q)
                     + PIN_COUNT_W'(s2_blind_q) + PIN_COUNT_W'(s3_blind_q);

  for (genvar port = 0; port < PORTS; port++) begin : gen_pin_check
    `ACB_ASSERT(pin_only_valid, s3_way_write[port] && s3_entry[port].pin |-> s3_entry[port].valid)
    `ACB_ASSERT(
        evict_id_on_own_entry,
        accept[port] && req_evict[port]
        |-> (req_op_i[port] inside {SF_OP_LOOKUP, SF_OP_VB_FREE})
            && (req_vb_hit[port] == (VB_DEPTH'(1) << (32'(req_id_i[port]) - EVICT_ID_BASE))))
  end

  `ACB_ASSERT(pin_on_free_way,
              pin_set |-> !way_pin_q[s3_bank[0]][s3_set[0]][s3_way[0]])
  `ACB_ASSERT(blind_write_on_pinned_way,
              s3_blind_q |-> way_pin_q[s3_bank[0]][s3_set[0]][s3_way[0]])
  // with the two checks above, every pinned way has exactly one pin-table entry
  `ACB_ASSERT(pins_owned, sweep_done_q |-> way_pins_q == pins_owed)
  `ACB_ASSERT(one_read_per_bank, !bank_clash)
  `ACB_ASSERT(pin_per_read,
              accept[0] && (req_op_i[0] == SF_OP_ALLOC) && (32'(req_id_i[0]) < PIN_IDS)
              |-> !pin_valid_q[PIN_W'(req_id_i[0])])
  `ACB_ASSERT(pin_take_by_port_0, (s3_valid & s3_pin_take & ~PORTS'(1)) == '0)
  `ACB_ASSERT(blind_write_on_pin,
              s3_blind_q |-> s3_way_write[0] && !s3_entry[0].pin
                                && (s3_way[0] == pin_way_q[PIN_W'(rsp_id_o[0])]))
  `ACB_ASSERT(blind_write_on_line, s3_blind_q |-> s3_line == pin_line_q[PIN_W'(rsp_id_o[0])])
  `ACB_ASSERT(evict_into_free_entry, evict_valid_o |-> !vb_valid[vb_free_index])
  `ACB_COVER(evict_seen, evict_valid_o)
  `ACB_COVER(retry_seen, s3_retry[0])
  `ACB_COVER(two_banks_at_once, $countones(accept) > 1)
  `ACB_COVER(bank_collision, collision)
`endif

endmodule
