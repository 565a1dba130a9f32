    // The mutant's hit_q equals hit_q ^ differ_q, because the two differ only from allocation
    // to the first snoop-filter answer. differ_q has no reset, because allocation also writes
    // hit_q during reset.
    logic differ_q = 1'b0;

    always_ff @(posedge clk_i) begin
      if (alloc_me) begin
        differ_q <= 1'b1;
      end
      if (sf_event && (state_q[entry] == HT_SF_WAIT) && !sf_rsp_retry_i) begin
        differ_q <= 1'b0;
      end
    end

    // the reply's kept term is the same for either value of hit_q
    always_comb begin
      if (differ_q) begin
        assert ((rec_q[entry].present[NP-1:0] & peer_bit(peer_q[entry])) == '0);
      end
    end

    // helpers
    always_comb begin
      if (differ_q) begin
        assert (rec_q[entry].present[NP-1:0] == '0);
        assert ((state_q[entry] != HT_HOLD) && (state_q[entry] != HT_WB_HOLD)
                && (state_q[entry] != HT_WB_READ) && (state_q[entry] != HT_WB_READ_WAIT));
        // a dirty writeback reaches the home node only after its answer
        if (opcode_q[entry] == OP_WB_DIRTY) begin
          assert ((state_q[entry] != HT_HN_REQ) && (state_q[entry] != HT_HN_WAIT)
                  && (state_q[entry] != HT_HN_DATA) && (state_q[entry] != HT_HN_COMP));
        end
      end
    end

