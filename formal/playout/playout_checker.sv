module playout_checker
  import mfh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Play-out ports
    input mfh_sym_ev_t                               ev_prefetch_next_i,
    input mfh_sym_ev_t                               ev_playout_next_i,
    input logic                                      ev_abandon_i,
    input mfh_slot_state_e [DL_SLOTS-1:0]            slot_state_i,
    input logic            [DL_SLOTS-1:0][SYM_W-1:0] slot_symbol_i,
    input logic                                      advance_i,
    input logic            [         1:0]            advance_slot_i,
    input logic                                      release_i,
    input logic            [         1:0]            release_slot_i,
    input logic                                      rd_valid_i,
    input logic                                      rd_ready_i,
    input logic            [         1:0]            rd_slot_i,
    input logic                                      rd_data_valid_i,
    input logic                                      rd_data_ready_i,
    input logic                                      pre_valid_i,
    input logic                                      pre_first_i,
    input logic                                      pre_last_i,
    input logic                                      pre_abort_i,
    input logic            [   SYM_W-1:0]            pre_symbol_i,
    input logic            [         2:0]            abandoned_i
);

  `include "mfh_assert.svh"

  localparam int unsigned READS_W = 5;

  // EVENTS OF THIS CYCLE
  // An event announced in the cycle before stands unless an abandon came
  // with the announcement. An abandon in its own cycle overrides it below.
  mfh_sym_ev_t ev_prefetch_i;
  mfh_sym_ev_t ev_playout_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_prefetch_i <= '0;
      ev_playout_i  <= '0;
    end else begin
      ev_prefetch_i       <= ev_prefetch_next_i;
      ev_prefetch_i.valid <= ev_prefetch_next_i.valid && !ev_abandon_i;
      ev_playout_i        <= ev_playout_next_i;
      ev_playout_i.valid  <= ev_playout_next_i.valid && !ev_abandon_i;
    end
  end

  // ARMED SYMBOL
  // A symbol advanced by the play-out and not abandoned since starts on the
  // cycle after its play-out event and sends K beats without a gap, K from
  // its prefetch snapshot.
  logic             armed_q;  // a symbol is between advance and its first beat
  logic [SYM_W-1:0] armed_symbol_q;
  logic [  K_W-1:0] armed_k_q;
  logic             expect_first_q;
  logic [  K_W-1:0] beats_left_q;
  logic             armed_plays;

  assign armed_plays = armed_q && ev_playout_i.valid && ev_playout_i.symbol == armed_symbol_q
                       && !ev_abandon_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q        <= 1'b0;
      armed_symbol_q <= '0;
      armed_k_q      <= '0;
      expect_first_q <= 1'b0;
      beats_left_q   <= '0;
    end else begin
      expect_first_q <= armed_plays;
      if (advance_i && !ev_abandon_i) begin
        armed_q        <= 1'b1;
        armed_symbol_q <= ev_prefetch_i.symbol;
        armed_k_q      <= K_W'(RE_PER_PRB * ev_prefetch_i.cfg.prbs);
      end
      if (ev_abandon_i || armed_plays) armed_q <= 1'b0;
      if (pre_valid_i) beats_left_q <= pre_first_i ? armed_k_q - K_W'(1) : beats_left_q - K_W'(1);
    end
  end

  // READS IN FLIGHT
  // Accepted column reads whose beats have not been taken yet
  logic [READS_W-1:0] reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + READS_W'(rd_valid_i && rd_ready_i)
                 - READS_W'(rd_data_valid_i && rd_data_ready_i);
    end
  end

  // REFUSED SLOTS
  // Cycles a slot has stayed RECEIVING since its symbol's prefetch
  logic [DL_SLOTS-1:0]      fetched_q;
  logic [DL_SLOTS-1:0][1:0] fetched_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q     <= '0;
      fetched_age_q <= '0;
    end else begin
      for (int slot = 0; slot < DL_SLOTS; slot++) begin
        if (slot_state_i[slot] != SLOT_RECEIVING) begin
          fetched_q[slot] <= 1'b0;
        end else if (ev_prefetch_i.valid && !ev_abandon_i
                     && ev_prefetch_i.symbol == slot_symbol_i[slot]) begin
          fetched_q[slot]     <= 1'b1;
          fetched_age_q[slot] <= '0;
        end else if (fetched_q[slot] && fetched_age_q[slot] != 2'd3) begin
          fetched_age_q[slot] <= fetched_age_q[slot] + 2'd1;
        end
      end
    end
  end

  // PROPERTIES
  logic [1:0] playing_count;
  logic       refused_returned;
  logic       release_receiving;

  always_comb begin
    playing_count    = '0;
    refused_returned = 1'b1;
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      playing_count = playing_count + 2'(slot_state_i[slot] == SLOT_PLAYING);
      if (fetched_q[slot] && fetched_age_q[slot] >= 2'd2) refused_returned = 1'b0;
    end
  end

  // Requests made in the cycle of an abandon are ignored by the ring, and
  // the refusal count of that cycle is dropped by mfh_top
  logic refused;

  assign release_receiving = release_i && !ev_abandon_i && (release_slot_i < 2'(DL_SLOTS))
                             && slot_state_i[release_slot_i] == SLOT_RECEIVING;
  assign refused = abandoned_i == 3'd1 && !ev_abandon_i;

  // K comes from the prefetch snapshot alone
  logic unused_playout_cfg;
  assign unused_playout_cfg = ^{ev_playout_i.cfg, ev_playout_next_i.cfg};

`ifdef FORMAL
  // PREVIOUS CYCLE
  // The concurrent forms below use |=> and $past instead
  logic beat_open_q;  // a beat that was not the last left
  logic abandon_open_q;  // and the step came in its cycle
  logic abandon_q;
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_open_q    <= 1'b0;
      abandon_open_q <= 1'b0;
      abandon_q      <= 1'b0;
      abort_q        <= 1'b0;
    end else begin
      beat_open_q    <= pre_valid_i && !pre_last_i;
      abandon_open_q <= pre_valid_i && !pre_last_i && ev_abandon_i;
      abandon_q      <= ev_abandon_i;
      abort_q        <= pre_abort_i;
    end
  end

  logic first_on_instant;
  logic first_only_there;
  logic kth_is_last;
  logic last_is_kth;
  logic none_left;
  logic no_gap;
  logic abort_ends;
  logic abort_on_step;
  logic quiet_after_abort;
  logic one_playing;
  logic read_playing;
  logic advance_receiving;
  logic release_occupied;
  logic refusal_counted;

  assign first_on_instant  = !expect_first_q
                             || (pre_valid_i && pre_first_i && pre_symbol_i == armed_symbol_q);
  assign first_only_there = !pre_first_i || expect_first_q;
  assign kth_is_last = !(pre_valid_i && !pre_last_i) || pre_first_i || beats_left_q != K_W'(1);
  assign last_is_kth       = !(pre_valid_i && pre_last_i && !pre_abort_i)
                             || (pre_first_i ? armed_k_q == K_W'(1) : beats_left_q == K_W'(1));
  assign none_left = !(pre_valid_i && pre_last_i && !pre_abort_i) || reads_q == '0;
  assign no_gap = !beat_open_q || (pre_valid_i && !pre_first_i);
  assign abort_ends = !abandon_open_q || (pre_last_i && pre_abort_i);
  assign abort_on_step = !pre_abort_i || (pre_valid_i && pre_last_i && abandon_q);
  assign quiet_after_abort = !abort_q || !pre_valid_i;
  assign one_playing = playing_count <= 2'd1;
  assign read_playing      = !rd_valid_i || (rd_slot_i < 2'(DL_SLOTS)
                                             && slot_state_i[rd_slot_i] == SLOT_PLAYING);
  assign advance_receiving = !advance_i || (advance_slot_i < 2'(DL_SLOTS)
                                            && slot_state_i[advance_slot_i] == SLOT_RECEIVING);
  assign release_occupied  = !release_i || (release_slot_i < 2'(DL_SLOTS)
      && slot_state_i[release_slot_i] inside {SLOT_RECEIVING, SLOT_PLAYING});
  assign refusal_counted   = (refused == release_receiving)
                             && (abandoned_i == '0 || abandoned_i == 3'd1);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FirstOnInstant : assert (first_on_instant);
      FirstOnlyThere : assert (first_only_there);
      KthBeatIsLast : assert (kth_is_last);
      LastIsKthBeat : assert (last_is_kth);
      NoneLeftBehind : assert (none_left);
      NoGapInSymbol : assert (no_gap);
      AbortEndsSymbol : assert (abort_ends);
      AbortOnStep : assert (abort_on_step);
      QuietAfterAbort : assert (quiet_after_abort);
      OnePlaying : assert (one_playing);
      ReadPlayingSlot : assert (read_playing);
      AdvanceReceiving : assert (advance_receiving);
      ReleaseOccupied : assert (release_occupied);
      RefusedSlotReturned : assert (refused_returned);
      RefusalCounted : assert (refusal_counted);
    end
  end
`else
  `MFH_ASSERT(FirstOnInstant,
              expect_first_q |-> pre_valid_i && pre_first_i && pre_symbol_i == armed_symbol_q,
              clk_i, rst_ni)
  `MFH_ASSERT(FirstOnlyThere, pre_first_i |-> expect_first_q, clk_i, rst_ni)
  `MFH_ASSERT(KthBeatIsLast, pre_valid_i && !pre_last_i && !pre_first_i |-> beats_left_q != K_W'(1),
              clk_i, rst_ni)
  `MFH_ASSERT(
      LastIsKthBeat,
      pre_valid_i && pre_last_i && !pre_abort_i |-> (pre_first_i ? armed_k_q == K_W'(1) : beats_left_q == K_W'(1)),
      clk_i, rst_ni)
  `MFH_ASSERT(NoneLeftBehind, pre_valid_i && pre_last_i && !pre_abort_i |-> reads_q == '0, clk_i,
              rst_ni)
  `MFH_ASSERT(NoGapInSymbol, pre_valid_i && !pre_last_i |=> pre_valid_i && !pre_first_i, clk_i,
              rst_ni)
  `MFH_ASSERT(AbortEndsSymbol,
              pre_valid_i && !pre_last_i && ev_abandon_i |=> pre_last_i && pre_abort_i, clk_i,
              rst_ni)
  `MFH_ASSERT(AbortOnStep, pre_abort_i |-> pre_valid_i && pre_last_i && $past(ev_abandon_i), clk_i,
              rst_ni)
  `MFH_ASSERT(QuietAfterAbort, pre_abort_i |=> !pre_valid_i, clk_i, rst_ni)
  `MFH_ASSERT(OnePlaying, playing_count <= 2'd1, clk_i, rst_ni)
  `MFH_ASSERT(ReadPlayingSlot,
              rd_valid_i |-> rd_slot_i < 2'(DL_SLOTS) && slot_state_i[rd_slot_i] == SLOT_PLAYING,
              clk_i, rst_ni)
  `MFH_ASSERT(
      AdvanceReceiving,
      advance_i |-> advance_slot_i < 2'(DL_SLOTS) && slot_state_i[advance_slot_i] == SLOT_RECEIVING,
      clk_i, rst_ni)
  `MFH_ASSERT(
      ReleaseOccupied,
      release_i |-> release_slot_i < 2'(DL_SLOTS) && slot_state_i[release_slot_i] inside {SLOT_RECEIVING, SLOT_PLAYING},
      clk_i, rst_ni)
  `MFH_ASSERT(RefusedSlotReturned, refused_returned, clk_i, rst_ni)
  `MFH_ASSERT(RefusalCounted, abandoned_i inside {3'd0, 3'd1} && refused == release_receiving,
              clk_i, rst_ni)
`endif

endmodule
