module acb_regs_counters
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    localparam int unsigned NP = NUM_SOCKETS - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // address from the setup phase on
    input logic [APB_ADDR_W-1:0] paddr_i,

    // events, registered
    input acb_stat_t [NP-1:0] stat_i,
    input logic               route_err_i,

    output logic                  hit_o,
    output logic [APB_DATA_W-1:0] read_value_o
);

  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned INDEX_W = 3;

  // pages of 64 bytes
  localparam logic [5:0] PAGE_FLITS = 6'h0C;
  localparam logic [5:0] PAGE_COUNTERS = 6'h10;
  localparam logic [APB_ADDR_W-1:0] ADDR_ROUTE_ERRS = 12'h330;

  // counters per peer, in register order from REQUESTS_p
  localparam int unsigned COUNTERS = 10;
  localparam int unsigned COUNTER_W = 4;
  localparam logic [COUNTER_W-1:0] CNT_FLITS = 4'd0;
  localparam logic [COUNTER_W-1:0] CNT_DATA_FLITS = 4'd1;
  localparam logic [COUNTER_W-1:0] CNT_REQUESTS = 4'd2;
  localparam logic [COUNTER_W-1:0] CNT_RETRIES = 4'd3;
  localparam logic [COUNTER_W-1:0] CNT_SNOOPS = 4'd4;
  localparam logic [COUNTER_W-1:0] CNT_EVICTIONS = 4'd5;
  localparam logic [COUNTER_W-1:0] CNT_BACK_INVALIDATIONS = 4'd6;
  localparam logic [COUNTER_W-1:0] CNT_TIMEOUTS = 4'd7;
  localparam logic [COUNTER_W-1:0] CNT_FENCES = 4'd8;
  localparam logic [COUNTER_W-1:0] CNT_POISONED = 4'd9;
  localparam logic [COUNTERS-1:0] SATURATING = 10'b11_1000_0000;

  typedef struct packed {
    logic                 counter_hit;
    logic                 route_errs_hit;
    logic [INDEX_W-1:0]   index;
    logic [COUNTER_W-1:0] counter;
  } select_t;

  select_t                                              select_d;
  select_t                                              select_q;
  acb_stat_t [    NP-1:0]                               stat_q;
  logic      [    NP-1:0][COUNTERS-1:0][STAT_INC_W-1:0] increment;
  logic      [    NP-1:0][COUNTERS-1:0][    DATA_W-1:0] counter_q;
  logic      [    NP-1:0][COUNTERS-1:0][    DATA_W-1:0] counter_next;
  logic      [DATA_W-1:0]                               route_errs_q;

  // address decode
  always_comb begin
    select_d = '0;
    if (paddr_i[1:0] == 2'b00) begin
      case (paddr_i[APB_ADDR_W-1:6])
        PAGE_FLITS: begin
          if (32'(paddr_i[5:3]) < NP) begin
            select_d.counter_hit = 1'b1;
            select_d.index       = paddr_i[5:3];
            select_d.counter     = paddr_i[2] ? CNT_DATA_FLITS : CNT_FLITS;
          end else if (paddr_i == ADDR_ROUTE_ERRS) begin
            select_d.route_errs_hit = 1'b1;
          end
        end
        PAGE_COUNTERS, PAGE_COUNTERS + 6'h01: begin
          if (32'(paddr_i[3:2]) < NP) begin
            select_d.counter_hit = 1'b1;
            select_d.index       = {1'b0, paddr_i[3:2]};
            select_d.counter     = CNT_REQUESTS + COUNTER_W'(paddr_i[6:4]);
          end
        end
        default: begin
        end
      endcase
    end
  end

  // registered like the decode of the other registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else begin
      select_q <= select_d;
    end
  end

  // read side
  always_comb begin
    read_value_o = '0;
    if (select_q.route_errs_hit) begin
      read_value_o = route_errs_q;
    end
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned k = 0; k < COUNTERS; k++) begin
        if (select_q.counter_hit && (select_q.index == INDEX_W'(p))
            && (select_q.counter == COUNTER_W'(k))) begin
          read_value_o = counter_q[p][k];
        end
      end
    end
  end

  assign hit_o = select_q.counter_hit || select_q.route_errs_hit;

  // The events are registered once more here, so a counter shows an event one cycle after the
  // event reaches the block. Late event inputs would otherwise feed the 32-bit increments.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q <= stat_i;
    end
  end

  // event counters
  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      increment[p][CNT_FLITS]              = STAT_INC_W'(stat_q[p].flit);
      increment[p][CNT_DATA_FLITS]         = STAT_INC_W'(stat_q[p].data_flit);
      increment[p][CNT_REQUESTS]           = stat_q[p].request;
      increment[p][CNT_RETRIES]            = stat_q[p].retry;
      increment[p][CNT_SNOOPS]             = stat_q[p].snoop;
      increment[p][CNT_EVICTIONS]          = stat_q[p].eviction;
      increment[p][CNT_BACK_INVALIDATIONS] = stat_q[p].back_invalidation;
      increment[p][CNT_TIMEOUTS]           = STAT_INC_W'(stat_q[p].timeout);
      increment[p][CNT_FENCES]             = STAT_INC_W'(stat_q[p].fence);
      increment[p][CNT_POISONED]           = STAT_INC_W'(stat_q[p].poisoned);
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_peer
    for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
      acb_count_add #(
          .WIDTH   (DATA_W),
          .INC_W   (STAT_INC_W),
          .SATURATE(SATURATING[k])
      ) u_add (
          .count_i(counter_q[p][k]),
          .inc_i  (increment[p][k]),
          .count_o(counter_next[p][k])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q    <= '0;
      route_errs_q <= '0;
    end else begin
      counter_q <= counter_next;
      if (route_err_i && (route_errs_q != '1)) begin
        route_errs_q <= route_errs_q + 1'b1;
      end
    end
  end

endmodule
