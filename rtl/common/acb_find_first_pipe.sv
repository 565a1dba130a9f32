module acb_find_first_pipe #(
    parameter int unsigned N = 384,
    parameter int unsigned GROUP = 64,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [      N-1:0] req_i,
    output logic               found_o,
    output logic [INDEX_W-1:0] index_o
);

  localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_INDEX_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned SELECT_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PAD_N = GROUPS * GROUP;

  logic [   PAD_N-1:0]                    req_pad;
  logic [  GROUPS-1:0]                    group_found;
  logic [  GROUPS-1:0][GROUP_INDEX_W-1:0] group_index;
  logic [  GROUPS-1:0]                    group_found_q;
  logic [  GROUPS-1:0][GROUP_INDEX_W-1:0] group_index_q;
  logic [SELECT_W-1:0]                    select;
  logic                                   any_found;

  always_comb begin
    req_pad = '0;
    req_pad[N-1:0] = req_i;
  end

  // verilator lint_off PINCONNECTEMPTY
  // first per group
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    acb_find_first #(
        .N(GROUP)
    ) u_group (
        .req_i   (req_pad[group*GROUP+:GROUP]),
        .found_o (group_found[group]),
        .index_o (group_index[group]),
        .onehot_o()
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_found_q <= '0;
      group_index_q <= '0;
    end else begin
      group_found_q <= group_found;
      group_index_q <= group_index;
    end
  end

  // first group
  acb_find_first #(
      .N(GROUPS)
  ) u_select (
      .req_i   (group_found_q),
      .found_o (any_found),
      .index_o (select),
      .onehot_o()
  );

  // verilator lint_on PINCONNECTEMPTY

  assign found_o = any_found;
  assign index_o = INDEX_W'(select * GROUP + group_index_q[select]);

endmodule
