module acb_staged_mux #(
    parameter type T = logic [7:0],
    parameter int unsigned N = 4,
    parameter int unsigned GROUP = 64,
    // pickers that share the data, each with its own held members
    parameter int unsigned SETS = 1,
    localparam int unsigned SIZE = (N < GROUP) ? N : GROUP,
    localparam int unsigned GROUPS = (N + SIZE - 1) / SIZE,
    localparam int unsigned WIDTH = $bits(T)
) (
    input  logic                        clk_i,
    // disable iff in the assertions samples the async reset
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    // one held member per group, and the group offered
    input  logic [SETS-1:0][     N-1:0] held_i,
    input  logic [SETS-1:0][GROUPS-1:0] group_i,
    input  T     [   N-1:0]             data_i,
    output T                            data_o
);

  `include "acb_assert.svh"

  // member stage, from the held picks alone
  logic [SETS-1:0][GROUPS-1:0][WIDTH-1:0] member;

  always_comb begin
    member = '0;
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned index = 0; index < N; index++) begin
        member[set][index/SIZE] = member[set][index/SIZE]
                                  | (data_i[index] & {WIDTH{held_i[set][index]}});
      end
    end
  end

  // group stage
  // A lone group is passed on ungated, so the fields never wait for the grant. They are read
  // only with the pick's valid.
  if (SETS * GROUPS > 1) begin : g_groups
    always_comb begin
      logic [WIDTH-1:0] bits;
      bits = '0;
      for (int unsigned set = 0; set < SETS; set++) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          bits = bits | (member[set][group] & {WIDTH{group_i[set][group]}});
        end
      end
      data_o = T'(bits);
    end
  end else begin : g_single
    // verilator lint_off UNUSEDSIGNAL
    logic unused_group;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_group = group_i[0][0];
    assign data_o       = T'(member[0][0]);
  end

`ifndef SYNTHESIS
  `ACB_ASSERT(group_onehot, $onehot0(group_i))
`endif

endmodule
