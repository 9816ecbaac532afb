// Downlink play-out: prefetch, column read sequencing and the precoder beat stream.
module mfh_playout
  import mfh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Timebase events, one cycle ahead of their instants
    input mfh_sym_ev_t ev_prefetch_i,
    input mfh_sym_ev_t ev_playout_i,
    input logic        ev_abandon_i,

    // DL ring
    input  mfh_slot_state_e [DL_SLOTS-1:0]            slot_state_i,
    input  logic            [DL_SLOTS-1:0][SYM_W-1:0] slot_symbol_i,
    output logic                                      advance_o,
    output logic            [         1:0]            advance_slot_o,
    output logic                                      release_o,
    output logic            [         1:0]            release_slot_o,

    // Section table
    output logic       play_start_o,
    output logic [1:0] play_start_slot_o,

    // DL CTB column reads
    output logic                     rd_valid_o,
    input  logic                     rd_ready_i,
    output logic        [       1:0] rd_slot_o,
    output logic signed [  KS_W-1:0] rd_k_o,
    input  logic        [BEAT_W-1:0] rd_data_i,
    input  logic                     rd_data_valid_i,
    output logic                     rd_data_ready_o,
    input  logic                     rd_discard_i,

    // Precoder
    output logic [BEAT_W-1:0] pre_data_o,
    output logic              pre_valid_o,
    output logic              pre_first_o,
    output logic              pre_last_o,
    output logic              pre_abort_o,
    output logic [ SYM_W-1:0] pre_symbol_o,

    // Counter events
    output logic [2:0] abandoned_o,
    output logic       played_o
);

  `include "mfh_assert.svh"

  typedef enum logic [1:0] {
    PLAY_IDLE,
    PLAY_FILL,  // slot PLAYING, reads fill the CTB output and hold
    PLAY_SEND   // one beat per cycle to the precoder
  } play_state_e;

  // STATE
  play_state_e state_d, state_q;
  logic [1:0] slot_d, slot_q;
  logic [SYM_W-1:0] symbol_d, symbol_q;
  logic [K_W-1:0] k_total_d, k_total_q;  // K of the symbol's snapshot
  logic [K_W-1:0] issue_k_d, issue_k_q;  // next column to request
  logic [K_W-1:0] sent_d, sent_q;  // beats loaded into the output register
  logic [K_W-1:0] pending_d, pending_q;  // requests accepted, beats not yet taken
  logic [K_W-1:0] drop_d, drop_q;  // beats of an aborted symbol still to discard
  logic [LAYERS-1:0] layer_en_d, layer_en_q;
  logic guard_pending_d, guard_pending_q;
  logic [1:0] guard_slot_d, guard_slot_q;

  // OUTPUT REGISTER
  logic [BEAT_W-1:0] pre_data_d, pre_data_q;
  logic pre_valid_d, pre_valid_q;
  logic pre_first_d, pre_first_q;
  logic pre_last_d, pre_last_q;
  logic pre_abort_d, pre_abort_q;
  logic [SYM_W-1:0] pre_symbol_d, pre_symbol_q;

  // PREFETCH LOOKUP
  // The symbol's slot is the one RECEIVING with its number
  logic       fetch_found;
  logic [1:0] fetch_slot;

  always_comb begin
    fetch_found = 1'b0;
    fetch_slot  = '0;
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      if (!fetch_found && slot_state_i[slot] == SLOT_RECEIVING &&
          slot_symbol_i[slot] == ev_prefetch_i.symbol) begin
        fetch_found = 1'b1;
        fetch_slot  = 2'(slot);
      end
    end
  end

  // EVENT DECODE
  // An abandon overrides every other event of its cycle, so a symbol whose
  // prefetch or play-out instant is the step cycle sends nothing.
  logic prefetch_hit;
  logic play_start;
  logic last_load;
  logic take;
  logic accept;
  logic guard;
  logic guard_now;

  assign prefetch_hit = ev_prefetch_i.valid && !ev_abandon_i && fetch_found;
  assign play_start   = ev_playout_i.valid && !ev_abandon_i && state_q == PLAY_FILL &&
                        ev_playout_i.symbol == symbol_q;

  // READ HANDSHAKES
  // Beats of an aborted symbol sit ahead of any new ones, so they are taken
  // and discarded before the fill of the next symbol may hold the output.
  assign rd_valid_o = (state_q != PLAY_IDLE) && (issue_k_q != k_total_q);
  assign rd_slot_o = slot_q;
  assign rd_k_o = KS_W'(issue_k_q);
  assign rd_data_ready_o = (drop_q != '0) || state_q == PLAY_SEND || play_start;

  assign accept = rd_valid_o && rd_ready_i;
  assign take = rd_data_valid_i && rd_data_ready_o && drop_q == '0;
  assign last_load = take && (sent_q + K_W'(1) == k_total_q);

  // Prefetch guard: the previous play-out still has a beat to leave at or
  // after this prefetch instant
  assign guard = prefetch_hit && state_q != PLAY_IDLE;
  assign guard_now = guard && !(last_load && !ev_abandon_i);

  // RING CONTROL
  // The ring has one release port. A guard release that meets the end of a
  // play-out waits one cycle, and an abandon in that cycle takes the slot.
  always_comb begin
    release_o      = 1'b0;
    release_slot_o = slot_q;
    abandoned_o    = '0;
    if (!ev_abandon_i) begin
      if (guard_pending_q) begin
        release_o      = 1'b1;
        release_slot_o = guard_slot_q;
        abandoned_o    = 3'd1;
      end else if (last_load) begin
        release_o      = 1'b1;
        release_slot_o = slot_q;
      end else if (guard_now) begin
        release_o      = 1'b1;
        release_slot_o = fetch_slot;
        abandoned_o    = 3'd1;
      end
    end
  end

  assign advance_o         = prefetch_hit && !guard;
  assign advance_slot_o    = fetch_slot;
  assign play_start_o      = advance_o;
  assign play_start_slot_o = fetch_slot;

  // SEQUENCER
  always_comb begin
    state_d         = state_q;
    slot_d          = slot_q;
    symbol_d        = symbol_q;
    k_total_d       = k_total_q;
    issue_k_d       = issue_k_q + K_W'(accept);
    sent_d          = sent_q + K_W'(take);
    pending_d       = pending_q + K_W'(accept) - K_W'(take);
    drop_d          = drop_q - K_W'(rd_data_valid_i && drop_q != '0);
    layer_en_d      = layer_en_q;
    guard_pending_d = 1'b0;
    guard_slot_d    = guard_slot_q;

    if (guard && !guard_now && !ev_abandon_i) begin
      guard_pending_d = 1'b1;
      guard_slot_d    = fetch_slot;
    end

    if (ev_abandon_i) begin
      // Reads still in the CTB belong to the abandoned symbol
      state_d   = PLAY_IDLE;
      drop_d    = drop_d + pending_d;
      pending_d = '0;
    end else if (last_load) begin
      state_d = PLAY_IDLE;
    end else if (play_start) begin
      state_d = PLAY_SEND;
    end

    if (advance_o) begin
      state_d   = PLAY_FILL;
      slot_d    = fetch_slot;
      symbol_d  = ev_prefetch_i.symbol;
      k_total_d = (K_W'(ev_prefetch_i.cfg.prbs) << 3) + (K_W'(ev_prefetch_i.cfg.prbs) << 2);
      issue_k_d = '0;
      sent_d    = '0;
      pending_d = '0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        layer_en_d[layer] = LAYER_CNT_W'(layer) < ev_prefetch_i.cfg.layers;
      end
    end
  end

  // BEAT OUTPUT
  // Lanes at or above the symbol's layer count are forced to zero
  always_comb begin
    pre_valid_d  = take;
    pre_first_d  = take && sent_q == '0;
    pre_last_d   = take && (last_load || ev_abandon_i);
    pre_abort_d  = take && ev_abandon_i;
    pre_symbol_d = take ? symbol_q : '0;
    pre_data_d   = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (layer_en_q[layer]) pre_data_d[layer*RE_W+:RE_W] = rd_data_i[layer*RE_W+:RE_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= PLAY_IDLE;
      slot_q          <= '0;
      symbol_q        <= '0;
      k_total_q       <= '0;
      issue_k_q       <= '0;
      sent_q          <= '0;
      pending_q       <= '0;
      drop_q          <= '0;
      layer_en_q      <= '0;
      guard_pending_q <= 1'b0;
      guard_slot_q    <= '0;
      pre_valid_q     <= 1'b0;
      pre_first_q     <= 1'b0;
      pre_last_q      <= 1'b0;
      pre_abort_q     <= 1'b0;
      pre_symbol_q    <= '0;
    end else begin
      state_q         <= state_d;
      slot_q          <= slot_d;
      symbol_q        <= symbol_d;
      k_total_q       <= k_total_d;
      issue_k_q       <= issue_k_d;
      sent_q          <= sent_d;
      pending_q       <= pending_d;
      drop_q          <= drop_d;
      layer_en_q      <= layer_en_d;
      guard_pending_q <= guard_pending_d;
      guard_slot_q    <= guard_slot_d;
      pre_valid_q     <= pre_valid_d;
      pre_first_q     <= pre_first_d;
      pre_last_q      <= pre_last_d;
      pre_abort_q     <= pre_abort_d;
      pre_symbol_q    <= pre_symbol_d;
    end
  end

  // The data register has no reset, so the port is gated to zero between beats
  always_ff @(posedge clk_i) begin
    if (take) begin
      pre_data_q <= pre_data_d;
    end
  end

  assign pre_data_o   = pre_valid_q ? pre_data_q : '0;
  assign pre_valid_o  = pre_valid_q;
  assign pre_first_o  = pre_first_q;
  assign pre_last_o   = pre_last_q;
  assign pre_abort_o  = pre_abort_q;
  assign pre_symbol_o = pre_symbol_q;
  assign played_o     = pre_last_q && !pre_abort_q;

  // K and the layer count are taken from the prefetch's snapshot
  logic unused_playout_cfg;
  assign unused_playout_cfg = ^ev_playout_i.cfg;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Beats of the current symbol, counted apart from the sequencer
  logic [K_W-1:0] beat_count_q;
  logic [K_W-1:0] beat_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
      beat_total_q <= '0;
    end else begin
      if (pre_valid_d) beat_count_q <= pre_first_d ? K_W'(1) : beat_count_q + K_W'(1);
      if (play_start) beat_total_q <= k_total_q;
    end
  end

  logic [1:0] playing_count;

  always_comb begin
    playing_count = '0;
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      playing_count = playing_count + 2'(slot_state_i[slot] == SLOT_PLAYING);
    end
  end

  `MFH_ASSERT(FirstAfterPlayoutEvent, $rose(pre_first_o) |-> $past(ev_playout_i.valid), clk_i,
              rst_ni)
  `MFH_ASSERT(FirstOnInstant, play_start |=> pre_first_o, clk_i, rst_ni)
  `MFH_ASSERT(FirstBeatReady, play_start |-> rd_data_valid_i, clk_i, rst_ni)
  `MFH_ASSERT(NoGap, pre_valid_o && !pre_last_o |=> pre_valid_o && !pre_first_o, clk_i, rst_ni)
  `MFH_ASSERT(BeatFeed, state_q == PLAY_SEND |-> rd_data_valid_i, clk_i, rst_ni)
  `MFH_ASSERT(KBeats, pre_valid_o && pre_last_o && !pre_abort_o |-> beat_count_q == beat_total_q,
              clk_i, rst_ni)
  `MFH_ASSERT(AbortIsLast, pre_abort_o |-> pre_last_o && pre_valid_o, clk_i, rst_ni)
  `MFH_ASSERT(OnePlayout, playing_count <= 2'd1, clk_i, rst_ni)
  `MFH_ASSERT(AdvanceWhenIdle, advance_o |-> state_q == PLAY_IDLE, clk_i, rst_ni)
  `MFH_ASSERT(ReadPlayingSlot, rd_valid_o |-> slot_state_i[rd_slot_o] == SLOT_PLAYING, clk_i,
              rst_ni)
  `MFH_ASSERT(ReadHeld, rd_valid_o && !rd_ready_i && !ev_abandon_i |=> rd_valid_o && $stable
                        (rd_k_o) && $stable(rd_slot_o), clk_i, rst_ni)
  `MFH_ASSERT(NoDiscardPlayed, take |-> !rd_discard_i, clk_i, rst_ni)
  `MFH_ASSERT(NoDropWhileSending, state_q == PLAY_SEND |-> drop_q == '0, clk_i, rst_ni)
  `MFH_ASSERT(ReleaseOccupied,
              release_o |-> slot_state_i[release_slot_o] inside {SLOT_RECEIVING, SLOT_PLAYING},
              clk_i, rst_ni)
  `MFH_ASSERT(OneGuardPending, guard_pending_q |-> !(guard && !guard_now), clk_i, rst_ni)
  `MFH_ASSERT_KNOWN(ControlKnown, {ev_prefetch_i.valid, ev_playout_i.valid, ev_abandon_i,
                                   rd_ready_i, rd_data_valid_i}, clk_i, rst_ni)
`endif

endmodule
