// Downlink play-out: prefetch, column read sequencing and the precoder beat stream.
module mfh_playout
  import mfh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Timebase events, two cycles ahead of their instants
    input mfh_sym_ev_t ev_prefetch_next_i,
    input mfh_sym_ev_t ev_playout_next_i,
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

  // DECISIONS FOR THE NEXT CYCLE
  logic advance_d, advance_q;
  logic [1:0] advance_slot_d, advance_slot_q;
  logic release_d, release_q;
  logic [1:0] release_slot_d, release_slot_q;
  logic refuse_d, refuse_q;  // the release is a refused prefetch
  logic ready_d, ready_q;
  logic start_d, start_q;  // play-out instant of the armed symbol
  logic collide_d, collide_q;  // refusal meets the last load, its release waits
  logic [1:0] guard_slot_d, guard_slot_q;
  logic [SYM_W-1:0] fetch_symbol_q;
  logic [K_W-1:0] fetch_k_q;
  logic [LAYERS-1:0] fetch_layer_en_q;

  // OUTPUT REGISTER
  logic [BEAT_W-1:0] pre_data_d, pre_data_q;
  logic pre_valid_d, pre_valid_q;
  logic pre_first_d, pre_first_q;
  logic pre_last_d, pre_last_q;
  logic pre_abort_d, pre_abort_q;
  logic [SYM_W-1:0] pre_symbol_d, pre_symbol_q;

  // EVENTS OF THE NEXT CYCLE
  // An abandon seen now withdraws the events announced for the next cycle
  logic prefetch_next;
  logic playout_next;

  assign prefetch_next = ev_prefetch_next_i.valid && !ev_abandon_i;
  assign playout_next  = ev_playout_next_i.valid && !ev_abandon_i;

  // PREFETCH LOOKUP
  // The symbol's slot is the one RECEIVING with its number. It is looked up
  // a cycle before the prefetch event. Between the two cycles such a slot is
  // changed only by this unit and by an abandon, which cancels the decision,
  // and a window opens many cycles before its prefetch.
  logic       fetch_found;
  logic [1:0] fetch_slot;

  always_comb begin
    fetch_found = 1'b0;
    fetch_slot  = '0;
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      if (!fetch_found && slot_state_i[slot] == SLOT_RECEIVING &&
          slot_symbol_i[slot] == ev_prefetch_next_i.symbol) begin
        fetch_found = 1'b1;
        fetch_slot  = 2'(slot);
      end
    end
  end

  // READ HANDSHAKES
  // Beats of an aborted symbol sit ahead of any new ones, so they are taken
  // and discarded before the fill of the next symbol may hold the output.
  // The pop is decided a cycle ahead, so a start cancelled by an abandon in
  // its own cycle still pops the first beat, which is then dropped.
  logic accept;
  logic pop;
  logic fed;
  logic take;
  logic last_load;
  logic play_start;
  logic advance;

  assign rd_valid_o      = (state_q != PLAY_IDLE) && (issue_k_q != k_total_q);
  assign rd_slot_o       = slot_q;
  assign rd_k_o          = KS_W'(issue_k_q);
  assign rd_data_ready_o = ready_q;

  assign accept          = rd_valid_o && rd_ready_i;
  assign pop             = rd_data_valid_i && ready_q;
  assign fed             = pop && drop_q == '0;
  assign take            = fed && !(ev_abandon_i && state_q != PLAY_SEND);
  assign last_load       = take && (sent_q + K_W'(1) == k_total_q);
  assign play_start      = start_q && !ev_abandon_i;
  assign advance         = advance_q && !ev_abandon_i;

  // SEQUENCER
  // An abandon overrides every decision of its cycle, so a symbol whose
  // prefetch or play-out instant is the abandon cycle sends nothing.
  always_comb begin
    state_d    = state_q;
    slot_d     = slot_q;
    symbol_d   = symbol_q;
    k_total_d  = k_total_q;
    issue_k_d  = issue_k_q + K_W'(accept);
    sent_d     = sent_q + K_W'(take);
    pending_d  = pending_q + K_W'(accept) - K_W'(fed);
    drop_d     = drop_q - K_W'(pop && drop_q != '0);
    layer_en_d = layer_en_q;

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

    if (advance) begin
      state_d    = PLAY_FILL;
      slot_d     = advance_slot_q;
      symbol_d   = fetch_symbol_q;
      k_total_d  = fetch_k_q;
      issue_k_d  = '0;
      sent_d     = '0;
      pending_d  = '0;
      layer_en_d = fetch_layer_en_q;
    end
  end

  // NEXT-CYCLE DECISIONS
  // Every ring request, the section table's start and the CTB pop leave
  // from registers, decided here from the next state. A symbol in PLAY_SEND
  // takes a beat in every cycle, so its last load is known a cycle ahead.
  logic last_next;
  logic hit_next;
  logic guard_next;

  assign last_next = state_d == PLAY_SEND && (sent_d + K_W'(1) == k_total_d);
  assign start_d = playout_next && state_d == PLAY_FILL && ev_playout_next_i.symbol == symbol_d;
  assign hit_next = prefetch_next && fetch_found;

  // Prefetch guard: the previous play-out still has a beat to leave at or
  // after this prefetch instant
  assign guard_next = hit_next && state_d != PLAY_IDLE;

  assign advance_d = hit_next && !guard_next;
  assign advance_slot_d = fetch_slot;
  assign ready_d = (drop_d != '0) || state_d == PLAY_SEND || start_d;

  // The ring has one release port. A refusal that meets the end of a
  // play-out waits one cycle, and an abandon in that cycle takes the slot.
  always_comb begin
    release_d      = 1'b0;
    release_slot_d = slot_d;
    refuse_d       = 1'b0;
    collide_d      = 1'b0;
    guard_slot_d   = guard_slot_q;
    if (collide_q && !ev_abandon_i) begin
      release_d      = 1'b1;
      release_slot_d = guard_slot_q;
      refuse_d       = 1'b1;
    end else if (last_next) begin
      release_d = 1'b1;
      collide_d = guard_next;
    end else if (guard_next) begin
      release_d      = 1'b1;
      release_slot_d = fetch_slot;
      refuse_d       = 1'b1;
    end
    if (collide_d) begin
      guard_slot_d = fetch_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_d) begin
      fetch_symbol_q <= ev_prefetch_next_i.symbol;
      fetch_k_q      <= (K_W'(ev_prefetch_next_i.cfg.prbs) << 3) +
                        (K_W'(ev_prefetch_next_i.cfg.prbs) << 2);
      for (int layer = 0; layer < LAYERS; layer++) begin
        fetch_layer_en_q[layer] <= LAYER_CNT_W'(layer) < ev_prefetch_next_i.cfg.layers;
      end
    end
  end

  assign advance_o         = advance_q;
  assign advance_slot_o    = advance_slot_q;
  assign release_o         = release_q;
  assign release_slot_o    = release_slot_q;
  assign play_start_o      = advance_q;
  assign play_start_slot_o = advance_slot_q;
  assign abandoned_o       = {2'b00, refuse_q};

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
      state_q        <= PLAY_IDLE;
      slot_q         <= '0;
      symbol_q       <= '0;
      k_total_q      <= '0;
      issue_k_q      <= '0;
      sent_q         <= '0;
      pending_q      <= '0;
      drop_q         <= '0;
      layer_en_q     <= '0;
      advance_q      <= 1'b0;
      advance_slot_q <= '0;
      release_q      <= 1'b0;
      release_slot_q <= '0;
      refuse_q       <= 1'b0;
      ready_q        <= 1'b0;
      start_q        <= 1'b0;
      collide_q      <= 1'b0;
      guard_slot_q   <= '0;
      pre_valid_q    <= 1'b0;
      pre_first_q    <= 1'b0;
      pre_last_q     <= 1'b0;
      pre_abort_q    <= 1'b0;
      pre_symbol_q   <= '0;
    end else begin
      state_q        <= state_d;
      slot_q         <= slot_d;
      symbol_q       <= symbol_d;
      k_total_q      <= k_total_d;
      issue_k_q      <= issue_k_d;
      sent_q         <= sent_d;
      pending_q      <= pending_d;
      drop_q         <= drop_d;
      layer_en_q     <= layer_en_d;
      advance_q      <= advance_d;
      advance_slot_q <= advance_slot_d;
      release_q      <= release_d;
      release_slot_q <= release_slot_d;
      refuse_q       <= refuse_d;
      ready_q        <= ready_d;
      start_q        <= start_d;
      collide_q      <= collide_d;
      guard_slot_q   <= guard_slot_d;
      pre_valid_q    <= pre_valid_d;
      pre_first_q    <= pre_first_d;
      pre_last_q     <= pre_last_d;
      pre_abort_q    <= pre_abort_d;
      pre_symbol_q   <= pre_symbol_d;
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
  assign unused_playout_cfg = ^ev_playout_next_i.cfg;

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

  `MFH_ASSERT(FirstAfterPlayoutEvent, $rose(pre_first_o) |-> $past(ev_playout_next_i.valid, 2),
              clk_i, rst_ni)
  `MFH_ASSERT(FirstOnInstant, play_start |=> pre_first_o, clk_i, rst_ni)
  `MFH_ASSERT(FirstBeatReady, start_q |-> rd_data_valid_i, clk_i, rst_ni)
  `MFH_ASSERT(NoGap, pre_valid_o && !pre_last_o |=> pre_valid_o && !pre_first_o, clk_i, rst_ni)
  `MFH_ASSERT(BeatFeed, state_q == PLAY_SEND |-> rd_data_valid_i, clk_i, rst_ni)
  `MFH_ASSERT(KBeats, pre_valid_o && pre_last_o && !pre_abort_o |-> beat_count_q == beat_total_q,
              clk_i, rst_ni)
  `MFH_ASSERT(AbortIsLast, pre_abort_o |-> pre_last_o && pre_valid_o, clk_i, rst_ni)
  `MFH_ASSERT(OnePlayout, playing_count <= 2'd1, clk_i, rst_ni)
  `MFH_ASSERT(AdvanceWhenIdle, advance_o |-> state_q == PLAY_IDLE, clk_i, rst_ni)
  `MFH_ASSERT(AdvanceLongSymbol, advance_o |-> fetch_k_q > K_W'(1), clk_i, rst_ni)
  `MFH_ASSERT(ReleaseOnLastLoad, (release_o && !refuse_q) == last_load, clk_i, rst_ni)
  `MFH_ASSERT(ReleaseLastSlot, release_o && !refuse_q |-> release_slot_o == slot_q, clk_i, rst_ni)
  `MFH_ASSERT(ReadPlayingSlot, rd_valid_o |-> slot_state_i[rd_slot_o] == SLOT_PLAYING, clk_i,
              rst_ni)
  `MFH_ASSERT(ReadHeld, rd_valid_o && !rd_ready_i && !ev_abandon_i |=> rd_valid_o && $stable
                        (rd_k_o) && $stable(rd_slot_o), clk_i, rst_ni)
  `MFH_ASSERT(NoDiscardPlayed, take |-> !rd_discard_i, clk_i, rst_ni)
  `MFH_ASSERT(NoDropWhileSending, state_q == PLAY_SEND |-> drop_q == '0, clk_i, rst_ni)
  `MFH_ASSERT(ReleaseOccupied,
              release_o |-> slot_state_i[release_slot_o] inside {SLOT_RECEIVING, SLOT_PLAYING},
              clk_i, rst_ni)
  `MFH_ASSERT(OneRefusalWaiting, collide_q |-> !collide_d, clk_i, rst_ni)
  `MFH_ASSERT_KNOWN(ControlKnown, {ev_prefetch_next_i.valid, ev_playout_next_i.valid, ev_abandon_i,
                                   rd_ready_i, rd_data_valid_i}, clk_i, rst_ni)
`endif

endmodule
