module fv_seq
  import acb_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned LOOKUPS = 2,
    // most entries of one line at once, and so most rounds, 0 for no limit
    parameter int unsigned LINE_LIMIT = 2,
    parameter int unsigned LINE_BITS = 1,
    localparam int unsigned ID_W = $clog2(ENTRIES)
) (
    input logic                              clk_i,
    input logic [LOOKUPS-1:0]                lookup_valid_i,
    input logic [LOOKUPS-1:0][     ID_W-1:0] lookup_id_i,
    input logic [LOOKUPS-1:0][LINE_BITS-1:0] lookup_line_i,
    input logic                              release_valid_i,
    input logic [   ID_W-1:0]                release_id_i,
    input logic [ENTRIES-1:0]                round_started_i
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 2);

  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) reset_q <= 1'b0;
  assign rst_ni = !reset_q;

  logic [LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_addr;
  logic [LOOKUPS-1:0]                  result_valid;
  logic [LOOKUPS-1:0][       ID_W-1:0] result_id;
  logic [LOOKUPS-1:0]                  result_owner;
  logic                                wake_valid;
  logic [   ID_W-1:0]                  wake_id;

  always_comb begin
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      lookup_addr[port] = LINE_ADDR_W'(lookup_line_i[port]);
    end
  end

  acb_seq #(
      .ENTRIES    (ENTRIES),
      .LOOKUPS    (LOOKUPS),
      .ROUND_LIMIT(LINE_LIMIT)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (lookup_valid_i),
      .lookup_id_i    (lookup_id_i),
      .lookup_addr_i  (lookup_addr),
      .result_valid_o (result_valid),
      .result_id_o    (result_id),
      .result_owner_o (result_owner),
      .release_valid_i(release_valid_i),
      .release_id_i   (release_id_i),
      .round_started_i(round_started_i),
      .wake_valid_o   (wake_valid),
      .wake_id_o      (wake_id)
  );

  // reference: arrival order, ownership as reported, and rounds seen
  logic [ENTRIES-1:0]                present_q;
  logic [ENTRIES-1:0]                owner_q;
  logic [ENTRIES-1:0]                answered_q;
  logic [ENTRIES-1:0][LINE_BITS-1:0] line_q;
  logic [ENTRIES-1:0][  ENTRIES-1:0] older_q;
  logic [ENTRIES-1:0][  COUNT_W-1:0] rounds_q;
  logic [ENTRIES-1:0]                begun_q;

  logic [ENTRIES-1:0] round_start;
  logic [ENTRIES-1:0] start_on_line;
  logic [LOOKUPS-1:0] start_at_lookup;

  // rounds that begin now, by line
  always_comb begin
    round_start = round_started_i & ~begun_q & present_q;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      start_on_line[entry] = 1'b0;
      for (int unsigned owner = 0; owner < ENTRIES; owner++) begin
        if (round_start[owner] && (line_q[owner] == line_q[entry])) begin
          start_on_line[entry] = 1'b1;
        end
      end
    end
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      start_at_lookup[port] = 1'b0;
      for (int unsigned owner = 0; owner < ENTRIES; owner++) begin
        if (round_start[owner] && (line_q[owner] == lookup_line_i[port])) begin
          start_at_lookup[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      present_q  <= '0;
      owner_q    <= '0;
      answered_q <= '0;
      older_q    <= '0;
      rounds_q   <= '0;
      begun_q    <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (present_q[entry] && start_on_line[entry] && (rounds_q[entry] <= ENTRIES)) begin
          rounds_q[entry] <= rounds_q[entry] + 1'b1;
        end
      end
      begun_q <= begun_q | round_start;
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        if (result_valid[port]) begin
          answered_q[result_id[port]] <= 1'b1;
          if (result_owner[port]) begin
            owner_q[result_id[port]] <= 1'b1;
          end
        end
      end
      if (wake_valid) begin
        owner_q[wake_id] <= 1'b1;
      end
      if (release_valid_i) begin
        present_q[release_id_i] <= 1'b0;
        owner_q[release_id_i]   <= 1'b0;
        begun_q[release_id_i]   <= 1'b0;
      end
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        if (lookup_valid_i[port]) begin
          present_q[lookup_id_i[port]]  <= 1'b1;
          owner_q[lookup_id_i[port]]    <= 1'b0;
          answered_q[lookup_id_i[port]] <= 1'b0;
          line_q[lookup_id_i[port]]     <= lookup_line_i[port];
          rounds_q[lookup_id_i[port]]   <= COUNT_W'(start_at_lookup[port]);
        end
      end
      // a newcomer is younger than every entry present and every lower port
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        if (lookup_valid_i[port]) begin
          for (int unsigned other = 0; other < ENTRIES; other++) begin
            older_q[other][lookup_id_i[port]] <= present_q[other];
            older_q[lookup_id_i[port]][other] <= 1'b0;
          end
        end
      end
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        for (int unsigned lower = 0; lower < port; lower++) begin
          if (lookup_valid_i[port] && lookup_valid_i[lower]) begin
            older_q[lookup_id_i[lower]][lookup_id_i[port]] <= 1'b1;
          end
        end
      end
    end
  end

  // Environment: ids are free when looked up, owners release, and lines stay within the limit.
  // Only owners begin rounds, a round stays begun until the release, and an owner whose round
  // began before the lookup takes no part in the limit.
  logic [LOOKUPS-1:0][COUNT_W-1:0] on_line;

  always_comb begin
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      on_line[port] = '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (present_q[entry] && (line_q[entry] == lookup_line_i[port]) && !begun_q[entry]) begin
          on_line[port] = on_line[port] + 1'b1;
        end
      end
      for (int unsigned lower = 0; lower < port; lower++) begin
        if (lookup_valid_i[lower] && (lookup_line_i[lower] == lookup_line_i[port])) begin
          on_line[port] = on_line[port] + 1'b1;
        end
      end
    end
  end

  logic               wake_not_oldest;
  logic               two_owners;
  logic [ENTRIES-1:0] led;

  // a line with a parked entry has an owner, or one on the way
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      led[entry] = 1'b0;
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if (present_q[other] && (line_q[other] == line_q[entry])
            && (owner_q[other] || !answered_q[other]
                || (wake_valid && (32'(wake_id) == other)))) begin
          led[entry] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    wake_not_oldest = 1'b0;
    two_owners      = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (wake_valid && present_q[entry] && !owner_q[entry] && (32'(wake_id) != entry)
          && (line_q[entry] == line_q[wake_id]) && !older_q[wake_id][entry]) begin
        wake_not_oldest = 1'b1;
      end
      for (int unsigned other = entry + 1; other < ENTRIES; other++) begin
        if (present_q[entry] && present_q[other] && owner_q[entry] && owner_q[other]
            && (line_q[entry] == line_q[other])) begin
          two_owners = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        assume (!lookup_valid_i[port] || (32'(lookup_id_i[port]) < ENTRIES));
        assume (!lookup_valid_i[port] || !present_q[lookup_id_i[port]]);
        assume (!lookup_valid_i[port] || (LINE_LIMIT == 0) || (32'(on_line[port]) < LINE_LIMIT));
        for (int unsigned lower = 0; lower < port; lower++) begin
          assume (!(lookup_valid_i[port] && lookup_valid_i[lower]
                    && (lookup_id_i[port] == lookup_id_i[lower])));
        end
      end
      assume (!release_valid_i || (32'(release_id_i) < ENTRIES));
      assume (!release_valid_i || (present_q[release_id_i] && owner_q[release_id_i]));
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        assume (!round_started_i[entry] || (present_q[entry] && owner_q[entry]));
        assume (!(begun_q[entry] && present_q[entry]) || round_started_i[entry]);
      end

      // one owner per line, and a wake goes to the oldest parked entry
      assert (!two_owners);
      assert (!wake_not_oldest);
      assert (!wake_valid || (present_q[wake_id] && answered_q[wake_id] && !owner_q[wake_id]));
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        assert (!result_valid[port] || present_q[result_id[port]]);
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        assert (!present_q[entry] || led[entry]);
      end

      // every entry owns its line by its LINE_LIMIT-th round
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        assert (!present_q[entry] || (LINE_LIMIT == 0) || (32'(rounds_q[entry]) <= LINE_LIMIT));
      end
    end
  end

  // Strengthening for induction. These tie the reference to the chains, so they name the
  // sequencer's registers.
  logic [ENTRIES-1:0] in_reduce;
  logic [ENTRIES-1:0] in_result;

  always_comb begin
    in_reduce = '0;
    in_result = '0;
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      if (u_dut.reduce_valid_q[port]) begin
        in_reduce[u_dut.reduce_id_q[port]] = 1'b1;
      end
      if (result_valid[port]) begin
        in_result[result_id[port]] = 1'b1;
      end
    end
  end

  function automatic logic same_line(input int unsigned first, input int unsigned second);
    return line_q[first] == line_q[second];
  endfunction

  logic [LOOKUPS-1:0]                forward_expected;
  logic [LOOKUPS-1:0][     ID_W-1:0] forward_id_expected;
  logic [ENTRIES-1:0][  COUNT_W-1:0] ahead;

  always_comb begin
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      forward_expected[port]    = 1'b0;
      forward_id_expected[port] = '0;
      for (int unsigned older = 0; older < LOOKUPS; older++) begin
        if (result_valid[older]
            && (line_q[result_id[older]] == line_q[u_dut.reduce_id_q[port]])) begin
          forward_expected[port]    = 1'b1;
          forward_id_expected[port] = result_id[older];
        end
      end
      for (int unsigned older = 0; older < port; older++) begin
        if (u_dut.reduce_valid_q[older]
            && (line_q[u_dut.reduce_id_q[older]] == line_q[u_dut.reduce_id_q[port]])) begin
          forward_expected[port]    = 1'b1;
          forward_id_expected[port] = u_dut.reduce_id_q[older];
        end
      end
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      ahead[entry] = '0;
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if (present_q[other] && same_line(other, entry) && older_q[other][entry]
            && !begun_q[other]) begin
          ahead[entry] = ahead[entry] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (wake_valid) begin
        assert (32'(wake_id) < ENTRIES);
        assert (u_dut.valid_q[wake_id] && u_dut.owner_q[wake_id]);
      end
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        if (u_dut.reduce_valid_q[port]) begin
          assert (32'(u_dut.reduce_id_q[port]) < ENTRIES);
          assert (u_dut.reduce_addr_q[port] == LINE_ADDR_W'(line_q[u_dut.reduce_id_q[port]]));
          assert (u_dut.reduce_forward_q[port] == forward_expected[port]);
          assert (!forward_expected[port]
                  || (u_dut.reduce_forward_id_q[port] == forward_id_expected[port]));
          for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
            if (u_dut.valid_q[entry] && !in_result[entry]) begin
              assert (u_dut.reduce_match_q[port][entry]
                      == (u_dut.addr_q[entry] == u_dut.reduce_addr_q[port]));
            end
            if (in_result[entry]) begin
              assert (!u_dut.reduce_match_q[port][entry]);
            end
          end
          for (int unsigned older = 0; older < port; older++) begin
            assert (!u_dut.reduce_valid_q[older]
                    || older_q[u_dut.reduce_id_q[older]][u_dut.reduce_id_q[port]]);
          end
        end
        if (result_valid[port]) begin
          assert (32'(result_id[port]) < ENTRIES);
          assert (result_owner[port] == u_dut.owner_q[result_id[port]]);
          for (int unsigned other = 0; other < port; other++) begin
            assert (!result_valid[other] || (result_id[other] != result_id[port]));
          end
        end
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        assert (u_dut.valid_q[entry] == (present_q[entry] && !in_reduce[entry]));
        assert (!in_reduce[entry] || (!answered_q[entry] && !owner_q[entry]));
        assert (!in_result[entry] || (!answered_q[entry] && !owner_q[entry]));
        assert (!present_q[entry] || in_reduce[entry] || in_result[entry] || answered_q[entry]);
        assert (!(in_reduce[entry] && in_result[entry]));
        assert (!owner_q[entry] || u_dut.owner_q[entry]);
        assert (!u_dut.owner_q[entry] || u_dut.valid_q[entry]);
        assert (!u_dut.owner_q[entry] || owner_q[entry] || in_result[entry]
                || (wake_valid && (32'(wake_id) == entry)));
        assert (!(wake_valid && (32'(wake_id) == entry)) || !owner_q[entry]);
        assert (!u_dut.valid_q[entry] || (u_dut.addr_q[entry] == LINE_ADDR_W'(line_q[entry])));
        assert (!older_q[entry][entry]);
        if (u_dut.linked_q[entry]) begin
          assert (u_dut.valid_q[entry]);
          assert (32'(u_dut.next_q[entry]) < ENTRIES);
          assert (u_dut.valid_q[u_dut.next_q[entry]]);
          assert (!u_dut.owner_q[u_dut.next_q[entry]]);
          assert (same_line(entry, u_dut.next_q[entry]));
          assert (older_q[entry][u_dut.next_q[entry]]);
        end
        if (u_dut.valid_q[entry] && !u_dut.owner_q[entry]) begin
          automatic int unsigned links = 0;
          for (int unsigned other = 0; other < ENTRIES; other++) begin
            if (u_dut.linked_q[other] && (32'(u_dut.next_q[other]) == entry)) begin
              links++;
            end
          end
          assert (links == 1);
        end
        assert (!begun_q[entry] || (present_q[entry] && owner_q[entry]));
        if ((LINE_LIMIT != 0) && present_q[entry]) begin
          assert (32'(rounds_q[entry]) + 32'(ahead[entry]) + 32'(!begun_q[entry]) <= LINE_LIMIT);
        end
        for (int unsigned other = 0; other < ENTRIES; other++) begin
          if ((other != entry) && present_q[entry] && present_q[other]) begin
            assert (older_q[entry][other] != older_q[other][entry]);
            if (!in_reduce[other]) begin
              assert (!in_reduce[entry] || older_q[other][entry]);
            end
          end
          if ((other != entry) && u_dut.valid_q[entry] && u_dut.valid_q[other]
              && same_line(entry, other)) begin
            assert (u_dut.linked_q[entry] || u_dut.linked_q[other]);
            assert (!(u_dut.owner_q[entry] && u_dut.owner_q[other]));
            assert (!u_dut.owner_q[entry] || older_q[entry][other]);
            assert (u_dut.linked_q[entry] || older_q[other][entry]);
            if (u_dut.linked_q[entry] && (32'(u_dut.next_q[entry]) != other)
                && older_q[entry][other]) begin
              assert (older_q[u_dut.next_q[entry]][other]);
            end
          end
          for (int unsigned third = 0; third < ENTRIES; third++) begin
            if (present_q[entry] && present_q[other] && present_q[third]
                && older_q[entry][other] && older_q[other][third]) begin
              assert (older_q[entry][third]);
            end
          end
        end
      end
    end
  end

endmodule
