// Play-out bound: a prefetched symbol's first beat leaves on its instant and K beats follow.
module playout_bound
  import mfh_pkg::*;
(
    input logic       clk_i,
    input logic [3:0] latency,      // CTB request to beat, 4 to 8, held
    input logic [4:0] lead,         // prefetch to play-out, 12 to 16 cycles, held
    input logic       alloc_go,
    input logic       prefetch_go,
    input logic       abandon_go
);

  localparam int unsigned CTB_CAP = 9;  // below K, so reads and beats overlap
  localparam int unsigned PRBS = 1;
  localparam int unsigned PIPE_LEN = 8;
  localparam int unsigned CLEAR_LEN = 3;

  // Choices held for the whole trace
  logic [3:0] latency_q = '0;
  logic [4:0] lead_q = '0;

  always_ff @(posedge clk_i) begin
    latency_q <= latency;
    lead_q    <= lead;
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
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ev_prefetch_i    (ev_prefetch),
      .ev_playout_i     (ev_playout),
      .ev_abandon_i     (ev_abandon),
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
  // Prefetches go in symbol order to opened symbols, each play-out exactly
  // lead cycles later. Two symbols may wait between prefetch and play-out.
  logic         [      1:0][      4:0] wait_q = '0;
  logic         [      1:0]            wait_valid_q = '0;
  logic         [      1:0][SYM_W-1:0] wait_symbol_q = '0;

  logic                                fetch_valid;
  logic                                play_valid;
  logic         [SYM_W-1:0]            play_symbol;
  mfh_sym_cfg_t                        sym_cfg;

  assign fetch_valid = prefetch_go && rst_n && !ev_abandon && next_fetch_q != next_open_q &&
                       !(&wait_valid_q);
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
  // buffer. Random holds are left to the unit bench.
  logic [PIPE_LEN-1:0] pipe_q = '0;
  logic [         4:0] queued_q = '0;
  logic [         4:0] inflight;
  logic                arrive;

  always_comb begin
    inflight = '0;
    for (int i = 0; i < PIPE_LEN; i++) inflight = inflight + 5'(pipe_q[i] && (i < latency - 1));
  end

  assign arrive = pipe_q[latency-4'd2];
  assign rd_data_valid = queued_q != '0;
  assign rd_ready = rst_n && (inflight + queued_q < 5'(CTB_CAP));

  always_ff @(posedge clk_i) begin
    pipe_q   <= {pipe_q[PIPE_LEN-2:0], rd_valid && rd_ready};
    queued_q <= queued_q + 5'(arrive) - 5'(rd_data_valid && rd_data_ready);
  end

  // PROPERTIES
  // A symbol advanced by the play-out and not abandoned since starts on the
  // cycle after its play-out event and sends K beats without a gap.
  logic             armed_q = 1'b0;  // a symbol is between advance and its first beat
  logic [SYM_W-1:0] armed_symbol_q = '0;
  logic             expect_first_q = 1'b0;
  logic [      5:0] beats_left_q = '0;
  logic [      5:0] k_total;

  assign k_total = 6'(12 * PRBS);

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      expect_first_q <= 1'b0;
      if (advance && !ev_abandon) begin
        armed_q        <= 1'b1;
        armed_symbol_q <= ev_prefetch.symbol;
      end
      if (ev_abandon) armed_q <= 1'b0;
      if (armed_q && ev_playout.valid && ev_playout.symbol == armed_symbol_q && !ev_abandon) begin
        armed_q        <= 1'b0;
        expect_first_q <= 1'b1;
      end
      if (pre_valid) beats_left_q <= pre_first ? k_total - 6'd1 : beats_left_q - 6'd1;
    end
  end

  // Cycles a slot has stayed RECEIVING since its symbol's prefetch
  logic [DL_SLOTS-1:0]      fetched_q = '0;
  logic [DL_SLOTS-1:0][1:0] fetched_age_q = '0;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      if (state_q[slot] != SLOT_RECEIVING) begin
        fetched_q[slot] <= 1'b0;
      end else if (fetch_valid && next_fetch_q == symbol_q[slot]) begin
        fetched_q[slot]     <= 1'b1;
        fetched_age_q[slot] <= '0;
      end else if (fetched_q[slot] && fetched_age_q[slot] != 2'd3) begin
        fetched_age_q[slot] <= fetched_age_q[slot] + 2'd1;
      end
    end
  end

  logic [1:0] playing_count;

  always_comb begin
    playing_count = '0;
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      playing_count = playing_count + 2'(state_q[slot] == SLOT_PLAYING);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assume (latency == latency_q && lead == lead_q);
      assume (latency >= 4'd4 && latency <= 4'd8);
      assume (lead >= 5'd12 && lead <= 5'd16);

      // First beat on the instant, and only there
      if (expect_first_q) assert (pre_valid && pre_first && pre_symbol == armed_symbol_q);
      if (pre_first) assert (expect_first_q);

      // K beats without a gap, an abort ends the symbol on the next beat
      if (pre_valid && !pre_last) assert (beats_left_q != 6'd1 || pre_first);
      if (pre_valid && pre_last && !pre_abort) begin
        assert (pre_first ? k_total == 6'd1 : beats_left_q == 6'd1);
        assert (inflight == '0 && queued_q == '0);  // no beat of another symbol left behind
      end
      if ($past(pre_valid && !pre_last)) assert (pre_valid && !pre_first);
      if ($past(pre_valid && !pre_last && ev_abandon)) assert (pre_last && pre_abort);
      if (pre_abort) assert (pre_valid && pre_last && $past(ev_abandon));
      if ($past(pre_abort)) assert (!pre_valid);

      // Ring ownership
      assert (playing_count <= 2'd1);
      if (rd_valid) assert (slot_state[rd_slot] == SLOT_PLAYING);
      if (advance) assert (slot_state[advance_slot] == SLOT_RECEIVING);
      if (release_valid) begin
        assert (slot_state[release_slot] == SLOT_RECEIVING ||
                slot_state[release_slot] == SLOT_PLAYING);
      end
      assert (pre_data == '0);

      // A symbol refused at its prefetch gives its slot back within two
      // cycles and is counted once
      for (int slot = 0; slot < DL_SLOTS; slot++) begin
        if (fetched_q[slot]) assert (fetched_age_q[slot] < 2'd2);
      end
      if (release_valid && slot_state[release_slot] == SLOT_RECEIVING) assert (abandoned == 3'd1);
      if (abandoned != '0) begin
        assert (abandoned == 3'd1 && release_valid && slot_state[release_slot] == SLOT_RECEIVING);
      end

      // Reachability of the cases above
      cover (pre_valid && pre_last && !pre_abort);
      cover (pre_valid && pre_last && !pre_abort && latency == 4'd8 && lead == 5'd12);
      cover (pre_valid && pre_abort);
      cover (abandoned != '0);
      cover (played && $past(abandoned != '0, 2));
    end
  end

endmodule
