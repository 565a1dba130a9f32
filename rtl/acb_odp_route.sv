module acb_odp_route
  import acb_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS
) (
    input logic                clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [SOCKET_W-1:0] socket_id_i,

    input acb_route_range_t [ROUTE_RANGES-1:0]               route_range_i,
    input logic             [ ROUTE_INTLV-1:0][SOCKET_W-1:0] route_intlv_i,
    input logic             [             5:0]               route_shift_i,

    // every stage moves when advance_i is high
    input logic     advance_i,
    input logic     valid_i,
    input acb_msg_t msg_i,

    output logic                    valid_o,
    output acb_msg_t                msg_o,
    output logic     [SOCKET_W-1:0] home_o,
    output logic     [  PEER_W-1:0] peer_o,
    output logic     [ SLICE_W-1:0] slice_o,
    output logic                    ordered_o,
    output logic                    error_o
);

  `include "acb_assert.svh"

  localparam int unsigned INTLV_INDEX_W = $clog2(ROUTE_INTLV);

  logic                                   decode_valid_q;
  acb_msg_t                               decode_msg_q;
  logic        [              PAGE_W-1:0] decode_page;
  logic        [       INTLV_INDEX_W-1:0] intlv_index;
  logic        [        ROUTE_RANGES-1:0] range_hit;

  logic                                   resolve_valid_q;
  acb_msg_t                               resolve_msg_q;
  logic        [        ROUTE_RANGES-1:0] range_hit_q;
  logic        [            SOCKET_W-1:0] intlv_home_q;
  logic                                   range_found;
  logic        [$clog2(ROUTE_RANGES)-1:0] range_index;
  logic        [        ROUTE_RANGES-1:0] range_onehot;
  logic        [            SOCKET_W-1:0] home;
  logic                                   device;
  logic                                   error;
  acb_opcode_e                            opcode;

  logic                                   check_valid_q;
  acb_msg_t                               check_msg_q;
  logic        [            SOCKET_W-1:0] check_home_q;
  logic        [              PEER_W-1:0] check_peer_q;
  logic                                   check_error_q;
  logic        [             SLICE_W-1:0] check_slice_q;
  logic                                   check_ordered_q;

  // range compare stage
  assign decode_page = decode_msg_q.addr[LINE_ADDR_W-1:PAGE_OFFSET_W-LINE_OFFSET_W];
  assign intlv_index = INTLV_INDEX_W'(decode_msg_q.addr >> route_shift_i);

  always_comb begin
    for (int unsigned r = 0; r < ROUTE_RANGES; r++) begin
      range_hit[r] = route_range_i[r].valid
                  && (decode_page >= route_range_i[r].base)
                  && (decode_page <= route_range_i[r].limit);
    end
  end

  // resolve and check stage
  acb_find_first #(
      .N(ROUTE_RANGES)
  ) u_first_range (
      .req_i   (range_hit_q),
      .found_o (range_found),
      .index_o (range_index),
      .onehot_o(range_onehot)
  );

  assign opcode = resolve_msg_q.opcode;

  always_comb begin
    if (range_found) begin
      home   = route_range_i[range_index].home;
      device = route_range_i[range_index].device;
    end else begin
      home   = intlv_home_q;
      device = 1'b0;
    end

    error = (32'(home) >= NUM_SOCKETS) || (home == socket_id_i);

    // the ordered bit is defined for WR_DEVICE only
    if (resolve_msg_q.ordered && (opcode != OP_WR_DEVICE) && (opcode != OP_FENCE)) begin
      error = 1'b1;
    end

    case (opcode)
      OP_RD_DEVICE, OP_WR_DEVICE: begin
        if (!device) begin
          error = 1'b1;
        end
      end
      OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE, OP_WB_DIRTY, OP_WB_CLEAN: begin
        if (device) begin
          error = 1'b1;
        end
      end
      OP_FENCE: error = 1'b0;
      default:  error = 1'b1;
    endcase
  end

  // stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q  <= 1'b0;
      resolve_valid_q <= 1'b0;
      check_valid_q   <= 1'b0;
    end else if (advance_i) begin
      decode_valid_q  <= valid_i;
      resolve_valid_q <= decode_valid_q;
      check_valid_q   <= resolve_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      decode_msg_q  <= msg_i;
      resolve_msg_q <= decode_msg_q;
      range_hit_q   <= range_hit;
      intlv_home_q  <= route_intlv_i[intlv_index];
      check_msg_q   <= resolve_msg_q;
      check_home_q  <= home;
      check_peer_q  <= peer_of(socket_id_i, home, 3'(NUM_SOCKETS));
      check_error_q <= error;
      check_slice_q <= slice_of(resolve_msg_q.addr);
      check_ordered_q <= (opcode == OP_FENCE) || ((opcode == OP_WR_DEVICE) && resolve_msg_q.ordered);
    end
  end

  assign valid_o = check_valid_q;
  assign msg_o   = check_msg_q;
  assign home_o  = check_home_q;
  assign peer_o  = check_peer_q;
  assign error_o = check_error_q;
  assign slice_o = check_slice_q;
  assign ordered_o = check_ordered_q;

`ifndef SYNTHESIS
  `ACB_ASSERT(range_onehot_match, range_found |-> range_onehot[range_index])
  `ACB_ASSERT(peer_in_range,
              valid_o && !error_o && (msg_o.opcode != OP_FENCE) |-> 32'(peer_o) < NUM_SOCKETS - 1)
`endif

endmodule
