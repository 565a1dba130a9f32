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
    output logic             [   TIMEOUT_W-1:0]                   timeout_snoop_o,
    output logic             [   TIMEOUT_W-1:0]                   timeout_hn_o,
    output logic             [   TIMEOUT_W-1:0]                   timeout_home_o,
    output logic             [   TIMEOUT_W-1:0]                   fifo_wait_o,
    output logic             [   TIMEOUT_W-1:0]                   round_trip_o,
    output logic             [          NP-1:0]                   sw_fence_o,
    input  logic             [          NP-1:0]                   fenced_i,

    // events, registered
    input  acb_stat_t [         NP-1:0] stat_i,
    input  logic      [         NP-1:0] proto_err_i,
    input  logic                        route_err_i,
    input  logic      [ROUTE_ERR_W-1:0] route_err_new_i,
    input  logic      [LINE_ADDR_W-1:0] route_err_addr_i,
    input  logic      [      TXN_W-1:0] route_err_txn_i,
    input  logic      [    AGENT_W-1:0] route_err_agent_i,
    input  logic                        timeout_i,
    input  logic      [     PEER_W-1:0] timeout_peer_i,
    input  logic      [LINE_ADDR_W-1:0] timeout_addr_i,
    input  logic      [      TXN_W-1:0] timeout_txn_i,
    input  logic      [         NP-1:0] link_down_i,
    input  logic      [         NP-1:0] fence_log_i,
    input  logic                        poison_i,
    input  logic      [     PEER_W-1:0] poison_peer_i,
    input  logic      [LINE_ADDR_W-1:0] poison_addr_i,
    input  logic      [         NP-1:0] snp_state_i,
    output logic                        irq_o
);

  `include "acb_assert.svh"

  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned INDEX_W = 3;

  // pages of 64 bytes
  localparam logic [5:0] PAGE_CONTROL = 6'h00;
  localparam logic [5:0] PAGE_ERROR = 6'h01;
  localparam logic [5:0] PAGE_RANGE = 6'h04;
  localparam logic [5:0] PAGE_QUOTA = 6'h08;
  localparam logic [5:0] PAGE_WEIGHT = 6'h09;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h0ACB_0001;

  // quota defaults, per slice
  localparam int unsigned HT_LIMIT = HT_DEPTH / NUM_SLICES;
  localparam int unsigned RT_LIMIT = RT_DEPTH / NUM_SLICES;
  localparam int unsigned HT_FLOOR = HT_LIMIT / (2 * NP);
  localparam int unsigned RT_FLOOR = RT_LIMIT / (2 * NP);
  localparam int unsigned HT_CAP = HT_LIMIT - (NP - 1) * HT_FLOOR;
  localparam int unsigned RT_CAP = RT_LIMIT - (NP - 1) * RT_FLOOR;

  // timeout defaults, in ticks
  localparam logic [TIMEOUT_W-1:0] SNOOP_LIMIT = 16'd16;
  localparam logic [TIMEOUT_W-1:0] HN_LIMIT = 16'd64;
  localparam logic [TIMEOUT_W-1:0] HOME_LIMIT = 16'd1024;
  localparam logic [TIMEOUT_W-1:0] FIFO_WAIT = 16'd64;
  localparam logic [TIMEOUT_W-1:0] ROUND_TRIP = 16'd4;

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

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG,
    REG_STATUS,
    REG_CTRL,
    REG_ROUTE_SHIFT,
    REG_ROUTE_INTLV,
    REG_TIMEOUT_SNOOP,
    REG_TIMEOUT_HN,
    REG_TIMEOUT_HOME,
    REG_TIMEOUT_MARGIN,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_FENCE,
    REG_ERROR_INFO,
    REG_ERROR_ADDR_LO,
    REG_ERROR_ADDR_HI,
    REG_ERROR_TXN,
    REG_ERROR_COUNT,
    REG_RANGE,
    REG_HT_QUOTA,
    REG_RT_QUOTA,
    REG_WEIGHT
  } reg_e;

  typedef struct packed {
    reg_e               target;
    logic [INDEX_W-1:0] index;
    logic [1:0]         word;
  } decode_t;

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
  logic                                            write;
  logic                                            pready_q;
  logic       [      DATA_W-1:0]                   prdata_q;
  logic                                            pslverr_q;

  // decode, registered from the setup phase
  decode_t                                         decode_d;
  decode_t                                         decode_q;
  logic                                            mapped;
  logic                                            writable;
  logic                                            value_bad;
  logic                                            accept;
  logic                                            refused;
  logic       [      DATA_W-1:0]                   read_value;
  logic       [      DATA_W-1:0]                   config_value;
  logic       [      DATA_W-1:0]                   byte_mask;
  logic       [      DATA_W-1:0]                   write_data_q;
  logic       [      STRB_W-1:0]                   write_strobe_q;
  logic       [      DATA_W-1:0]                   write_mask;
  logic       [      DATA_W-1:0]                   write_value;
  logic                                            quota_bad;
  logic                                            intlv_bad;
  logic                                            shift_bad;
  logic                                            snoop_ok;
  logic                                            hn_ok;
  logic                                            home_ok;
  logic                                            margin_ok;

  // configuration
  range_reg_t [ROUTE_RANGES-1:0]                   range_q;
  logic       [ ROUTE_INTLV-1:0][    SOCKET_W-1:0] intlv_q;
  logic       [             5:0]                   shift_q;
  acb_quota_t [          NP-1:0]                   ht_quota_q;
  acb_quota_t [          NP-1:0]                   rt_quota_q;
  logic       [          NP-1:0][QOS_WEIGHT_W-1:0] weight_q;
  logic                                            recovery_done_q;
  logic       [   TIMEOUT_W-1:0]                   snoop_limit_q;
  logic       [   TIMEOUT_W-1:0]                   hn_limit_q;
  logic       [   TIMEOUT_W-1:0]                   home_limit_q;
  logic       [   TIMEOUT_W-1:0]                   fifo_wait_q;
  logic       [   TIMEOUT_W-1:0]                   round_trip_q;

  // counters
  logic                                            counter_hit;
  logic       [      DATA_W-1:0]                   counter_value;

  // error log and interrupts
  logic                                            refused_q;
  logic       [  APB_ADDR_W-1:0]                   refused_addr_q;
  logic       [          NP-1:0]                   sw_fence_q;
  logic                                            log_clear;
  logic       [ ERROR_CODES-1:0]                   irq_clear;
  logic                                            log_valid;
  acb_error_e                                      log_code;
  logic       [      PEER_W-1:0]                   log_peer;
  logic       [ LINE_ADDR_W-1:0]                   log_addr;
  logic       [       TXN_W-1:0]                   log_txn;
  logic       [     AGENT_W-1:0]                   log_agent;
  logic       [      DATA_W-1:0]                   error_count;
  logic       [ ERROR_CODES-1:0]                   irq_status;
  logic       [ ERROR_CODES-1:0]                   irq_enable_q;

  assign access  = psel_i && penable_i;
  assign respond = access && ready_i && !pready_q;
  assign write   = respond && pwrite_i;

  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) begin
      byte_mask[8*b+:8]  = {8{pstrb_i[b]}};
      write_mask[8*b+:8] = {8{write_strobe_q[b]}};
    end
  end

  // Write data is stable from the setup phase on, like the address, so the copy taken in the
  // previous cycle is the data of the access. It keeps the late data inputs off the write enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_data_q   <= '0;
      write_strobe_q <= '0;
    end else begin
      write_data_q   <= pwdata_i;
      write_strobe_q <= pstrb_i;
    end
  end

  // address decode
  always_comb begin
    decode_d      = '0;
    decode_d.word = paddr_i[3:2];

    if (paddr_i[1:0] == 2'b00) begin
      case (paddr_i[APB_ADDR_W-1:6])
        PAGE_CONTROL: begin
          case (paddr_i[5:2])
            4'h0: decode_d.target = REG_ID;
            4'h1: decode_d.target = REG_CONFIG;
            4'h2: decode_d.target = REG_STATUS;
            4'h3: decode_d.target = REG_CTRL;
            4'h4: decode_d.target = REG_ROUTE_SHIFT;
            4'h5: decode_d.target = REG_ROUTE_INTLV;
            4'h8: decode_d.target = REG_TIMEOUT_SNOOP;
            4'h9: decode_d.target = REG_TIMEOUT_HN;
            4'hA: decode_d.target = REG_TIMEOUT_HOME;
            4'hB: decode_d.target = REG_TIMEOUT_MARGIN;
            4'hC: decode_d.target = REG_IRQ_STATUS;
            4'hD: decode_d.target = REG_IRQ_ENABLE;
            4'hE: decode_d.target = REG_FENCE;
            default: begin
            end
          endcase
        end
        PAGE_ERROR: begin
          case (paddr_i[5:2])
            4'h0: decode_d.target = REG_ERROR_INFO;
            4'h1: decode_d.target = REG_ERROR_ADDR_LO;
            4'h2: decode_d.target = REG_ERROR_ADDR_HI;
            4'h3: decode_d.target = REG_ERROR_TXN;
            4'h4: decode_d.target = REG_ERROR_COUNT;
            default: begin
            end
          endcase
        end
        PAGE_RANGE, PAGE_RANGE + 6'h01: begin
          decode_d.target = REG_RANGE;
          decode_d.index  = paddr_i[6:4];
        end
        PAGE_QUOTA: begin
          if (32'(paddr_i[5:3]) < NP) begin
            decode_d.target = paddr_i[2] ? REG_RT_QUOTA : REG_HT_QUOTA;
            decode_d.index  = paddr_i[5:3];
          end
        end
        PAGE_WEIGHT: begin
          if ((paddr_i[5:4] == 2'b00) && (32'(paddr_i[3:2]) < NP)) begin
            decode_d.target = REG_WEIGHT;
            decode_d.index  = {1'b0, paddr_i[3:2]};
          end
        end
        default: begin
        end
      endcase
    end
  end

  // The address is stable from the setup phase on, so the decode of the previous cycle is
  // the decode of the access.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_q <= '0;
    end else begin
      decode_q <= decode_d;
    end
  end

  assign mapped = (decode_q.target != REG_NONE) || counter_hit;

  always_comb begin
    case (decode_q.target)
      REG_CTRL, REG_ROUTE_SHIFT, REG_ROUTE_INTLV, REG_TIMEOUT_SNOOP, REG_TIMEOUT_HN, REG_TIMEOUT_HOME,
      REG_TIMEOUT_MARGIN, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_FENCE, REG_ERROR_INFO, REG_RANGE,
      REG_HT_QUOTA, REG_RT_QUOTA, REG_WEIGHT:
      writable = 1'b1;
      default: writable = 1'b0;
    endcase
  end

  // registers that merge with write data
  always_comb begin
    config_value = '0;
    case (decode_q.target)
      REG_CTRL:           config_value[0] = recovery_done_q;
      REG_ROUTE_SHIFT:    config_value[5:0] = shift_q;
      REG_ROUTE_INTLV:    config_value = DATA_W'(intlv_q);
      REG_TIMEOUT_SNOOP:  config_value[TIMEOUT_W-1:0] = snoop_limit_q;
      REG_TIMEOUT_HN:     config_value[TIMEOUT_W-1:0] = hn_limit_q;
      REG_TIMEOUT_HOME:   config_value[TIMEOUT_W-1:0] = home_limit_q;
      REG_TIMEOUT_MARGIN: config_value = DATA_W'({round_trip_q, fifo_wait_q});
      REG_IRQ_ENABLE:     config_value[ERROR_CODES-1:0] = irq_enable_q;
      REG_RANGE: begin
        for (int unsigned i = 0; i < ROUTE_RANGES; i++) begin
          if (decode_q.index == INDEX_W'(i)) begin
            case (decode_q.word)
              2'd0: config_value = range_q[i].base[31:0];
              2'd1: config_value = range_q[i].limit[31:0];
              2'd2: begin
                config_value[1:0] = range_q[i].base[PAGE_W-1:32];
                config_value[9:8] = range_q[i].limit[PAGE_W-1:32];
              end
              default: begin
                config_value[0]   = range_q[i].valid;
                config_value[1]   = range_q[i].device;
                config_value[5:4] = range_q[i].home;
              end
            endcase
          end
        end
      end
      REG_HT_QUOTA, REG_RT_QUOTA: begin
        for (int unsigned p = 0; p < NP; p++) begin
          if (decode_q.index == INDEX_W'(p)) begin
            if (decode_q.target == REG_RT_QUOTA) begin
              config_value[24:16] = rt_quota_q[p].cap;
              config_value[8:0]   = rt_quota_q[p].floor;
            end else begin
              config_value[24:16] = ht_quota_q[p].cap;
              config_value[8:0]   = ht_quota_q[p].floor;
            end
          end
        end
      end
      REG_WEIGHT: begin
        for (int unsigned p = 0; p < NP; p++) begin
          if (decode_q.index == INDEX_W'(p)) begin
            config_value[QOS_WEIGHT_W-1:0] = weight_q[p];
          end
        end
      end
      default: begin
      end
    endcase
  end

  // read side
  always_comb begin
    read_value = config_value;
    case (decode_q.target)
      REG_ID:            read_value = ID_VALUE;
      REG_CONFIG: begin
        read_value      = CONFIG_VALUE;
        read_value[5:4] = socket_id_i;
      end
      REG_STATUS:        read_value[1:0] = {recovery_done_q, ready_i};
      REG_IRQ_STATUS:    read_value[ERROR_CODES-1:0] = irq_status;
      REG_FENCE:         read_value[NP-1:0] = fenced_i;
      REG_ERROR_INFO: begin
        read_value[31]  = log_valid;
        read_value[9:8] = log_peer;
        read_value[3:0] = log_code;
      end
      REG_ERROR_ADDR_LO: read_value = log_addr[31:0];
      REG_ERROR_ADDR_HI: read_value[7:0] = log_addr[LINE_ADDR_W-1:32];
      REG_ERROR_TXN: begin
        read_value[21:16] = log_agent;
        read_value[TXN_W-1:0] = log_txn;
      end
      REG_ERROR_COUNT:   read_value = error_count;
      REG_NONE:          read_value = counter_value;
      default: begin
      end
    endcase
  end

  assign write_value = (config_value & ~write_mask) | (write_data_q & write_mask);

  // value checks of refused writes
  acb_regs_checks #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .HT_LIMIT   (HT_LIMIT),
      .RT_LIMIT   (RT_LIMIT)
  ) u_checks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .respond_i    (respond),
      .index_i      (decode_q.index),
      .rt_target_i  (decode_q.target == REG_RT_QUOTA),
      .byte_mask_i  (byte_mask),
      .pwdata_i     (pwdata_i),
      .write_mask_i (write_mask),
      .write_data_i (write_data_q),
      .write_low_i  (write_strobe_q[0]),
      .ht_quota_i   (ht_quota_q),
      .rt_quota_i   (rt_quota_q),
      .intlv_i      (intlv_q),
      .shift_i      (shift_q),
      .snoop_limit_i(snoop_limit_q),
      .hn_limit_i   (hn_limit_q),
      .home_limit_i (home_limit_q),
      .fifo_wait_i  (fifo_wait_q),
      .round_trip_i (round_trip_q),
      .quota_bad_o  (quota_bad),
      .intlv_bad_o  (intlv_bad),
      .shift_bad_o  (shift_bad),
      .snoop_ok_o   (snoop_ok),
      .hn_ok_o      (hn_ok),
      .home_ok_o    (home_ok),
      .margin_ok_o  (margin_ok)
  );

  always_comb begin
    case (decode_q.target)
      REG_ROUTE_SHIFT: value_bad = shift_bad;
      REG_ROUTE_INTLV: value_bad = intlv_bad;
      REG_HT_QUOTA, REG_RT_QUOTA: value_bad = quota_bad;
      REG_TIMEOUT_SNOOP: value_bad = !snoop_ok;
      REG_TIMEOUT_HN: value_bad = !hn_ok;
      REG_TIMEOUT_HOME: value_bad = !home_ok;
      REG_TIMEOUT_MARGIN: value_bad = !margin_ok;
      default: value_bad = 1'b0;
    endcase
  end

  assign accept  = write && writable && !value_bad;
  assign refused = write && writable && value_bad;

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
        pslverr_q <= !mapped || (pwrite_i && (!writable || value_bad));
      end
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pready_q && pslverr_q;

  // The timeout limits also feed the write checks and the read side, so the outputs are driven from
  // separate copies with a light load. keep stops synthesis from merging them with the originals.
  (* keep *)logic [TIMEOUT_W-1:0] snoop_limit_out_q;
  (* keep *)logic [TIMEOUT_W-1:0] hn_limit_out_q;
  (* keep *)logic [TIMEOUT_W-1:0] home_limit_out_q;
  (* keep *)logic [TIMEOUT_W-1:0] fifo_wait_out_q;
  (* keep *)logic [TIMEOUT_W-1:0] round_trip_out_q;

  // configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q           <= '0;
      shift_q           <= '0;
      recovery_done_q   <= 1'b0;
      snoop_limit_q     <= SNOOP_LIMIT;
      hn_limit_q        <= HN_LIMIT;
      home_limit_q      <= HOME_LIMIT;
      fifo_wait_q       <= FIFO_WAIT;
      round_trip_q      <= ROUND_TRIP;
      snoop_limit_out_q <= SNOOP_LIMIT;
      hn_limit_out_q    <= HN_LIMIT;
      home_limit_out_q  <= HOME_LIMIT;
      fifo_wait_out_q   <= FIFO_WAIT;
      round_trip_out_q  <= ROUND_TRIP;
      irq_enable_q      <= '1;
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
    end else if (accept) begin
      case (decode_q.target)
        REG_CTRL:        recovery_done_q <= write_value[0];
        REG_ROUTE_SHIFT: shift_q <= write_value[5:0];
        REG_ROUTE_INTLV: intlv_q <= (ROUTE_INTLV * SOCKET_W)'(write_value);
        REG_TIMEOUT_SNOOP: begin
          snoop_limit_q     <= write_value[TIMEOUT_W-1:0];
          snoop_limit_out_q <= write_value[TIMEOUT_W-1:0];
        end
        REG_TIMEOUT_HN: begin
          hn_limit_q     <= write_value[TIMEOUT_W-1:0];
          hn_limit_out_q <= write_value[TIMEOUT_W-1:0];
        end
        REG_TIMEOUT_HOME: begin
          home_limit_q     <= write_value[TIMEOUT_W-1:0];
          home_limit_out_q <= write_value[TIMEOUT_W-1:0];
        end
        REG_TIMEOUT_MARGIN: begin
          fifo_wait_q      <= write_value[TIMEOUT_W-1:0];
          round_trip_q     <= write_value[DATA_W-1:TIMEOUT_W];
          fifo_wait_out_q  <= write_value[TIMEOUT_W-1:0];
          round_trip_out_q <= write_value[DATA_W-1:TIMEOUT_W];
        end
        REG_IRQ_ENABLE:  irq_enable_q <= write_value[ERROR_CODES-1:0];
        REG_RANGE: begin
          for (int unsigned i = 0; i < ROUTE_RANGES; i++) begin
            if (decode_q.index == INDEX_W'(i)) begin
              case (decode_q.word)
                2'd0: range_q[i].base[31:0] <= write_value;
                2'd1: range_q[i].limit[31:0] <= write_value;
                2'd2: begin
                  range_q[i].base[PAGE_W-1:32]  <= write_value[1:0];
                  range_q[i].limit[PAGE_W-1:32] <= write_value[9:8];
                end
                default: begin
                  range_q[i].valid  <= write_value[0];
                  range_q[i].device <= write_value[1];
                  range_q[i].home   <= write_value[5:4];
                end
              endcase
            end
          end
        end
        REG_HT_QUOTA, REG_RT_QUOTA: begin
          for (int unsigned p = 0; p < NP; p++) begin
            if ((decode_q.index == INDEX_W'(p)) && (decode_q.target == REG_RT_QUOTA)) begin
              rt_quota_q[p].floor <= write_value[8:0];
              rt_quota_q[p].cap   <= write_value[24:16];
            end
            if ((decode_q.index == INDEX_W'(p)) && (decode_q.target == REG_HT_QUOTA)) begin
              ht_quota_q[p].floor <= write_value[8:0];
              ht_quota_q[p].cap   <= write_value[24:16];
            end
          end
        end
        REG_WEIGHT: begin
          for (int unsigned p = 0; p < NP; p++) begin
            if (decode_q.index == INDEX_W'(p)) begin
              weight_q[p] <= write_value[QOS_WEIGHT_W-1:0];
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // event counters
  acb_regs_counters #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .paddr_i     (paddr_i),
      .stat_i      (stat_i),
      .route_err_i (route_err_i),
      .hit_o       (counter_hit),
      .read_value_o(counter_value)
  );

  // refused writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q      <= 1'b0;
      refused_addr_q <= '0;
    end else begin
      refused_q <= refused;
      if (refused) begin
        refused_addr_q <= paddr_i;
      end
    end
  end

  assign log_clear = write && (decode_q.target == REG_ERROR_INFO) && pwdata_i[31] && pstrb_i[3];

  always_comb begin
    irq_clear = '0;
    if (write && (decode_q.target == REG_IRQ_STATUS)) begin
      irq_clear = pwdata_i[ERROR_CODES-1:0] & byte_mask[ERROR_CODES-1:0];
    end
  end

  // software fence, write one to set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_fence_q <= '0;
    end else begin
      sw_fence_q <= '0;
      if (accept && (decode_q.target == REG_FENCE)) begin
        sw_fence_q <= pwdata_i[NP-1:0] & byte_mask[NP-1:0];
      end
    end
  end

  assign sw_fence_o = sw_fence_q;

  // error log and interrupt status
  acb_regs_log #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_log (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .proto_err_i      (proto_err_i),
      .route_err_new_i  (route_err_new_i),
      .route_err_addr_i (route_err_addr_i),
      .route_err_txn_i  (route_err_txn_i),
      .route_err_agent_i(route_err_agent_i),
      .refused_i        (refused_q),
      .refused_addr_i   (refused_addr_q),
      .timeout_i        (timeout_i),
      .timeout_peer_i   (timeout_peer_i),
      .timeout_addr_i   (timeout_addr_i),
      .timeout_txn_i    (timeout_txn_i),
      .link_down_i      (link_down_i),
      .sw_fence_i       (fence_log_i),
      .poison_i         (poison_i),
      .poison_peer_i    (poison_peer_i),
      .poison_addr_i    (poison_addr_i),
      .snp_state_i      (snp_state_i),
      .clear_i          (log_clear),
      .irq_clear_i      (irq_clear),
      .log_valid_o      (log_valid),
      .log_code_o       (log_code),
      .log_peer_o       (log_peer),
      .log_addr_o       (log_addr),
      .log_txn_o        (log_txn),
      .log_agent_o      (log_agent),
      .error_count_o    (error_count),
      .irq_status_o     (irq_status)
  );

  assign irq_o = ((irq_status & irq_enable_q) != '0);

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
  assign timeout_snoop_o = snoop_limit_out_q;
  assign timeout_hn_o    = hn_limit_out_q;
  assign timeout_home_o  = home_limit_out_q;
  assign fifo_wait_o     = fifo_wait_out_q;
  assign round_trip_o    = round_trip_out_q;

`ifndef SYNTHESIS
  // apb handshake
  `ACB_ASSERT(enable_with_select, penable_i |-> psel_i)
  `ACB_ASSERT(setup_before_access, $rose(penable_i) |-> $past(psel_i && !penable_i))
  `ACB_ASSERT(stable_while_waiting, psel_i && !pready_o |=> psel_i && $stable(paddr_i) && $stable
                                    (pwrite_i) && (!pwrite_i || ($stable(pwdata_i) && $stable
                                    (pstrb_i))))
  `ACB_ASSERT(enable_drops_after_ready, pready_o |=> !penable_i)
  `ACB_ASSERT(no_ready_before_sweep, !ready_i |-> !pready_o)
  `ACB_ASSERT(ready_only_in_access, pready_o |-> access)
  `ACB_ASSERT(ready_for_one_cycle, pready_o |=> !pready_o)
  `ACB_ASSERT(one_wait_state, $rose(penable_i) && ready_i |-> !pready_o ##1 pready_o)
  `ACB_ASSERT(error_with_ready, pslverr_o |-> pready_o)

  `ACB_ASSERT(
      limit_copies_equal,
      {snoop_limit_out_q, hn_limit_out_q, home_limit_out_q, fifo_wait_out_q, round_trip_out_q} == {snoop_limit_q, hn_limit_q, home_limit_q, fifo_wait_q, round_trip_q})
  `ACB_ASSERT(write_data_current,
              respond && pwrite_i |-> write_data_q == pwdata_i && write_strobe_q == pstrb_i)

  // registered decode matches the access
  `ACB_ASSERT(decode_current, respond |-> decode_q == decode_d)

  for (genvar p = 0; p < NP; p++) begin : g_quota_checks
    `ACB_ASSERT(ht_quota_legal,
                ht_quota_q[p].floor <= ht_quota_q[p].cap && 32'(ht_quota_q[p].cap) <= HT_LIMIT)
    `ACB_ASSERT(rt_quota_legal,
                rt_quota_q[p].floor <= rt_quota_q[p].cap && 32'(rt_quota_q[p].cap) <= RT_LIMIT)
  end
`endif

endmodule
