// Play-out bound: a prefetched symbol's first beat leaves on its instant and K beats follow.
module playout_bound
  import mfh_pkg::*;
(
    input logic       clk_i,
    input logic [3:0] latency,      // CTB request to beat, 4 to 8 and below capacity, held
    input logic [3:0] capacity,     // CTB reads held or in flight, 6 to 9, held
    input logic       registered,   // CTB ready from a register, held
    input logic [4:0] lead,         // prefetch to play-out, 12 to 31 cycles, held
    input logic       alloc_go,
    input logic       prefetch_go,
    input logic       abandon_go
);

  localparam int unsigned PRBS = 1;
  localparam int unsigned PIPE_LEN = 8;
  localparam int unsigned CLEAR_LEN = 3;
  localparam int unsigned K_TOTAL = RE_PER_PRB * PRBS;

  // Choices held for the whole trace
  logic [3:0] latency_q = '0;
  logic [3:0] capacity_q = '0;
  logic       registered_q = 1'b0;
  logic [4:0] lead_q = '0;

  always_ff @(posedge clk_i) begin
    latency_q    <= latency;
    capacity_q   <= capacity;
    registered_q <= registered;
    lead_q       <= lead;
  end

  // RESET
  logic rst_n = 1'b0;
  always_ff @(posedge clk_i) rst_n <= 1'b1;

  // DUT
  mfh_sym_ev_t                               ev_prefetch;
  mfh_sym_ev_t                               ev_playout;
  logic                                      ev_abandon;
  mfh_slot_state_e [DL_SLOTS-1:0]            slot_state;
  logic            [DL_SLOTS-1:0][SYM_W-1:0] slot_symbol;
  logic                                      advance;
  logic            [         1:0]            advance_slot;
  logic                                      release_valid;
  logic            [         1:0]            release_slot;
  logic                                      play_start;
  logic            [         1:0]            play_start_slot;
  logic                                      rd_valid;
  logic                                      rd_ready;
  logic            [         1:0]            rd_slot;
  logic signed     [    KS_W-1:0]            rd_k;
  logic                                      rd_data_valid;
  logic                                      rd_data_ready;
  logic            [  BEAT_W-1:0]            pre_data;
  logic                                      pre_valid;
  logic                                      pre_first;
  logic                                      pre_last;
  logic                                      pre_abort;
  logic            [   SYM_W-1:0]            pre_symbol;
  logic            [         2:0]            abandoned;
  logic                                      played;

  mfh_playout dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ev_prefetch_next_i(ev_prefetch),
      .ev_playout_next_i (ev_playout),
      .ev_abandon_i      (ev_abandon),
      .slot_state_i     (slot_state),
      .slot_symbol_i    (slot_symbol),
      .advance_o        (advance),
      .advance_slot_o   (advance_slot),
      .release_o        (release_valid),
      .release_slot_o   (release_slot),
      .play_start_o     (play_start),
      .play_start_slot_o(play_start_slot),
      .rd_valid_o       (rd_valid),
      .rd_ready_i       (rd_ready),
      .rd_slot_o        (rd_slot),
      .rd_k_o           (rd_k),
      .rd_data_i        ('0),
      .rd_data_valid_i  (rd_data_valid),
      .rd_data_ready_o  (rd_data_ready),
      .rd_discard_i     (1'b0),
      .pre_data_o       (pre_data),
      .pre_valid_o      (pre_valid),
      .pre_first_o      (pre_first),
      .pre_last_o       (pre_last),
      .pre_abort_o      (pre_abort),
      .pre_symbol_o     (pre_symbol),
      .abandoned_o      (abandoned),
      .played_o         (played)
  );

  // RING
  // Slots are given to consecutive symbols in ring order when FREE
  mfh_slot_state_e [DL_SLOTS-1:0]            state_q = {DL_SLOTS{SLOT_FREE}};
  logic            [DL_SLOTS-1:0][SYM_W-1:0] symbol_q = '0;
  logic            [DL_SLOTS-1:0][      1:0] clear_q = '0;
  logic            [         1:0]            alloc_ptr_q = '0;
  logic            [   SYM_W-1:0]            next_open_q = '0;  // next symbol to open
  logic            [   SYM_W-1:0]            next_fetch_q = '0;  // next symbol to prefetch

  assign slot_state  = state_q;
  assign slot_symbol = symbol_q;
  assign ev_abandon  = abandon_go && rst_n;

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      for (int slot = 0; slot < DL_SLOTS; slot++) begin
        if (state_q[slot] == SLOT_CLEAR) begin
          if (clear_q[slot] == 2'(CLEAR_LEN - 1)) state_q[slot] <= SLOT_FREE;
          clear_q[slot] <= clear_q[slot] + 2'd1;
        end
      end
      if (ev_abandon) begin
        for (int slot = 0; slot < DL_SLOTS; slot++) begin
          if (state_q[slot] inside {SLOT_RECEIVING, SLOT_PLAYING}) begin
            state_q[slot] <= SLOT_CLEAR;
            clear_q[slot] <= '0;
          end
        end
      end else begin
        if (release_valid) begin
          state_q[release_slot] <= SLOT_CLEAR;
          clear_q[release_slot] <= '0;
        end
        if (advance && !(release_valid && release_slot == advance_slot))
          state_q[advance_slot] <= SLOT_PLAYING;
        if (alloc_go && state_q[alloc_ptr_q] == SLOT_FREE) begin
          state_q[alloc_ptr_q]  <= SLOT_RECEIVING;
          symbol_q[alloc_ptr_q] <= next_open_q;
          alloc_ptr_q           <= (alloc_ptr_q == 2'(DL_SLOTS - 1)) ? '0 : alloc_ptr_q + 2'd1;
          next_open_q           <= next_open_q + 1'b1;
        end
      end
    end
  end

  // TIMEBASE
  // Prefetches are announced a cycle ahead of their events, in symbol order
  // to opened symbols, each play-out exactly lead cycles later. Two symbols
  // may wait between prefetch and play-out. An abandon may come with an
  // announcement or in the cycle after it, as a cleared ENABLE does.
  logic         [      1:0][      4:0] wait_q = '0;
  logic         [      1:0]            wait_valid_q = '0;
  logic         [      1:0][SYM_W-1:0] wait_symbol_q = '0;

  logic                                fetch_valid;
  logic                                play_valid;
  logic         [SYM_W-1:0]            play_symbol;
  mfh_sym_cfg_t                        sym_cfg;

  assign fetch_valid = prefetch_go && rst_n && next_fetch_q != next_open_q && !(&wait_valid_q);
  assign play_valid  = (wait_valid_q[0] && wait_q[0] == lead - 5'd1) ||
                       (wait_valid_q[1] && wait_q[1] == lead - 5'd1);
  assign play_symbol = (wait_valid_q[0] && wait_q[0] == lead - 5'd1) ? wait_symbol_q[0]
                                                                      : wait_symbol_q[1];
  assign sym_cfg = {LAYER_CNT_W'(16), PRB_W'(PRBS)};
  assign ev_prefetch = {fetch_valid, next_fetch_q, sym_cfg};
  assign ev_playout = {play_valid, play_symbol, sym_cfg};

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      for (int w = 0; w < 2; w++) begin
        wait_q[w] <= wait_q[w] + 5'd1;
        if (wait_q[w] == lead - 5'd1) wait_valid_q[w] <= 1'b0;
      end
      if (fetch_valid) begin
        next_fetch_q <= next_fetch_q + 1'b1;
        if (!wait_valid_q[0]) begin
          wait_valid_q[0]  <= 1'b1;
          wait_q[0]        <= '0;
          wait_symbol_q[0] <= next_fetch_q;
        end else begin
          wait_valid_q[1]  <= 1'b1;
          wait_q[1]        <= '0;
          wait_symbol_q[1] <= next_fetch_q;
        end
      end
      if (ev_abandon) begin
        wait_valid_q <= '0;
        next_fetch_q <= next_open_q;
      end
    end
  end

  // CTB READ PORT
  // Requests come out in order after exactly latency cycles into an elastic
  // buffer, and at most capacity are held or in flight. The ready is either
  // combinational or registered like the buffer's own credit. Random holds
  // are left to the unit bench.
  logic [PIPE_LEN-1:0] pipe_q = '0;
  logic [         4:0] queued_q = '0;
  logic [         4:0] inflight;
  logic [         4:0] outstanding;
  logic                credit_q = 1'b0;
  logic                arrive;

  always_comb begin
    inflight = '0;
    for (int i = 0; i < PIPE_LEN; i++) inflight = inflight + 5'(pipe_q[i] && (i < latency - 1));
  end

  assign arrive = pipe_q[latency-4'd2];
  assign rd_data_valid = queued_q != '0;
  assign outstanding = inflight + queued_q;
  assign rd_ready = rst_n && (registered ? credit_q : outstanding < 5'(capacity));

  always_ff @(posedge clk_i) begin
    pipe_q <= {pipe_q[PIPE_LEN-2:0], rd_valid && rd_ready};
    queued_q <= queued_q + 5'(arrive) - 5'(rd_data_valid && rd_data_ready);
    credit_q <= rst_n && (outstanding + 5'(rd_valid && rd_ready)
                          - 5'(rd_data_valid && rd_data_ready) < 5'(capacity));
  end

  // PROPERTIES
  playout_checker u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .ev_prefetch_next_i(ev_prefetch),
      .ev_playout_next_i (ev_playout),
      .ev_abandon_i      (ev_abandon),
      .slot_state_i   (slot_state),
      .slot_symbol_i  (slot_symbol),
      .advance_i      (advance),
      .advance_slot_i (advance_slot),
      .release_i      (release_valid),
      .release_slot_i (release_slot),
      .rd_valid_i     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_slot_i      (rd_slot),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_ready_i(rd_data_ready),
      .pre_valid_i    (pre_valid),
      .pre_first_i    (pre_first),
      .pre_last_i     (pre_last),
      .pre_abort_i    (pre_abort),
      .pre_symbol_i   (pre_symbol),
      .abandoned_i    (abandoned)
  );

  // INDUCTION INVARIANTS
  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] FILL = 2'd1;
  localparam logic [1:0] SEND = 2'd2;

  logic [1:0] dut_state;
  logic [SYM_W-1:0] unfetched;  // symbols opened and not yet prefetched
  logic [DL_SLOTS-1:0] in_flight;  // RECEIVING slot prefetched, its request or refusal pending
  logic ring_legal;  // states, pointer, clear counts, the playing slot
  logic ring_symbols;  // occupied slots hold the last symbols opened, in ring order
  logic waits_legal;  // waiting play-outs are the last one or two prefetches
  logic sequencer_legal;  // sequencer counts and the armed symbol agree
  logic reads_balance;  // reads in the port are the sequencer's pending and dropped beats

  assign dut_state = 2'(dut.state_q);
  assign unfetched = next_open_q - next_fetch_q;

  always_comb begin
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      in_flight[slot] = (dut.advance_q && dut.advance_slot_q == 2'(slot))
          || (dut.release_q && dut.refuse_q && dut.release_slot_q == 2'(slot))
          || (dut.collide_q && dut.guard_slot_q == 2'(slot));
    end
  end

  always_comb begin
    ring_legal = (alloc_ptr_q < 2'(DL_SLOTS)) && (unfetched <= SYM_W'(DL_SLOTS));
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      if (!(state_q[slot] inside {SLOT_FREE, SLOT_CLEAR, SLOT_RECEIVING, SLOT_PLAYING})) begin
        ring_legal = 1'b0;
      end
      if (state_q[slot] == SLOT_CLEAR && clear_q[slot] > 2'(CLEAR_LEN - 1)) ring_legal = 1'b0;
      if ((state_q[slot] == SLOT_PLAYING) != (dut_state != IDLE && dut.slot_q == 2'(slot))) begin
        ring_legal = 1'b0;
      end
    end
    if (dut_state != IDLE && (dut.slot_q >= 2'(DL_SLOTS) || symbol_q[dut.slot_q] != dut.symbol_q)) begin
      ring_legal = 1'b0;
    end
    if ((dut.collide_q && dut.guard_slot_q >= 2'(DL_SLOTS))
        || (dut.advance_q && dut.advance_slot_q >= 2'(DL_SLOTS))
        || (dut.release_q && dut.release_slot_q >= 2'(DL_SLOTS))) begin
      ring_legal = 1'b0;
    end
  end

  always_comb begin
    int unsigned waiting;
    ring_symbols = 1'b1;
    waiting      = 0;
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      int unsigned distance;
      logic        guarded;
      distance = (int'(alloc_ptr_q) + 2 * DL_SLOTS - 1 - slot) % DL_SLOTS + 1;
      guarded  = in_flight[slot];
      if (state_q[slot] inside {SLOT_RECEIVING, SLOT_PLAYING}
          && symbol_q[slot] != next_open_q - SYM_W'(distance)) begin
        ring_symbols = 1'b0;
      end
      if (state_q[slot] == SLOT_RECEIVING && !guarded) begin
        waiting = waiting + 1;
        if (SYM_W'(symbol_q[slot] - next_fetch_q) >= unfetched) ring_symbols = 1'b0;
      end
      // A refusal that waited a cycle may be followed by the next prefetch
      if (guarded && !(state_q[slot] == SLOT_RECEIVING
                       && (symbol_q[slot] == next_fetch_q - SYM_W'(1)
                           || (dut.release_q && dut.refuse_q && dut.release_slot_q == 2'(slot)
                               && symbol_q[slot] == next_fetch_q - SYM_W'(2))))) begin
        ring_symbols = 1'b0;
      end
      if (u_check.fetched_q[slot] && u_check.fetched_age_q[slot] > 2'd1) ring_symbols = 1'b0;
      if (u_check.fetched_q[slot] && state_q[slot] == SLOT_RECEIVING
          && !(guarded && u_check.fetched_age_q[slot] == 2'd0)) begin
        ring_symbols = 1'b0;
      end
    end
    if (SYM_W'(waiting) != unfetched) ring_symbols = 1'b0;
  end

  always_comb begin
    waits_legal = 1'b1;
    for (int w = 0; w < 2; w++) begin
      if (wait_valid_q[w] && wait_q[w] > lead - 5'd1) waits_legal = 1'b0;
    end
    if (wait_valid_q == 2'b11) begin
      if (wait_q[0] == wait_q[1]) waits_legal = 1'b0;
      if (wait_symbol_q[wait_q[0]<wait_q[1]?0 : 1] != next_fetch_q - SYM_W'(1)) begin
        waits_legal = 1'b0;
      end
      if (wait_symbol_q[wait_q[0]<wait_q[1]?1 : 0] != next_fetch_q - SYM_W'(2)) begin
        waits_legal = 1'b0;
      end
    end
    if (wait_valid_q == 2'b01 && wait_symbol_q[0] != next_fetch_q - SYM_W'(1)) waits_legal = 1'b0;
    if (wait_valid_q == 2'b10 && wait_symbol_q[1] != next_fetch_q - SYM_W'(1)) waits_legal = 1'b0;
    if (u_check.armed_q && !((wait_valid_q[0] && wait_symbol_q[0] == u_check.armed_symbol_q)
                     || (wait_valid_q[1] && wait_symbol_q[1] == u_check.armed_symbol_q)
                     || (u_check.ev_playout_i.valid
                         && u_check.ev_playout_i.symbol == u_check.armed_symbol_q))) begin
      waits_legal = 1'b0;
    end
  end

  always_comb begin
    sequencer_legal = (u_check.armed_q == (dut_state == FILL)) && (dut_state != 2'd3)
        && (!u_check.armed_q || u_check.armed_symbol_q == dut.symbol_q);
    if (dut_state == IDLE && dut.pending_q != '0) sequencer_legal = 1'b0;
    if (dut_state == FILL && dut.sent_q != '0) sequencer_legal = 1'b0;
    if (dut_state == SEND && dut.drop_q != '0) sequencer_legal = 1'b0;
    if (dut_state != IDLE && (dut.k_total_q != K_W'(K_TOTAL) || dut.issue_k_q > dut.k_total_q
                              || dut.issue_k_q != dut.sent_q + dut.pending_q)) begin
      sequencer_legal = 1'b0;
    end
    if (dut_state == SEND && !pre_valid) sequencer_legal = 1'b0;
    if (pre_valid && !pre_last && dut_state != SEND) sequencer_legal = 1'b0;
    if (pre_valid && !pre_first && 32'(u_check.beats_left_q) + 32'(dut.sent_q) != 32'(K_TOTAL) + 1) begin
      sequencer_legal = 1'b0;
    end
    if (pre_valid && pre_first && (dut.sent_q != K_W'(1) || !u_check.expect_first_q)) begin
      sequencer_legal = 1'b0;
    end
    if ((dut_state != IDLE || pre_valid) && u_check.armed_k_q != K_W'(K_TOTAL)) begin
      sequencer_legal = 1'b0;
    end
  end

  assign reads_balance = (32'(outstanding) == 32'(dut.pending_q) + 32'(dut.drop_q))
      && (outstanding == 5'(u_check.reads_q)) && (outstanding <= 5'(capacity))
      && (!credit_q || outstanding < 5'(capacity));

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assume (latency == latency_q && capacity == capacity_q && registered == registered_q);
      assume (lead == lead_q);
      assume (latency >= 4'd4 && latency <= 4'd8 && latency < capacity);
      assume (capacity >= 4'd6 && capacity <= 4'd9);
      assume (lead >= 5'd12);

      // The read port model returns zero data
      ZeroData : assert (pre_data == '0);

      RingLegal : assert (ring_legal);
      RingSymbols : assert (ring_symbols);
      WaitsLegal : assert (waits_legal);
      SequencerLegal : assert (sequencer_legal);
      ReadsBalance : assert (reads_balance);

      // Reachability
      CoverPlayed : cover (pre_valid && pre_last && !pre_abort);
      CoverPlayedSlowest :
      cover (pre_valid && pre_last && !pre_abort && latency == 4'd8 && lead == 5'd12);
      CoverPlayedLikeBuffer :
      cover (pre_valid && pre_last && !pre_abort && latency == 4'd5
                                     && capacity == 4'd6 && registered && lead == 5'd12);
      CoverAborted : cover (pre_valid && pre_abort);
      CoverRefused : cover (abandoned != '0);
      CoverPlayedAfterRefusal : cover (played && $past(abandoned != '0, 2));
    end
  end

endmodule
