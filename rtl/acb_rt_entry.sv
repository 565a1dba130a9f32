module acb_rt_entry
  import acb_pkg::*;
  import acb_rt_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = DEF_NUM_SOCKETS,
    parameter int unsigned N = 24,
    localparam int unsigned NP = NUM_SOCKETS - 1,
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input logic clk_i,
    input logic rst_ni,

    // new requests
    input logic     [     N-1:0] alloc_i,
    // ordering stamps, sockets and reserved bits of a request are not kept
    // verilator lint_off UNUSEDSIGNAL
    input acb_msg_t              req_msg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [PEER_W-1:0] req_peer_i,

    // events per entry
    input logic     [N-1:0]                     owner_set_i,
    input logic     [N-1:0]                     req_take_i,
    input logic     [N-1:0]                     home_arrive_i,
    input acb_msg_t [N-1:0]                     home_msg_i,
    input logic     [N-1:0]                     die_rsp_take_i,
    input logic     [N-1:0]                     die_rsp_out_i,
    input logic     [N-1:0]                     ack_arrive_i,
    input logic     [N-1:0]                     ack_take_i,
    input logic     [N-1:0][BEATS_PER_LINE-1:0] beat_arrive_i,
    input logic     [N-1:0][BEATS_PER_LINE-1:0] beat_take_i,
    input logic     [N-1:0]                     fence_end_i,
    input logic     [N-1:0]                     fence_poison_i,
    input logic     [N-1:0]                     pinned_i,

    // entry state
    output kind_e    [N-1:0]                     kind_o,
    output logic     [N-1:0]                     busy_o,
    output logic     [N-1:0]                     owner_o,
    output logic     [N-1:0]                     req_sent_o,
    output logic     [N-1:0]                     answered_o,
    output logic     [N-1:0]                     wr_go_o,
    output logic     [N-1:0]                     comp_o,
    output logic     [N-1:0]                     cd_wr_go_o,
    output logic     [N-1:0]                     cd_rsp_o,
    output logic     [N-1:0]                     cd_rsp_out_o,
    output logic     [N-1:0]                     cd_ack_o,
    output logic     [N-1:0]                     ack_sent_o,
    output logic     [N-1:0][BEATS_PER_LINE-1:0] beat_in_o,
    output logic     [N-1:0][BEATS_PER_LINE-1:0] beat_sent_o,
    output request_t [N-1:0]                     request_o,
    output answer_t  [N-1:0]                     answer_o,
    output logic     [N-1:0][         TXN_W-1:0] home_txn_o,
    output logic     [N-1:0][BEATS_PER_LINE-1:0] poison_o,
    output logic     [N-1:0]                     needs_ack_o,
    output logic     [N-1:0][BEATS_PER_LINE-1:0] beat_pending_o,

    // release to the sequencer, and freed entries to the quota
    output logic [INDEX_W-1:0]      release_id_o,
    output logic                    release_valid_o,
    output logic [     NP-1:0][1:0] free_count_o
);

  localparam int unsigned FREE_DELAY = 3;

  // entry state
  kind_e    [N-1:0]                     kind_q;
  logic     [N-1:0]                     busy_q;
  logic     [N-1:0]                     owner_q;
  logic     [N-1:0]                     req_sent_q;
  logic     [N-1:0]                     answered_q;
  logic     [N-1:0]                     wr_go_q;
  logic     [N-1:0]                     comp_q;
  logic     [N-1:0]                     cd_wr_go_q;
  logic     [N-1:0]                     cd_rsp_q;
  logic     [N-1:0]                     cd_rsp_out_q;
  logic     [N-1:0]                     cd_ack_q;
  logic     [N-1:0]                     ack_sent_q;
  logic     [N-1:0][BEATS_PER_LINE-1:0] beat_in_q;
  logic     [N-1:0][BEATS_PER_LINE-1:0] beat_sent_q;
  request_t [N-1:0]                     request_q;
  answer_t  [N-1:0]                     answer_q;
  logic     [N-1:0][         TXN_W-1:0] home_txn_q;
  logic     [N-1:0][BEATS_PER_LINE-1:0] poison_q;

  // progress per entry
  logic     [N-1:0]                     done;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      needs_ack_o[entry]    = (kind_q[entry] == KIND_READ) && (answer_q[entry].resp == RESP_OK);
      beat_pending_o[entry] = (beat_in_q[entry] | poison_q[entry]) & ~beat_sent_q[entry];
      done[entry]           = 1'b0;
      case (kind_q[entry])
        KIND_READ, KIND_DEVICE_READ: begin
          done[entry] = cd_rsp_q[entry] && (needs_ack_o[entry] ? ack_sent_q[entry] : 1'b1)
                        && (!answer_q[entry].data_follows || (&beat_sent_q[entry]));
        end
        KIND_WRITE: begin
          done[entry] = cd_rsp_q[entry] && (&beat_in_q[entry]) && !pinned_i[entry]
                        && (!wr_go_q[entry] || (&beat_sent_q[entry]));
        end
        default: begin
          done[entry] = cd_rsp_q[entry];
        end
      endcase
      done[entry] = done[entry] && busy_q[entry];
    end
  end

  // release and free
  logic [         N-1:0]             release_take;
  logic                              release_valid_q;
  logic [   INDEX_W-1:0]             release_id_q;
  logic                              release_pick_valid;
  logic [   INDEX_W-1:0]             release_pick_index;
  logic [         N-1:0]             release_pick;
  logic [    PEER_W-1:0]             release_peer;
  logic [         N-1:0][PEER_W-1:0] entry_peer;
  logic [FREE_DELAY-1:0]             free_valid_q;
  logic [FREE_DELAY-1:0][PEER_W-1:0] free_peer_q;

  acb_rr_pick #(
      .N(N)
  ) u_release_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .want_i  (done),
      .take_i  (release_pick_valid),
      .valid_o (release_pick_valid),
      .index_o (release_pick_index),
      .onehot_o(release_pick)
  );

  always_comb begin
    release_take = release_pick & {N{release_pick_valid}};
    for (int unsigned entry = 0; entry < N; entry++) begin
      entry_peer[entry] = request_q[entry].peer;
    end
  end

  acb_onehot_mux #(
      .T(logic [PEER_W-1:0]),
      .N(N)
  ) u_release_peer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(release_pick),
      .data_i  (entry_peer),
      .data_o  (release_peer)
  );

  // A freed entry is reported to the quota only after it has had time to reach the ready list,
  // because the port may admit a request in the cycle it sees the count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_id_q    <= '0;
      free_valid_q    <= '0;
      free_peer_q     <= '0;
    end else begin
      release_valid_q <= release_pick_valid;
      release_id_q    <= release_pick_index;
      free_valid_q    <= {free_valid_q[FREE_DELAY-2:0], release_pick_valid};
      free_peer_q     <= {free_peer_q[FREE_DELAY-2:0], release_peer};
    end
  end

  always_comb begin
    for (int unsigned link = 0; link < NP; link++) begin
      free_count_o[link] = {
        1'b0, free_valid_q[FREE_DELAY-1] && (free_peer_q[FREE_DELAY-1] == PEER_W'(link))
      };
    end
  end

  // entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        kind_q[entry] <= KIND_ERROR;
      end
      busy_q       <= '0;
      owner_q      <= '0;
      req_sent_q   <= '0;
      answered_q   <= '0;
      wr_go_q      <= '0;
      comp_q       <= '0;
      cd_wr_go_q   <= '0;
      cd_rsp_q     <= '0;
      cd_rsp_out_q <= '0;
      cd_ack_q     <= '0;
      ack_sent_q   <= '0;
      beat_in_q    <= '0;
      beat_sent_q  <= '0;
      poison_q     <= '0;
    end else begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        if (alloc_i[entry]) begin
          kind_q[entry]       <= kind_of(req_msg_i.opcode, req_msg_i.ordered);
          busy_q[entry]       <= 1'b1;
          owner_q[entry]      <= 1'b0;
          req_sent_q[entry]   <= 1'b0;
          answered_q[entry]   <= 1'b0;
          wr_go_q[entry]      <= 1'b0;
          comp_q[entry]       <= 1'b0;
          cd_wr_go_q[entry]   <= 1'b0;
          cd_rsp_q[entry]     <= 1'b0;
          cd_rsp_out_q[entry] <= 1'b0;
          cd_ack_q[entry]     <= 1'b0;
          ack_sent_q[entry]   <= 1'b0;
          beat_in_q[entry]    <= '0;
          beat_sent_q[entry]  <= '0;
          poison_q[entry]     <= '0;
        end else begin
          if (release_take[entry]) begin
            busy_q[entry] <= 1'b0;
          end
          if (owner_set_i[entry]) begin
            owner_q[entry] <= 1'b1;
          end
          if (req_take_i[entry]) begin
            req_sent_q[entry] <= 1'b1;
          end
          if (home_arrive_i[entry]) begin
            case (home_msg_i[entry].opcode)
              OP_WR_GO: wr_go_q[entry] <= 1'b1;
              OP_COMP: begin
                if (kind_q[entry] == KIND_READ || kind_q[entry] == KIND_DEVICE_READ) begin
                  answered_q[entry] <= 1'b1;
                end else begin
                  comp_q[entry] <= 1'b1;
                end
              end
              default:  answered_q[entry] <= 1'b1;
            endcase
          end
          if (die_rsp_take_i[entry]) begin
            if (kind_q[entry] == KIND_WRITE && !cd_wr_go_q[entry]) begin
              cd_wr_go_q[entry] <= 1'b1;
            end else begin
              cd_rsp_q[entry] <= 1'b1;
            end
          end
          if (die_rsp_out_i[entry]) begin
            cd_rsp_out_q[entry] <= 1'b1;
          end
          if (ack_arrive_i[entry]) begin
            cd_ack_q[entry] <= 1'b1;
          end
          if (ack_take_i[entry]) begin
            ack_sent_q[entry] <= 1'b1;
          end
          beat_in_q[entry]   <= beat_in_q[entry] | beat_arrive_i[entry];
          beat_sent_q[entry] <= beat_sent_q[entry] | beat_take_i[entry];
          if (fence_end_i[entry]) begin
            if (kind_q[entry] == KIND_READ || kind_q[entry] == KIND_DEVICE_READ) begin
              answered_q[entry] <= 1'b1;
            end else begin
              comp_q[entry] <= 1'b1;
            end
          end
          if (fence_poison_i[entry]) begin
            poison_q[entry] <= ~beat_in_q[entry];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      if (alloc_i[entry]) begin
        request_q[entry] <= '{
            opcode: req_msg_i.opcode,
            state: req_msg_i.state,
            dirty: req_msg_i.dirty,
            device: req_msg_i.device,
            agent: req_msg_i.agent,
            cd_txn: req_msg_i.txn,
            addr: req_msg_i.addr,
            peer: req_peer_i,
            ordered: req_msg_i.ordered,
            ord_src: req_msg_i.ord_src,
            ord_seq: req_msg_i.ord_seq
        };
      end
      if (fence_end_i[entry]) begin
        answer_q[entry] <= '{
            comp: 1'b1,
            resp: RESP_ERR,
            state: ST_I,
            dirty: 1'b0,
            data_follows: 1'b0
        };
      end
      if (home_arrive_i[entry]) begin
        if (home_msg_i[entry].opcode != OP_COMP) begin
          home_txn_q[entry] <= home_msg_i[entry].rtxn;
        end else if (kind_q[entry] == KIND_READ || kind_q[entry] == KIND_DEVICE_READ) begin
          home_txn_q[entry] <= home_msg_i[entry].rtxn;
        end
        if (home_msg_i[entry].opcode != OP_WR_GO) begin
          answer_q[entry] <= '{
              comp: home_msg_i[entry].opcode == OP_COMP,
              resp: home_msg_i[entry].resp,
              state: home_msg_i[entry].state,
              dirty: home_msg_i[entry].dirty,
              data_follows: home_msg_i[entry].data_follows
          };
        end
      end
    end
  end

  assign kind_o          = kind_q;
  assign busy_o          = busy_q;
  assign owner_o         = owner_q;
  assign req_sent_o      = req_sent_q;
  assign answered_o      = answered_q;
  assign wr_go_o         = wr_go_q;
  assign comp_o          = comp_q;
  assign cd_wr_go_o      = cd_wr_go_q;
  assign cd_rsp_o        = cd_rsp_q;
  assign cd_rsp_out_o    = cd_rsp_out_q;
  assign cd_ack_o        = cd_ack_q;
  assign ack_sent_o      = ack_sent_q;
  assign beat_in_o       = beat_in_q;
  assign beat_sent_o     = beat_sent_q;
  assign request_o       = request_q;
  assign answer_o        = answer_q;
  assign home_txn_o      = home_txn_q;
  assign poison_o        = poison_q;

  assign release_valid_o = release_valid_q;
  assign release_id_o    = release_id_q;

endmodule
