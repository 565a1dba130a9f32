module acb_regs
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned HT_DEPTH = DEF_HT_DEPTH,
    parameter int unsigned RT_DEPTH = DEF_RT_DEPTH,
    parameter int unsigned SF_ENTRIES = DEF_SF_ENTRIES,
    parameter int unsigned SF_WAYS = DEF_SF_WAYS,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic                clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [SOCKET_W-1:0] socket_id_i,
    input logic                ready_i,

    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    // verilator lint_off UNUSEDSIGNAL
    // protection attributes carry no meaning here
    input  logic [             2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output acb_route_range_t [ROUTE_RANGES-1:0]                   route_range_o,
    output logic             [ ROUTE_INTLV-1:0][    SOCKET_W-1:0] route_intlv_o,
    output logic             [             5:0]                   route_shift_o,
    output acb_quota_t       [          NP-1:0]                   ht_quota_o,
    output acb_quota_t       [          NP-1:0]                   rt_quota_o,
    output logic             [          NP-1:0][QOS_WEIGHT_W-1:0] weight_o,
    output logic                                                  recovery_done_o,

    // event counters
    input  logic [NP-1:0] stat_flit_i,
    input  logic [NP-1:0] stat_data_flit_i,
    input  logic          route_err_i,
    output logic          irq_o
);

  `include "acb_assert.svh"

  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned PEER_SEL_W = 3;

  // register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ROUTE_SHIFT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ROUTE_INTLV = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_ROUTE_ERRS = 12'h330;
  localparam logic [5:0] PAGE_RANGE = 6'h04;
  localparam logic [5:0] PAGE_QUOTA = 6'h08;
  localparam logic [5:0] PAGE_WEIGHT = 6'h09;
  localparam logic [5:0] PAGE_FLITS = 6'h0C;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h0ACB_0001;
  localparam int unsigned MAX_SHIFT = 36;

  // quota defaults, per slice
  localparam int unsigned HT_LIMIT = HT_DEPTH / 2;
  localparam int unsigned RT_LIMIT = RT_DEPTH / 2;
  localparam int unsigned HT_FLOOR = HT_LIMIT / (2 * NP);
  localparam int unsigned RT_FLOOR = RT_LIMIT / (2 * NP);
  localparam int unsigned HT_CAP = HT_LIMIT - (NP - 1) * HT_FLOOR;
  localparam int unsigned RT_CAP = RT_LIMIT - (NP - 1) * RT_FLOOR;
  localparam int unsigned FLOOR_SUM_W = QOS_CNT_W + 2;

  localparam logic [DATA_W-1:0] CONFIG_VALUE = {
    3'($clog2(SF_WAYS) - 2),
    5'($clog2(SF_ENTRIES)),
    2'b0,
    6'(RT_DEPTH / 32),
    2'b0,
    6'(HT_DEPTH / 32),
    2'b0,
    2'b0,
    1'b0,
    3'(NUM_SOCKETS)
  };

  typedef struct packed {
    logic [PAGE_W-1:0]   base;
    logic [PAGE_W-1:0]   limit;
    logic                valid;
    logic                device;
    logic [SOCKET_W-1:0] home;
  } range_reg_t;

  // apb handshake
  logic                                            access;
  logic                                            respond;
  logic                                            pready_q;
  logic       [      DATA_W-1:0]                   prdata_q;
  logic                                            pslverr_q;

  // decode
  logic                                            mapped;
  logic                                            writable;
  logic                                            refused;
  logic       [      DATA_W-1:0]                   read_value;
  logic       [      DATA_W-1:0]                   byte_mask;
  logic       [      DATA_W-1:0]                   write_value;
  logic       [             5:0]                   page;
  logic       [             2:0]                   range_index;
  logic       [             1:0]                   range_word;
  logic       [  PEER_SEL_W-1:0]                   quota_peer;
  logic                                            quota_is_rt;
  logic       [  PEER_SEL_W-1:0]                   weight_peer;
  logic       [  PEER_SEL_W-1:0]                   flits_peer;
  logic                                            flits_is_data;
  logic                                            sel_ctrl;
  logic                                            sel_shift;
  logic                                            sel_intlv;
  logic                                            sel_range;
  logic                                            sel_quota;
  logic                                            sel_weight;
  logic                                            quota_bad;
  logic                                            intlv_bad;

  // state
  range_reg_t [ROUTE_RANGES-1:0]                   range_q;
  logic       [ ROUTE_INTLV-1:0][    SOCKET_W-1:0] intlv_q;
  logic       [             5:0]                   shift_q;
  acb_quota_t [          NP-1:0]                   ht_quota_q;
  acb_quota_t [          NP-1:0]                   rt_quota_q;
  logic       [          NP-1:0][QOS_WEIGHT_W-1:0] weight_q;
  logic                                            recovery_done_q;
  logic       [          NP-1:0][      DATA_W-1:0] flits_q;
  logic       [          NP-1:0][      DATA_W-1:0] data_flits_q;
  logic       [      DATA_W-1:0]                   route_errs_q;

  assign access        = psel_i && penable_i;
  assign respond       = access && ready_i && !pready_q;

  assign page          = paddr_i[APB_ADDR_W-1:6];
  assign range_index   = paddr_i[6:4];
  assign range_word    = paddr_i[3:2];
  assign quota_peer    = paddr_i[5:3];
  assign quota_is_rt   = paddr_i[2];
  assign weight_peer   = {1'b0, paddr_i[3:2]};
  assign flits_peer    = paddr_i[5:3];
  assign flits_is_data = paddr_i[2];

  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  // read side and address map
  always_comb begin
    mapped     = 1'b0;
    writable   = 1'b0;
    read_value = '0;
    sel_ctrl   = 1'b0;
    sel_shift  = 1'b0;
    sel_intlv  = 1'b0;
    sel_range  = 1'b0;
    sel_quota  = 1'b0;
    sel_weight = 1'b0;

    if (paddr_i[1:0] == 2'b00) begin
      case (page)
        6'h00: begin
          case (paddr_i)
            ADDR_ID: begin
              mapped     = 1'b1;
              read_value = ID_VALUE;
            end
            ADDR_CONFIG: begin
              mapped          = 1'b1;
              read_value      = CONFIG_VALUE;
              read_value[5:4] = socket_id_i;
            end
            ADDR_STATUS: begin
              mapped     = 1'b1;
              read_value = {30'b0, recovery_done_q, ready_i};
            end
            ADDR_CTRL: begin
              mapped     = 1'b1;
              writable   = 1'b1;
              sel_ctrl   = 1'b1;
              read_value = {31'b0, recovery_done_q};
            end
            ADDR_ROUTE_SHIFT: begin
              mapped     = 1'b1;
              writable   = 1'b1;
              sel_shift  = 1'b1;
              read_value = {26'b0, shift_q};
            end
            ADDR_ROUTE_INTLV: begin
              mapped     = 1'b1;
              writable   = 1'b1;
              sel_intlv  = 1'b1;
              read_value = DATA_W'(intlv_q);
            end
            default: begin
            end
          endcase
        end
        PAGE_RANGE, PAGE_RANGE + 6'h01: begin
          mapped    = 1'b1;
          writable  = 1'b1;
          sel_range = 1'b1;
          case (range_word)
            2'd0: read_value = range_q[range_index].base[31:0];
            2'd1: read_value = range_q[range_index].limit[31:0];
            2'd2: begin
              read_value[1:0] = range_q[range_index].base[PAGE_W-1:32];
              read_value[9:8] = range_q[range_index].limit[PAGE_W-1:32];
            end
            default: begin
              read_value[0]   = range_q[range_index].valid;
              read_value[1]   = range_q[range_index].device;
              read_value[5:4] = range_q[range_index].home;
            end
          endcase
        end
        PAGE_QUOTA: begin
          if (32'(quota_peer) < NP) begin
            mapped    = 1'b1;
            writable  = 1'b1;
            sel_quota = 1'b1;
            if (quota_is_rt) begin
              read_value[8:0]   = rt_quota_q[quota_peer].floor;
              read_value[24:16] = rt_quota_q[quota_peer].cap;
            end else begin
              read_value[8:0]   = ht_quota_q[quota_peer].floor;
              read_value[24:16] = ht_quota_q[quota_peer].cap;
            end
          end
        end
        PAGE_WEIGHT: begin
          if ((paddr_i[5:4] == 2'b00) && (32'(weight_peer) < NP)) begin
            mapped     = 1'b1;
            writable   = 1'b1;
            sel_weight = 1'b1;
            for (int unsigned p = 0; p < NP; p++) begin
              if (weight_peer == p[PEER_SEL_W-1:0]) begin
                read_value = DATA_W'(weight_q[p]);
              end
            end
          end
        end
        PAGE_FLITS: begin
          if (32'(flits_peer) < NP) begin
            mapped     = 1'b1;
            read_value = flits_is_data ? data_flits_q[flits_peer] : flits_q[flits_peer];
          end else if (paddr_i == ADDR_ROUTE_ERRS) begin
            mapped     = 1'b1;
            read_value = route_errs_q;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign write_value = (read_value & ~byte_mask) | (pwdata_i & byte_mask);

  // legality of the merged value
  always_comb begin
    logic [  QOS_CNT_W-1:0] new_floor;
    logic [  QOS_CNT_W-1:0] new_cap;
    logic [FLOOR_SUM_W-1:0] floor_sum;
    logic [  QOS_CNT_W-1:0] limit;

    new_floor = write_value[8:0];
    new_cap   = write_value[24:16];
    limit     = quota_is_rt ? QOS_CNT_W'(RT_LIMIT) : QOS_CNT_W'(HT_LIMIT);
    floor_sum = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (p[PEER_SEL_W-1:0] == quota_peer) begin
        floor_sum = floor_sum + FLOOR_SUM_W'(new_floor);
      end else if (quota_is_rt) begin
        floor_sum = floor_sum + FLOOR_SUM_W'(rt_quota_q[p].floor);
      end else begin
        floor_sum = floor_sum + FLOOR_SUM_W'(ht_quota_q[p].floor);
      end
    end
    quota_bad = (new_cap < new_floor) || (new_cap > limit) || (floor_sum > FLOOR_SUM_W'(limit));

    intlv_bad = 1'b0;
    for (int unsigned i = 0; i < ROUTE_INTLV; i++) begin
      if (32'(write_value[2*i+:2]) >= NUM_SOCKETS) begin
        intlv_bad = 1'b1;
      end
    end
  end

  always_comb begin
    refused = 1'b0;
    if (pwrite_i) begin
      refused = !writable
             || (sel_shift && (32'(write_value[5:0]) > MAX_SHIFT))
             || (sel_intlv && intlv_bad)
             || (sel_quota && quota_bad);
    end
  end

  // response, one wait state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= respond;
      if (respond) begin
        prdata_q  <= pwrite_i ? '0 : read_value;
        pslverr_q <= !mapped || refused;
      end
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pready_q && pslverr_q;

  // configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q         <= '0;
      shift_q         <= '0;
      recovery_done_q <= 1'b0;
      for (int unsigned i = 0; i < ROUTE_INTLV; i++) begin
        intlv_q[i] <= SOCKET_W'(i % NUM_SOCKETS);
      end
      for (int unsigned p = 0; p < NP; p++) begin
        ht_quota_q[p].floor <= QOS_CNT_W'(HT_FLOOR);
        ht_quota_q[p].cap   <= QOS_CNT_W'(HT_CAP);
        rt_quota_q[p].floor <= QOS_CNT_W'(RT_FLOOR);
        rt_quota_q[p].cap   <= QOS_CNT_W'(RT_CAP);
        weight_q[p]         <= QOS_WEIGHT_W'(1);
      end
    end else if (respond && pwrite_i && mapped && !refused) begin
      if (sel_ctrl) begin
        recovery_done_q <= write_value[0];
      end
      if (sel_shift) begin
        shift_q <= write_value[5:0];
      end
      if (sel_intlv) begin
        intlv_q <= (ROUTE_INTLV * SOCKET_W)'(write_value);
      end
      if (sel_range) begin
        case (range_word)
          2'd0: range_q[range_index].base[31:0] <= write_value;
          2'd1: range_q[range_index].limit[31:0] <= write_value;
          2'd2: begin
            range_q[range_index].base[PAGE_W-1:32]  <= write_value[1:0];
            range_q[range_index].limit[PAGE_W-1:32] <= write_value[9:8];
          end
          default: begin
            range_q[range_index].valid  <= write_value[0];
            range_q[range_index].device <= write_value[1];
            range_q[range_index].home   <= write_value[5:4];
          end
        endcase
      end
      if (sel_quota && quota_is_rt) begin
        rt_quota_q[quota_peer].floor <= write_value[8:0];
        rt_quota_q[quota_peer].cap   <= write_value[24:16];
      end
      if (sel_quota && !quota_is_rt) begin
        ht_quota_q[quota_peer].floor <= write_value[8:0];
        ht_quota_q[quota_peer].cap   <= write_value[24:16];
      end
      for (int unsigned p = 0; p < NP; p++) begin
        if (sel_weight && (weight_peer == p[PEER_SEL_W-1:0])) begin
          weight_q[p] <= write_value[QOS_WEIGHT_W-1:0];
        end
      end
    end
  end

  // event counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flits_q      <= '0;
      data_flits_q <= '0;
      route_errs_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        if (stat_flit_i[p]) begin
          flits_q[p] <= flits_q[p] + 1'b1;
        end
        if (stat_data_flit_i[p]) begin
          data_flits_q[p] <= data_flits_q[p] + 1'b1;
        end
      end
      // saturate so that the interrupt never drops on a wrap
      if (route_err_i && (route_errs_q != '1)) begin
        route_errs_q <= route_errs_q + 1'b1;
      end
    end
  end

  // outputs
  always_comb begin
    for (int unsigned i = 0; i < ROUTE_RANGES; i++) begin
      route_range_o[i].valid  = range_q[i].valid;
      route_range_o[i].device = range_q[i].device;
      route_range_o[i].home   = range_q[i].home;
      route_range_o[i].base   = range_q[i].base;
      route_range_o[i].limit  = range_q[i].limit;
    end
  end

  assign route_intlv_o   = intlv_q;
  assign route_shift_o   = shift_q;
  assign ht_quota_o      = ht_quota_q;
  assign rt_quota_o      = rt_quota_q;
  assign weight_o        = weight_q;
  assign recovery_done_o = recovery_done_q;
  assign irq_o           = (route_errs_q != '0);

`ifndef SYNTHESIS
  `ACB_ASSERT(no_ready_before_sweep, !ready_i |-> !pready_o)
  `ACB_ASSERT(ready_only_in_access, pready_o |-> access)
  `ACB_ASSERT(stable_while_waiting, psel_i && !pready_o |=> psel_i && $stable(paddr_i) && $stable
                                    (pwrite_i))
  `ACB_ASSERT(shift_in_range, 32'(shift_q) <= MAX_SHIFT)

  for (genvar p = 0; p < NP; p++) begin : g_quota_checks
    `ACB_ASSERT(ht_quota_legal,
                ht_quota_q[p].floor <= ht_quota_q[p].cap && 32'(ht_quota_q[p].cap) <= HT_LIMIT)
    `ACB_ASSERT(rt_quota_legal,
                rt_quota_q[p].floor <= rt_quota_q[p].cap && 32'(rt_quota_q[p].cap) <= RT_LIMIT)
  end
`endif

endmodule
