    // helper
    always_comb begin
      if (valid_q) begin
        assert (held_q == (SIZE'(1) << index_q));
      end
    end

