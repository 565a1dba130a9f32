module acb_ht_alloc
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned ENTRIES = 192,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input acb_quota_t [NP-1:0]                   ht_quota_i,
    input logic       [NP-1:0][QOS_WEIGHT_W-1:0] weight_i,

    // one request per cycle, from a link whose peer may take an entry
    input  logic     [NP-1:0]         link_req_valid_i,
    input  acb_msg_t [NP-1:0]         link_req_msg_i,
    input  logic     [NP-1:0][NP-1:0] link_req_hold_set_i,
    output logic     [NP-1:0]         link_req_ready_o,

    input logic [ENTRIES-1:0] idle_i,
    input logic               free_valid_i,
    input logic [ PEER_W-1:0] free_peer_i,

    output logic                   alloc_o,
    output logic     [INDEX_W-1:0] alloc_index_o,
    output logic     [ PEER_W-1:0] alloc_peer_o,
    output acb_msg_t               alloc_msg_o,
    output logic     [     NP-1:0] alloc_hold_set_o,

    // peers holding no more entries than their floor, a cycle late
    output logic [NP-1:0] within_floor_o,

    // the sequencer looks the new entry up in the next cycle
    output logic                   lookup_valid_o,
    output logic [    INDEX_W-1:0] lookup_index_o,
    output logic [LINE_ADDR_W-1:0] lookup_addr_o
);

  `include "acb_assert.svh"

  localparam int unsigned LINK_W = (NP > 1) ? $clog2(NP) : 1;
  // the quota unit's class port is [$clog2(CLASSES)-1:0], two bits wide at one class
  localparam int unsigned CLASS_W = (NP > 1) ? $clog2(NP) : 2;

  logic                                free_found;
  logic [     NP-1:0]                  can_alloc;
  logic [     NP-1:0]                  request;
  logic [     NP-1:0]                  grant;
  logic [ LINK_W-1:0]                  link;
  logic [CLASS_W-1:0]                  alloc_class;
  logic [     NP-1:0][            1:0] freed;
  logic [     NP-1:0][  QOS_CNT_W-1:0] used;
  logic [     NP-1:0]                  within_floor_q;

  // verilator lint_off PINCONNECTEMPTY
  acb_rr_pick #(
      .N(ENTRIES)
  ) u_free_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (idle_i),
      .take_i  (alloc_o),
      .valid_o (free_found),
      .index_o (alloc_index_o),
      .onehot_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // The pool learns of a freed entry a cycle late, which keeps the release scheduler off the
  // path into the registered permission.
  logic              free_valid_q;
  logic [PEER_W-1:0] free_peer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_peer_q  <= '0;
    end else begin
      free_valid_q <= free_valid_i;
      free_peer_q  <= free_peer_i;
    end
  end

  // zero-extended copies, the widths differ only in some builds
  always_comb begin
    alloc_class              = '0;
    alloc_class[LINK_W-1:0]  = link;
    alloc_peer_o             = '0;
    alloc_peer_o[LINK_W-1:0] = link;
    freed                    = '0;
    for (int unsigned peer = 0; peer < NP; peer++) begin
      if (free_valid_q && (free_peer_q == PEER_W'(peer))) begin
        freed[peer] = 2'd1;
      end
    end
  end

  acb_qos #(
      .CLASSES(NP),
      .ENTRIES(ENTRIES),
      .FREE_W (2)
  ) u_qos (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .quota_i      (ht_quota_i),
      .weight_i     (weight_i),
      .request_i    (link_req_valid_i),
      .alloc_valid_i(alloc_o),
      .alloc_class_i(alloc_class),
      .free_count_i (freed),
      .can_alloc_o  (can_alloc),
      .used_o       (used)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      within_floor_q <= '0;
    end else begin
      for (int unsigned peer = 0; peer < NP; peer++) begin
        within_floor_q[peer] <= (used[peer] <= ht_quota_i[peer].floor);
      end
    end
  end

  assign within_floor_o = within_floor_q;

  assign request = link_req_valid_i & can_alloc;

  acb_rr_arb #(
      .N(NP)
  ) u_link_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (request),
      .grant_o      (grant),
      .grant_index_o(link),
      .advance_i    (alloc_o)
  );

  assign alloc_o          = free_found && (request != '0);
  assign link_req_ready_o = grant & {NP{free_found}};

  always_comb begin
    alloc_msg_o      = '0;
    alloc_hold_set_o = '0;
    for (int unsigned peer = 0; peer < NP; peer++) begin
      if (grant[peer]) begin
        alloc_msg_o      = link_req_msg_i[peer];
        alloc_hold_set_o = link_req_hold_set_i[peer];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_o <= 1'b0;
      lookup_index_o <= '0;
      lookup_addr_o  <= '0;
    end else begin
      lookup_valid_o <= alloc_o;
      lookup_index_o <= alloc_index_o;
      lookup_addr_o  <= alloc_msg_o.addr;
    end
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(alloc_from_idle, alloc_o |-> idle_i[alloc_index_o])
  `ACB_ASSERT(ready_onehot, $onehot0(link_req_ready_o))
`endif

endmodule
