module tb_common;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = 2000;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned last_progress;
  int unsigned errors;
  int unsigned ram_fills;
  int unsigned sp_reads;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // reset synchronizer
  logic rst_sync_n;

  acb_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // flop fifo
  typedef logic [15:0] word_t;

  logic        fifo_push;
  word_t       fifo_data_in;
  logic        fifo_full;
  logic        fifo_pop;
  word_t       fifo_data_out;
  logic        fifo_empty;
  logic  [2:0] fifo_count;
  word_t       fifo_model    [$];

  acb_fifo #(
      .T    (word_t),
      .DEPTH(5)
  ) u_fifo (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (fifo_push),
      .data_i (fifo_data_in),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_data_out),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // single entry fifo
  logic one_push;
  word_t one_data_in;
  logic one_full;
  logic one_pop;
  word_t one_data_out;
  logic one_empty;
  logic one_count;
  word_t one_model[$];

  acb_fifo #(
      .T    (word_t),
      .DEPTH(1)
  ) u_fifo_one (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (one_push),
      .data_i (one_data_in),
      .full_o (one_full),
      .pop_i  (one_pop),
      .data_o (one_data_out),
      .empty_o(one_empty),
      .count_o(one_count)
  );

  // ram fifo on macros
  localparam int unsigned RAM_FIFO_DEPTH = 128;
  typedef logic [255:0] beat_t;
  typedef logic [7:0] tag_t;
  typedef struct packed {
    tag_t  tag;
    beat_t data;
  } tagged_t;

  logic          ram_push;
  beat_t         ram_data_in;
  tag_t          ram_tag_in;
  logic          ram_full;
  logic          ram_pop;
  beat_t         ram_data_out;
  tag_t          ram_tag_out;
  logic          ram_empty;
  logic    [7:0] ram_count;
  tagged_t       ram_model    [$];
  tagged_t       ram_out;

  assign {ram_tag_out, ram_data_out} = ram_out;

  acb_fifo_ram #(
      .WIDTH($bits(tagged_t)),
      .DEPTH(RAM_FIFO_DEPTH)
  ) u_fifo_ram (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (ram_push),
      .data_i ({ram_tag_in, ram_data_in}),
      .full_o (ram_full),
      .pop_i  (ram_pop),
      .data_o (ram_out),
      .empty_o(ram_empty),
      .count_o(ram_count)
  );

  // ram fifo on flops
  logic         small_push;
  word_t        small_data_in;
  tag_t         small_tag_in;
  logic         small_full;
  logic         small_pop;
  word_t        small_data_out;
  tag_t         small_tag_out;
  logic         small_empty;
  logic  [ 2:0] small_count;
  word_t        small_model    [$];
  tag_t         small_tag_model[$];
  logic  [23:0] small_out;

  assign {small_tag_out, small_data_out} = small_out;

  acb_fifo_ram #(
      .WIDTH($bits(tag_t) + $bits(word_t)),
      .DEPTH(4)
  ) u_fifo_small (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (small_push),
      .data_i ({small_tag_in, small_data_in}),
      .full_o (small_full),
      .pop_i  (small_pop),
      .data_o (small_out),
      .empty_o(small_empty),
      .count_o(small_count)
  );

  // credit counter
  localparam int unsigned CREDIT_MAX = 20;

  logic [2:0] credit_return;
  logic       credit_take;
  logic       credit_available;
  logic [4:0] credit_count;
  int         credit_model;

  acb_credit_counter #(
      .MAX  (CREDIT_MAX),
      .RET_W(3)
  ) u_credit_counter (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .return_i   (credit_return),
      .take_i     (credit_take),
      .available_o(credit_available),
      .count_o    (credit_count)
  );

  // credit return
  localparam int unsigned RETURN_INIT = 24;

  logic       return_start;
  logic [1:0] return_free;
  logic [2:0] return_credits;
  logic [4:0] return_pending;
  logic       return_started;
  int         return_held;
  int         return_sender;
  int         return_total;
  int         return_freed;

  acb_credit_return #(
      .INIT  (RETURN_INIT),
      .RET_W (3),
      .FREE_W(2)
  ) u_credit_return (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .start_i  (return_start),
      .free_i   (return_free),
      .return_o (return_credits),
      .pending_o(return_pending)
  );

  // round robin
  logic [3:0] rr_req;
  logic [3:0] rr_grant;
  logic [1:0] rr_index;
  int         rr_wait  [4];

  acb_rr_arb #(
      .N(4)
  ) u_rr_arb (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (rr_req),
      .grant_o      (rr_grant),
      .grant_index_o(rr_index),
      .advance_i    (1'b1)
  );

  // weighted round robin
  logic [3:0]      wrr_req;
  logic [3:0][3:0] wrr_weight;
  logic [3:0]      wrr_grant;
  logic [1:0]      wrr_index;
  int              wrr_grants     [4];
  int              wrr_run_index;
  int              wrr_run_length;

  acb_wrr_arb #(
      .N       (4),
      .WEIGHT_W(4)
  ) u_wrr_arb (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (wrr_req),
      .weight_i     (wrr_weight),
      .grant_o      (wrr_grant),
      .grant_index_o(wrr_index),
      .advance_i    (1'b1)
  );

  // find first
  logic [63:0] ff_req;
  logic        ff_found;
  logic [ 5:0] ff_index;
  logic [63:0] ff_onehot;
  logic [ 6:0] ff7_req;
  logic        ff7_found;
  logic [ 2:0] ff7_index;
  logic [ 6:0] ff7_onehot;

  acb_find_first #(
      .N(64)
  ) u_find_first (
      .req_i   (ff_req),
      .found_o (ff_found),
      .index_o (ff_index),
      .onehot_o(ff_onehot)
  );

  acb_find_first #(
      .N(7)
  ) u_find_first_7 (
      .req_i   (ff7_req),
      .found_o (ff7_found),
      .index_o (ff7_index),
      .onehot_o(ff7_onehot)
  );

  logic [383:0] pipe_req;
  logic [383:0] pipe_req_q;
  logic         pipe_found;
  logic [  8:0] pipe_index;

  acb_find_first_pipe #(
      .N    (384),
      .GROUP(64)
  ) u_find_first_pipe (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (pipe_req),
      .found_o(pipe_found),
      .index_o(pipe_index)
  );

  // single port ram on macros, two rows
  logic        sp_en;
  logic        sp_we;
  logic [11:0] sp_addr;
  logic [38:0] sp_wdata;
  logic [38:0] sp_rdata;
  logic [38:0] sp_model  [4096];
  logic        sp_valid  [4096];
  logic        sp_check;
  logic [38:0] sp_expect;

  acb_ram_sp #(
      .DEPTH(4096),
      .WIDTH(39)
  ) u_ram_sp (
      .clk_i  (clk),
      .en_i   (sp_en),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  // reference first set bit
  function automatic int first_set(input logic [383:0] bits, input int width);
    for (int position = 0; position < width; position++) begin
      if (bits[position]) begin
        return position;
      end
    end
    return -1;
  endfunction

  function automatic beat_t random_beat();
    beat_t beat;
    for (int word = 0; word < 8; word++) begin
      beat[word*32+:32] = $urandom;
    end
    return beat;
  endfunction

  // stimulus on the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      fifo_push     <= 1'b0;
      fifo_pop      <= 1'b0;
      one_push      <= 1'b0;
      one_pop       <= 1'b0;
      ram_push      <= 1'b0;
      ram_pop       <= 1'b0;
      small_push    <= 1'b0;
      small_pop     <= 1'b0;
      credit_return <= '0;
      credit_take   <= 1'b0;
      return_start  <= 1'b0;
      return_free   <= '0;
      rr_req        <= '0;
      wrr_req       <= '0;
      sp_en         <= 1'b0;
      sp_we         <= 1'b0;
    end else begin
      automatic int phase = (cycle / 2000) % 3;
      automatic int credit_room;
      automatic int push_odds = (phase == 0) ? 3 : (phase == 1) ? 1 : 2;

      // fifos: phases bias toward filling, draining and mixed
      fifo_push     <= ($urandom % 4 < push_odds) && (!fifo_full || fifo_pop);
      fifo_data_in  <= word_t'($urandom);
      fifo_pop      <= ($urandom % 4 >= push_odds) && !fifo_empty;
      one_push      <= $urandom % 2 == 0 && (!one_full || one_pop);
      one_data_in   <= word_t'($urandom);
      one_pop       <= $urandom % 2 == 0 && !one_empty;
      ram_push      <= ($urandom % 4 < push_odds) && !ram_full;
      ram_data_in   <= random_beat();
      ram_tag_in    <= tag_t'($urandom);
      ram_pop       <= ($urandom % 4 >= push_odds) && !ram_empty;
      small_push    <= ($urandom % 2 == 0) && !small_full;
      small_data_in <= word_t'($urandom);
      small_tag_in  <= tag_t'($urandom);
      small_pop     <= ($urandom % 3 != 0) && !small_empty;

      // credits
      credit_room = CREDIT_MAX - credit_model;
      credit_take <= credit_available && ($urandom % 3 != phase);
      credit_return <= 3'(($urandom % 3 == 0) ? $urandom % ((credit_room > 7 ? 7 : credit_room) + 1) : 0);

      // the sender uses returned credits and the receiver frees what it holds
      return_start <= return_start || (cycle > 40);
      return_free <= 2'(return_held > 0 ? $urandom % ((return_held > 3 ? 3 : return_held) + 1) : 0);

      // arbiters: hold the first phase full to check the rotation
      rr_req <= (phase == 0) ? 4'hf : 4'($urandom);
      wrr_req <= 4'hf;

      // find first, sparse and dense
      ff_req <= {$urandom, $urandom} & ((cycle % 2 == 0) ? 64'(1) << ($urandom % 64) : '1);
      ff7_req <= 7'($urandom) & 7'($urandom);
      for (int word = 0; word < 12; word++) begin
        pipe_req[word*32+:32] <= (($urandom % 4) == 0) ? $urandom : '0;
      end

      // single port ram
      sp_en    <= $urandom % 4 != 0;
      sp_we    <= $urandom % 2 == 0;
      sp_addr  <= 12'($urandom % 64) | (12'($urandom % 2) << 11);
      sp_wdata <= {7'($urandom), $urandom};
    end
  end

  // checks on the rising edge, before the registers move
  // The reference models are updated with blocking assignments in the same step as the checks.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_model.delete();
      one_model.delete();
      ram_model.delete();
      small_model.delete();
      small_tag_model.delete();
      credit_model   = 0;
      return_started = 1'b0;
      return_held    = 0;
      return_sender  = 0;
      return_total   = 0;
      return_freed   = 0;
      rr_wait        = '{default: 0};
      wrr_grants     = '{default: 0};
      wrr_run_index  = -1;
      wrr_run_length = 0;
      sp_check       = 1'b0;
      for (int index = 0; index < 4096; index++) begin
        sp_valid[index] = 1'b0;
      end
    end else begin
      cycle++;

      // flop fifo
      if (fifo_count != 3'(fifo_model.size())) fail("fifo count");
      if (fifo_empty != (fifo_model.size() == 0)) fail("fifo empty");
      if (fifo_full != (fifo_model.size() == 5)) fail("fifo full");
      if (fifo_pop) begin
        if (fifo_data_out !== fifo_model.pop_front()) fail("fifo data");
        last_progress = cycle;
      end
      if (fifo_push) fifo_model.push_back(fifo_data_in);

      if (one_empty != (one_model.size() == 0)) fail("depth 1 fifo empty");
      if (one_count != (one_model.size() == 1)) fail("depth 1 fifo count");
      if (one_pop) begin
        if (one_data_out !== one_model.pop_front()) fail("depth 1 fifo data");
      end
      if (one_push) one_model.push_back(one_data_in);

      // ram fifos
      if (ram_count != 8'(ram_model.size())) fail("ram fifo count");
      if (ram_full != (ram_model.size() == RAM_FIFO_DEPTH)) fail("ram fifo full");
      if (!ram_empty) begin
        if (ram_data_out !== ram_model[0].data) fail("ram fifo head data");
        if (ram_tag_out !== ram_model[0].tag) fail("ram fifo head tag");
      end
      if (ram_full) ram_fills++;
      if (ram_pop) void'(ram_model.pop_front());
      if (ram_push) ram_model.push_back('{tag: ram_tag_in, data: ram_data_in});

      if (small_count != 3'(small_model.size())) fail("small ram fifo count");
      if (!small_empty) begin
        if (small_data_out !== small_model[0]) fail("small ram fifo head data");
        if (small_tag_out !== small_tag_model[0]) fail("small ram fifo head tag");
      end
      if (small_pop) begin
        void'(small_model.pop_front());
        void'(small_tag_model.pop_front());
      end
      if (small_push) begin
        small_model.push_back(small_data_in);
        small_tag_model.push_back(small_tag_in);
      end

      // credit counter
      if (credit_count != 5'(credit_model)) fail("credit count");
      if (credit_available != (credit_model != 0)) fail("credit available");
      credit_model = credit_model + int'(credit_return) - int'(credit_take);

      // credit return: returned credits reach the sender, which fills the receiver
      if (!return_start && return_credits != 0) fail("credits returned before start");
      if (return_pending != 5'((return_started ? RETURN_INIT : 0) + return_freed - return_total))
        fail("credit return pending");
      return_started = return_started || return_start;
      return_total += int'(return_credits);
      return_freed += int'(return_free);
      return_held -= int'(return_free);
      return_sender += int'(return_credits);
      if (return_sender > 0 && $urandom % 2 == 0) begin
        return_sender--;
        return_held++;
      end
      if (return_total > RETURN_INIT + return_freed) fail("more credits returned than owed");

      // round robin: a steady requester waits at most three grants
      if (rr_req != 0) begin
        if (!$onehot(rr_grant) || (rr_grant & ~rr_req) != 0) fail("rr grant not one-hot");
        if (rr_grant[rr_index] !== 1'b1) fail("rr index");
        for (int index = 0; index < 4; index++) begin
          if (rr_grant[index]) begin
            rr_wait[index] = 0;
          end else if (rr_req[index]) begin
            rr_wait[index]++;
            if (rr_wait[index] > 3) fail($sformatf("rr requester %0d starved", index));
          end else begin
            rr_wait[index] = 0;
          end
        end
      end

      // weighted round robin: runs as long as the weight
      if (wrr_req != 0) begin
        automatic int expected;
        expected = (wrr_weight[wrr_run_index < 0 ? 0 : wrr_run_index] == 0) ? 1 :
          int'(wrr_weight[wrr_run_index < 0 ? 0 : wrr_run_index]);
        if (wrr_grant != 4'(1) << wrr_index) fail("wrr grant");
        wrr_grants[wrr_index]++;
        if (int'(wrr_index) == wrr_run_index) begin
          wrr_run_length++;
        end else begin
          if (wrr_run_index >= 0 && wrr_run_length != expected)
            fail($sformatf(
                 "wrr run of %0d for requester %0d with weight %0d",
                 wrr_run_length,
                 wrr_run_index,
                 expected
                 ));
          if (wrr_run_index >= 0 && int'(wrr_index) != (wrr_run_index + 1) % 4) fail("wrr order");
          wrr_run_index  = int'(wrr_index);
          wrr_run_length = 1;
        end
      end

      // find first
      if (ff_found != (ff_req != 0)) fail("find first found");
      if (ff_req != 0 && int'(ff_index) != first_set(384'(ff_req), 64)) fail("find first index");
      if (ff_onehot != ((ff_req != 0) ? 64'(1) << first_set(384'(ff_req), 64) : '0))
        fail("find first onehot");
      if (ff7_found != (ff7_req != 0)) fail("find first 7 found");
      if (ff7_req != 0 && int'(ff7_index) != first_set(384'(ff7_req), 7))
        fail("find first 7 index");
      if (ff7_onehot != ((ff7_req != 0) ? 7'(1) << first_set(384'(ff7_req), 7) : '0))
        fail("find first 7 onehot");
      if (cycle > 2) begin
        if (pipe_found != (pipe_req_q != 0)) fail("pipelined find first found");
        if (pipe_req_q != 0 && int'(pipe_index) != first_set(pipe_req_q, 384))
          fail("pipelined find first index");
      end
      pipe_req_q <= pipe_req;

      // single port ram
      if (sp_check && sp_rdata !== sp_expect) fail("single port ram read");
      if (sp_check) sp_reads++;
      sp_check = 1'b0;
      if (sp_en && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_valid[sp_addr] = 1'b1;
      end else if (sp_en && sp_valid[sp_addr]) begin
        sp_check  = 1'b1;
        sp_expect = sp_model[sp_addr];
      end
    end
  end

  // verilator lint_on BLKSEQ

  // line-buffer front end, with three banks and with four
  localparam int unsigned FRONT_VARIANTS = 2;
  localparam int unsigned FRONT_SLOTS = 24;
  localparam int unsigned FRONT_LINKS = 2;
  localparam int unsigned FRONT_DIES = 2;
  localparam int unsigned FRONT_PORTS = FRONT_LINKS + FRONT_DIES;
  localparam int unsigned FRONT_SPAN = FRONT_SLOTS / FRONT_PORTS;
  localparam int unsigned FRONT_READERS = 2;
  localparam int unsigned FRONT_HOT_START = 4000;
  localparam int unsigned FRONT_HOT_END = 8000;

  typedef logic [4:0] front_slot_t;
  typedef logic [15:0] front_word_t;

  typedef struct {
    front_slot_t slot;
    front_word_t word;
  } front_beat_t;

  int unsigned front_writes     [FRONT_VARIANTS];
  int unsigned front_reads      [FRONT_VARIANTS];
  int unsigned front_collisions [FRONT_VARIANTS];
  logic        front_hot;

  assign front_hot = (cycle >= FRONT_HOT_START) && (cycle < FRONT_HOT_END);

  for (genvar variant = 0; variant < FRONT_VARIANTS; variant++) begin : g_front
    localparam int unsigned BANKS = 3 + variant;

    logic        [  FRONT_LINKS-1:0] link_valid;
    front_slot_t [  FRONT_LINKS-1:0] link_slot;
    front_word_t [  FRONT_LINKS-1:0] link_word;
    logic        [  FRONT_LINKS-1:0] link_ready;
    logic        [   FRONT_DIES-1:0] die_valid;
    logic        [   FRONT_DIES-1:0] die_written;
    logic        [   FRONT_DIES-1:0] die_taken;
    front_slot_t [   FRONT_DIES-1:0] die_slot;
    front_word_t [   FRONT_DIES-1:0] die_word;
    logic        [        BANKS-1:0] written_valid;
    front_slot_t [        BANKS-1:0] written_slot;
    logic        [FRONT_READERS-1:0] read_valid;
    front_slot_t [FRONT_READERS-1:0] read_slot;
    logic        [FRONT_READERS-1:0] read_grant;
    front_word_t [FRONT_READERS-1:0] read_word;

    front_beat_t                     sent          [  FRONT_PORTS] [$];
    front_word_t                     memory        [  FRONT_SLOTS];
    logic                            known         [  FRONT_SLOTS];
    logic        [FRONT_READERS-1:0] expect_read;
    logic        [FRONT_READERS-1:0] expect_known;
    front_word_t                     expect_word   [FRONT_READERS];
    logic        [  FRONT_LINKS-1:0] link_taken;
    logic        [FRONT_READERS-1:0] read_taken;
    int unsigned                     link_wait     [  FRONT_PORTS];

    acb_lb_front #(
        .SLOTS     (FRONT_SLOTS),
        .BANKS     (BANKS),
        .WORD_W    ($bits(front_word_t)),
        .LINK_PORTS(FRONT_LINKS),
        .DIE_PORTS (FRONT_DIES),
        .READERS   (FRONT_READERS)
    ) u_front (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .link_valid_i   (link_valid),
        .link_slot_i    (link_slot),
        .link_word_i    (link_word),
        .link_ready_o   (link_ready),
        .link_fenced_i  ('0),
        .die_valid_i    (die_valid),
        .die_slot_i     (die_slot),
        .die_word_i     (die_word),
        .die_written_o  (die_written),
        .written_valid_o(written_valid),
        .written_slot_o (written_slot),
        .read_valid_i   (read_valid),
        .read_slot_i    (read_slot),
        .read_grant_o   (read_grant),
        .read_word_o    (read_word)
    );

    // each port writes its own slots, all in bank 0 while hot
    function automatic front_slot_t pick_slot(input int unsigned port);
      int unsigned slot;
      do begin
        slot = port * FRONT_SPAN + $urandom % FRONT_SPAN;
      end while (front_hot && (slot % BANKS != 0));
      return front_slot_t'(slot);
    endfunction

    always @(negedge clk) begin
      if (!rst_n) begin
        link_valid <= '0;
        die_valid  <= '0;
        read_valid <= '0;
      end else begin
        for (int unsigned port = 0; port < FRONT_LINKS; port++) begin
          if (!link_valid[port] || link_taken[port]) begin
            link_valid[port] <= $urandom % 10 < 7;
            link_slot[port]  <= pick_slot(port);
            link_word[port]  <= front_word_t'($urandom);
          end
        end
        for (int unsigned port = 0; port < FRONT_DIES; port++) begin
          if (!die_valid[port] || die_taken[port]) begin
            die_valid[port] <= $urandom % 10 < 7;
            die_slot[port]  <= pick_slot(FRONT_LINKS + port);
            die_word[port]  <= front_word_t'($urandom);
          end
        end
        for (int unsigned reader = 0; reader < FRONT_READERS; reader++) begin
          if (!read_valid[reader] || read_taken[reader]) begin
            read_valid[reader] <= $urandom % 10 < 6;
            read_slot[reader]  <= front_slot_t'($urandom % FRONT_SLOTS);
          end
        end
      end
    end

    // verilator lint_off BLKSEQ
    always @(posedge clk) begin
      if (!rst_n) begin
        for (int unsigned port = 0; port < FRONT_PORTS; port++) sent[port].delete();
        for (int unsigned slot = 0; slot < FRONT_SLOTS; slot++) known[slot] = 1'b0;
        expect_read                = '0;
        link_taken                 = '0;
        die_taken                  = '0;
        read_taken                 = '0;
        link_wait                  = '{default: 0};
        front_writes[variant]      = 0;
        front_reads[variant]       = 0;
        front_collisions[variant]  = 0;
      end else begin
        // a read returns the word as it was in its grant cycle
        for (int unsigned reader = 0; reader < FRONT_READERS; reader++) begin
          if (expect_read[reader] && expect_known[reader]) begin
            if (read_word[reader] !== expect_word[reader])
              fail($sformatf("front %0d: reader %0d word", variant, reader));
            front_reads[variant]++;
          end
          if (read_grant[reader] && !read_valid[reader])
            fail($sformatf("front %0d: read granted without a request", variant));
          expect_read[reader]  = read_grant[reader];
          expect_known[reader] = known[read_slot[reader]];
          expect_word[reader]  = memory[read_slot[reader]];
          read_taken[reader]   = read_valid[reader] && read_grant[reader];
        end

        // link and die beats leave their FIFOs, and return their credit, only when written
        for (int unsigned port = 0; port < FRONT_LINKS; port++) begin
          link_taken[port] = link_valid[port] && link_ready[port];
          if (link_ready[port] && !link_valid[port])
            fail($sformatf("front %0d: link %0d ready without a beat", variant, port));
          if (link_taken[port])
            sent[port].push_back('{slot: link_slot[port], word: link_word[port]});
          link_wait[port] = (link_valid[port] && !link_ready[port]) ? link_wait[port] + 1 : 0;
          if (link_wait[port] >= FRONT_PORTS)
            fail($sformatf("front %0d: link %0d waited %0d cycles", variant, port, link_wait[port]
                 ));
        end
        for (int unsigned port = 0; port < FRONT_DIES; port++) begin
          die_taken[port] = die_valid[port] && die_written[port];
          if (die_written[port] && !die_valid[port])
            fail($sformatf("front %0d: die %0d written without a beat", variant, port));
          if (die_taken[port])
            sent[FRONT_LINKS+port].push_back('{slot: die_slot[port], word: die_word[port]});
          link_wait[FRONT_LINKS+port] = (die_valid[port] && !die_written[port])
                                      ? link_wait[FRONT_LINKS+port] + 1 : 0;
          if (link_wait[FRONT_LINKS+port] >= FRONT_PORTS)
            fail($sformatf("front %0d: die %0d waited %0d cycles", variant, port,
                           link_wait[FRONT_LINKS+port]));
        end

        // bank writes, in order per port
        for (int unsigned bank = 0; bank < BANKS; bank++) begin
          automatic int unsigned requests = 0;
          for (int unsigned port = 0; port < FRONT_LINKS; port++) begin
            requests += int'(link_valid[port] && (link_slot[port] % BANKS == bank));
          end
          for (int unsigned port = 0; port < FRONT_DIES; port++) begin
            requests += int'(die_valid[port] && (die_slot[port] % BANKS == bank));
          end
          if (requests > 1) front_collisions[variant]++;
          if (written_valid[bank]) begin
            automatic int unsigned slot = written_slot[bank];
            automatic int unsigned port = slot / FRONT_SPAN;
            automatic front_beat_t beat;
            if (slot % BANKS != bank) fail($sformatf("front %0d: slot in the wrong bank", variant));
            if (port >= FRONT_PORTS || sent[port].size() == 0) begin
              fail($sformatf("front %0d: unexpected write of slot %0d", variant, slot));
            end else begin
              beat = sent[port].pop_front();
              if (beat.slot != front_slot_t'(slot))
                fail($sformatf("front %0d: port %0d out of order", variant, port));
              if (port < FRONT_LINKS && !link_taken[port])
                fail($sformatf("front %0d: link %0d written without ready", variant, port));
              if (port >= FRONT_LINKS && !die_taken[port-FRONT_LINKS])
                fail($sformatf("front %0d: die %0d written unreported", variant, port - FRONT_LINKS));
              memory[slot] = beat.word;
              known[slot]  = 1'b1;
              front_writes[variant]++;
              last_progress = cycle;
            end
          end
        end
        for (int unsigned port = 0; port < FRONT_LINKS; port++) begin
          if (link_taken[port] && sent[port].size() != 0)
            fail($sformatf("front %0d: link %0d ready but not written", variant, port));
        end
        for (int unsigned port = 0; port < FRONT_DIES; port++) begin
          if (die_taken[port] && sent[FRONT_LINKS+port].size() != 0)
            fail($sformatf("front %0d: die %0d reported but not written", variant, port));
        end
      end
    end
    // verilator lint_on BLKSEQ
  end

  // staged streams: lane heads offered back to back, each lane's beats walking the banks
  localparam int unsigned STREAM_BEATS = 24;
  localparam int unsigned STREAM_LANES = 3;
  localparam int unsigned STREAM_BANKS = 3;
  localparam int unsigned STREAM_CASES = 3;

  typedef logic [6:0] stream_slot_t;

  typedef struct packed {
    stream_slot_t slot;
    logic [15:0]  word;
  } stream_beat_t;

  logic         [ STREAM_LANES-1:0] stream_push;
  stream_beat_t [ STREAM_LANES-1:0] stream_in;
  logic         [ STREAM_LANES-1:0] stream_go;
  stream_beat_t [ STREAM_LANES-1:0] stream_head;
  logic         [ STREAM_LANES-1:0] stream_empty;
  logic         [ STREAM_LANES-1:0] stream_offer;
  logic         [ STREAM_LANES-1:0] stream_taken;
  logic         [ STREAM_BANKS-1:0] stream_written;
  stream_slot_t [ STREAM_BANKS-1:0] stream_written_slot;
  logic                             stream_done;

  // lane 0 is a link, lanes 1 and 2 are die lanes
  for (genvar lane = 0; lane < STREAM_LANES; lane++) begin : g_stream
    // verilator lint_off PINCONNECTEMPTY
    acb_fifo_ram #(
        .WIDTH($bits(stream_beat_t)),
        .DEPTH(32)
    ) u_staging (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .push_i (stream_push[lane]),
        .data_i (stream_in[lane]),
        .full_o (),
        .pop_i  (stream_taken[lane]),
        .data_o (stream_head[lane]),
        .empty_o(stream_empty[lane]),
        .count_o()
    );
    // verilator lint_on PINCONNECTEMPTY
    assign stream_offer[lane] = stream_go[lane] && !stream_empty[lane];
  end

  // verilator lint_off PINCONNECTEMPTY
  acb_lb_front #(
      .SLOTS     (96),
      .BANKS     (STREAM_BANKS),
      .WORD_W    (16),
      .LINK_PORTS(1),
      .DIE_PORTS (STREAM_LANES - 1),
      .READERS   (1)
  ) u_stream_front (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_valid_i   (stream_offer[0]),
      .link_slot_i    (stream_head[0].slot),
      .link_word_i    (stream_head[0].word),
      .link_ready_o   (stream_taken[0]),
      .link_fenced_i  (1'b0),
      .die_valid_i    (stream_offer[STREAM_LANES-1:1]),
      .die_slot_i     ({stream_head[2].slot, stream_head[1].slot}),
      .die_word_i     ({stream_head[2].word, stream_head[1].word}),
      .die_written_o  (stream_taken[STREAM_LANES-1:1]),
      .written_valid_o(stream_written),
      .written_slot_o (stream_written_slot),
      .read_valid_i   (1'b0),
      .read_slot_i    ('0),
      .read_grant_o   (),
      .read_word_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // beat k of lane l: row k, bank (k + l) mod 3, so lanes in step never share a bank
  function automatic stream_slot_t stream_slot(input int unsigned lane, input int unsigned beat);
    return stream_slot_t'(STREAM_BANKS * beat + (beat + lane) % STREAM_BANKS);
  endfunction

  initial begin : stream_run
    automatic logic [STREAM_LANES-1:0] lanes;
    automatic int unsigned count [STREAM_LANES];
    automatic int unsigned first [STREAM_LANES];
    automatic int unsigned last [STREAM_LANES];
    automatic int unsigned span;
    stream_push = '0;
    stream_in   = '0;
    stream_go   = '0;
    stream_done = 1'b0;
    wait (rst_n);
    repeat (4) @(negedge clk);
    for (int unsigned run = 0; run < STREAM_CASES; run++) begin
      // one die lane, two die lanes, a link and two die lanes
      lanes = (run == 0) ? 3'b010 : (run == 1) ? 3'b110 : 3'b111;
      for (int unsigned beat = 0; beat < STREAM_BEATS; beat++) begin
        for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
          stream_push[lane] = lanes[lane];
          stream_in[lane]   = '{slot: stream_slot(lane, beat), word: 16'(run * 256 + beat)};
        end
        @(negedge clk);
      end
      stream_push = '0;
      repeat (4) @(negedge clk);
      count = '{default: 0};
      first = '{default: 0};
      last  = '{default: 0};
      stream_go = lanes;
      for (int unsigned clock = 0; clock < 4 * STREAM_BEATS; clock++) begin
        #1;
        for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
          if (stream_taken[lane]) begin
            automatic stream_slot_t slot = stream_head[lane].slot;
            automatic int unsigned bank = slot % STREAM_BANKS;
            if (!lanes[lane]) fail($sformatf("stream %0d: lane %0d taken idle", run, lane));
            if (slot != stream_slot(lane, count[lane]))
              fail($sformatf("stream %0d: lane %0d beat %0d out of order", run, lane, count[lane]));
            if (!stream_written[bank] || stream_written_slot[bank] != slot)
              fail($sformatf("stream %0d: lane %0d beat %0d not written", run, lane, count[lane]));
            if (count[lane] == 0) first[lane] = clock;
            last[lane] = clock;
            count[lane]++;
          end
        end
        @(negedge clk);
      end
      stream_go = '0;
      for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
        if (lanes[lane]) begin
          span = last[lane] - first[lane] + 1;
          $display("stream %0d: lane %0d moved %0d beats in %0d cycles", run, lane, count[lane],
                   span);
          if (count[lane] != STREAM_BEATS)
            fail($sformatf("stream %0d: lane %0d moved %0d of %0d beats", run, lane, count[lane],
                           STREAM_BEATS));
          else if (span > STREAM_BEATS + 1)
            fail($sformatf("stream %0d: lane %0d took %0d cycles for %0d beats", run, lane, span,
                           STREAM_BEATS));
        end
      end
    end
    stream_done = 1'b1;
  end

  // a link beat that waits for its bank is withdrawn as its peer is fenced
  typedef logic [2:0] fence_slot_t;

  logic                   fence_link_valid;
  fence_slot_t            fence_link_slot;
  logic        [15:0]     fence_link_word;
  logic                   fence_link_ready;
  logic                   fence_link_fenced;
  logic                   fence_die_valid;
  logic                   fence_die_written;
  logic        [ 1:0]     fence_written;
  fence_slot_t [ 1:0]     fence_written_slot;
  logic                   fence_done;

  // verilator lint_off PINCONNECTEMPTY
  acb_lb_front #(
      .SLOTS     (8),
      .BANKS     (2),
      .WORD_W    (16),
      .LINK_PORTS(1),
      .DIE_PORTS (1),
      .READERS   (1)
  ) u_fence_front (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_valid_i   (fence_link_valid),
      .link_slot_i    (fence_link_slot),
      .link_word_i    (fence_link_word),
      .link_ready_o   (fence_link_ready),
      .link_fenced_i  (fence_link_fenced),
      .die_valid_i    (fence_die_valid),
      .die_slot_i     (fence_slot_t'(0)),
      .die_word_i     (16'h0),
      .die_written_o  (fence_die_written),
      .written_valid_o(fence_written),
      .written_slot_o (fence_written_slot),
      .read_valid_i   (1'b0),
      .read_slot_i    ('0),
      .read_grant_o   (),
      .read_word_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Both ports write even slots, so they share bank 0 and the link beat soon loses a turn.
  initial begin : fence_run
    automatic logic        waiting;
    automatic logic        withdrawn;
    automatic fence_slot_t dropped;
    automatic int unsigned die_writes;
    fence_link_valid  = 1'b0;
    fence_link_slot   = '0;
    fence_link_word   = '0;
    fence_link_fenced = 1'b0;
    fence_die_valid   = 1'b0;
    fence_done        = 1'b0;
    withdrawn         = 1'b0;
    dropped           = '0;
    die_writes        = 0;
    wait (rst_n);
    repeat (4) @(negedge clk);
    fence_die_valid  = 1'b1;
    fence_link_valid = 1'b1;
    fence_link_slot  = fence_slot_t'(2);
    fence_link_word  = 16'h5a00;
    for (int unsigned clock = 0; clock < 8 && !withdrawn; clock++) begin
      #2;
      waiting = fence_link_valid && !fence_link_ready;
      @(negedge clk);
      if (waiting) begin
        dropped           = fence_link_slot;
        fence_link_fenced = 1'b1;
        fence_link_valid  = 1'b0;
        withdrawn         = 1'b1;
      end else begin
        fence_link_slot = fence_link_slot ^ fence_slot_t'(4);
        fence_link_word = fence_link_word + 16'h1;
      end
    end
    if (!withdrawn) fail("fence: the link beat never waited for its bank");

    // nothing of the withdrawn beat is written, and the die port goes on
    for (int unsigned clock = 0; clock < 8; clock++) begin
      #2;
      if (fence_written[0] && (fence_written_slot[0] == dropped))
        fail("fence: the withdrawn link beat was written");
      if (fence_link_ready) fail("fence: link ready without a beat");
      die_writes += int'(fence_die_written);
      @(negedge clk);
    end
    if (die_writes != 8) fail($sformatf("fence: %0d die writes in 8 cycles", die_writes));
    fence_die_valid   = 1'b0;
    fence_link_fenced = 1'b0;
    fence_done        = 1'b1;
    $display("fence: link beat withdrawn while it waited, die port written meanwhile");
  end

  // two-group picker: 16 entries, the lower half first in the first phase, none in the second
  localparam int unsigned GROUP_N = 16;
  localparam int unsigned GROUP_PASS = 8;

  logic [GROUP_N-1:0] group_want;
  logic [GROUP_N-1:0] group_first;
  logic               group_valid;
  logic               group_go;
  logic               group_take;
  logic [        3:0] group_index;
  logic [GROUP_N-1:0] group_onehot;
  logic [        1:0][GROUP_N-1:0] group_held;
  logic [        1:0][        0:0] group_grant;
  int unsigned        group_run;
  int unsigned        group_picks      [2];
  int unsigned        group_waits      [GROUP_N];

  acb_group_pick #(
      .N         (GROUP_N),
      .PASS_LIMIT(GROUP_PASS)
  ) u_group_pick (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .want_i  (group_want),
      .first_i (group_first),
      .take_i  (group_take),
      .valid_o (group_valid),
      .index_o (group_index),
      .onehot_o(group_onehot),
      .held_o  (group_held),
      .group_o (group_grant)
  );

  assign group_want  = '1;
  assign group_take  = group_valid && group_go;

  // a pick left untaken counts toward no run
  always @(negedge clk) begin
    group_go <= ($urandom % 4 != 0);
  end
  assign group_first = (cycle < CYCLES / 2) ? GROUP_N'(16'h00ff) : '0;

  // An entry keeps the group it had when it began to wait, and every entry begins a new wait in
  // the cycle after its pick, because all of them keep wanting.
  logic [GROUP_N-1:0] group_waiting_q;
  logic [GROUP_N-1:0] group_held_q;
  logic [GROUP_N-1:0] group_of;

  assign group_of = (group_waiting_q & group_held_q) | (~group_waiting_q & group_first);

  always @(posedge clk) begin
    if (!rst_n) begin
      group_waiting_q <= '0;
      group_held_q    <= '0;
    end else begin
      group_waiting_q <= group_want & ~(group_take ? group_onehot : '0);
      group_held_q    <= group_of;
    end
  end

  // Both groups keep wanting, so after the first pick of the second group it takes exactly one
  // pick in every GROUP_PASS + 1, and within a group every entry is picked in turn.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (cycle == CYCLES / 2) begin
      for (int entry = 0; entry < GROUP_N; entry++) group_waits[entry] = 0;
    end
    if (rst_n && group_take && (cycle > 10) && (cycle != CYCLES / 2)) begin
      automatic bit second = !group_of[group_index];
      if (group_onehot != (GROUP_N'(1) << group_index)) fail("group pick index");
      group_picks[second]++;
      if (cycle < CYCLES / 2) begin
        if (second && (group_run != GROUP_PASS) && (group_picks[1] > 1)) begin
          fail($sformatf("second group picked after %0d first picks", group_run));
        end
        if (!second && (group_run >= GROUP_PASS)) fail("first group passed the second too often");
        group_run = second ? 0 : group_run + 1;
      end else if (!second && (cycle > CYCLES / 2 + 4 * GROUP_N)) begin
        fail("first group picked long after none of it wants");
      end
      for (int entry = 0; entry < GROUP_N; entry++) begin
        if (entry == group_index) begin
          group_waits[entry] = 0;
        end else if (group_of[entry] == group_of[group_index]) begin
          group_waits[entry]++;
          if (group_waits[entry] > GROUP_N) fail($sformatf("group entry %0d starved", entry));
        end
      end
    end
  end
  // verilator lint_on BLKSEQ

  // one-hot select over six words, none or exactly one selected
  localparam int unsigned MUX_N = 6;

  typedef struct packed {
    logic [3:0]  tag;
    logic [10:0] data;
  } mux_word_t;

  logic      [MUX_N-1:0] mux_select;
  mux_word_t [MUX_N-1:0] mux_data;
  mux_word_t             mux_out;
  int unsigned           mux_checks;

  acb_onehot_mux #(
      .T(mux_word_t),
      .N(MUX_N)
  ) u_onehot_mux (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .select_i(mux_select),
      .data_i  (mux_data),
      .data_o  (mux_out)
  );

  always @(negedge clk) begin
    mux_select <= '0;
    if (rst_n && ($urandom % 4 != 0)) begin
      mux_select <= MUX_N'(1) << ($urandom % MUX_N);
    end
    for (int index = 0; index < MUX_N; index++) begin
      mux_data[index] <= mux_word_t'($urandom);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      automatic mux_word_t expected = '0;
      for (int index = 0; index < MUX_N; index++) begin
        if (mux_select[index]) expected = mux_data[index];
      end
      if (mux_out !== expected) fail("one-hot mux read");
      if (mux_select != '0) mux_checks++;
    end
  end

  // Two-stage selects, read against the word of the picked index: the grouped picker's two
  // pickers, and a picker of three groups whose entries drop their want at random.
  localparam int unsigned STAGED_N = 12;
  localparam int unsigned STAGED_GROUP = 4;

  logic      [  GROUP_N-1:0] group_words;
  logic                      group_word;
  logic      [ STAGED_N-1:0] staged_want;
  logic                      staged_valid;
  logic      [          3:0] staged_index;
  logic      [ STAGED_N-1:0] staged_onehot;
  logic      [ STAGED_N-1:0] staged_held;
  logic      [          2:0] staged_grant;
  mux_word_t [ STAGED_N-1:0] staged_data;
  mux_word_t                 staged_out;
  int unsigned               staged_checks;

  assign group_words = GROUP_N'(16'h5a3c);

  acb_staged_mux #(
      .T   (logic),
      .N   (GROUP_N),
      .SETS(2)
  ) u_group_mux (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .held_i (group_held),
      .group_i(group_grant),
      .data_i (group_words),
      .data_o (group_word)
  );

  acb_rr_pick_staged #(
      .N    (STAGED_N),
      .GROUP(STAGED_GROUP)
  ) u_staged_pick (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .want_i  (staged_want),
      .take_i  (staged_valid && ($urandom % 2 == 0)),
      .valid_o (staged_valid),
      .index_o (staged_index),
      .onehot_o(staged_onehot),
      .held_o  (staged_held),
      .group_o (staged_grant)
  );

  acb_staged_mux #(
      .T    (mux_word_t),
      .N    (STAGED_N),
      .GROUP(STAGED_GROUP)
  ) u_staged_mux (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .held_i (staged_held),
      .group_i(staged_grant),
      .data_i (staged_data),
      .data_o (staged_out)
  );

  always @(negedge clk) begin
    for (int index = 0; index < STAGED_N; index++) begin
      if ($urandom % 8 == 0) staged_want[index] <= !staged_want[index];
      staged_data[index] <= mux_word_t'($urandom);
    end
    if (!rst_n) staged_want <= '0;
  end

  always @(posedge clk) begin
    if (rst_n && group_valid && (group_word !== group_words[group_index])) begin
      fail("grouped picker's two-stage read");
    end
    if (rst_n && staged_valid) begin
      if (staged_onehot != (STAGED_N'(1) << staged_index)) fail("staged pick index");
      if (staged_out !== staged_data[staged_index]) fail("two-stage read");
      staged_checks++;
    end
  end

  // reset synchronizer: released on the second edge
  initial begin
    wrr_weight = {4'd0, 4'd3, 4'd2, 4'd1};
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    if (rst_sync_n !== 1'b0) fail("reset synchronizer released early");
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b0) fail("reset synchronizer released after one edge");
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b1) fail("reset synchronizer not released");
  end

  // watchdog and end
  initial begin
    last_progress = 0;
    wait (rst_n);
    while (cycle < CYCLES) begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG) begin
        $fatal(1, "watchdog: no fifo traffic for %0d cycles", WATCHDOG);
      end
    end

    // every returned credit is at the sender, held or freed again
    if (return_total != return_sender + return_held + return_freed) fail("credit conservation");
    if (wrr_grants[1] < 2 * wrr_grants[0] - 4 || wrr_grants[2] < 3 * wrr_grants[0] - 6)
      fail("wrr shares");
    $display("wrr grants %0d %0d %0d %0d", wrr_grants[0], wrr_grants[1], wrr_grants[2],
             wrr_grants[3]);
    if (group_picks[1] < CYCLES / 2 / (GROUP_PASS + 1)) fail("too few second-group picks");
    $display("group picks %0d first, %0d second", group_picks[0], group_picks[1]);
    if (ram_fills == 0) fail("ram fifo never filled");
    if (sp_reads < 1000) fail("too few single port ram reads checked");
    if (mux_checks < CYCLES / 2) fail("too few one-hot mux reads checked");
    if (staged_checks < CYCLES / 4) fail("too few two-stage reads checked");
    for (int variant = 0; variant < FRONT_VARIANTS; variant++) begin
      $display("front %0d: %0d writes, %0d reads checked, %0d collisions",
               variant, front_writes[variant], front_reads[variant], front_collisions[variant]);
      if (front_writes[variant] < 10000) fail("too few line-buffer writes");
      if (front_reads[variant] < 5000) fail("too few line-buffer reads checked");
      if (front_collisions[variant] < 1000) fail("too few bank collisions");
    end
    if (!stream_done) fail("staged streams not finished");
    if (!fence_done) fail("fence case not finished");
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS common");
    $finish;
  end

endmodule
