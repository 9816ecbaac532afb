// Combiner intake: column writes into the UL buffer and symbol completion.
module mfh_ul_intake
  import mfh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Combiner
    input  logic [BEAT_W-1:0] comb_data_i,
    input  logic              comb_valid_i,
    input  logic              comb_first_i,
    input  logic [ SYM_W-1:0] comb_symbol_i,
    output logic              comb_ready_o,

    // Contexts
    input  logic [UL_CONTEXTS-1:0]            ctx_open_i,      // live and not yet started
    input  logic [UL_CONTEXTS-1:0][SYM_W-1:0] ctx_symbol_i,
    input  logic [UL_CONTEXTS-1:0][PRB_W-1:0] ctx_prbs_i,
    input  logic [UL_CONTEXTS-1:0]            ctx_free_i,      // freed by the contexts this cycle
    input  logic [   UL_SLOTS-1:0]            slot_full_i,     // held by a full context
    input  logic                              abandon_i,
    output logic                              claim_o,
    output logic [   UL_CTX_W-1:0]            claim_ctx_o,
    output logic                              drop_o,
    output logic [   UL_CTX_W-1:0]            drop_ctx_o,
    output logic                              overrun_o,
    output logic [            1:0]            overrun_slot_o,
    output logic                              complete_o,
    output logic [   UL_CTX_W-1:0]            complete_ctx_o,
    output logic                              landing_o,       // K-th column not yet in the banks
    output logic [   UL_CTX_W-1:0]            landing_ctx_o,
    output logic [            1:0]            landing_slot_o,

    // UL buffer slot ring
    output logic                           ring_alloc_o,
    output logic            [   SYM_W-1:0] ring_alloc_symbol_o,
    input  logic                           ring_alloc_ok_i,
    input  logic            [         1:0] ring_alloc_slot_i,
    output logic                           ring_advance_o,
    output logic            [         1:0] ring_advance_slot_o,
    input  mfh_slot_state_e [UL_SLOTS-1:0] slot_state_i,

    // UL buffer column writes
    output logic                     wr_valid_o,
    output logic        [       1:0] wr_slot_o,
    output logic signed [  KS_W-1:0] wr_k_o,
    output logic        [ LANES-1:0] wr_lane_en_o,
    output logic        [BEAT_W-1:0] wr_data_o,
    input  logic                     wr_discard_i,

    // Counter event
    output logic incomplete_o
);

  `include "mfh_assert.svh"

  localparam int unsigned OWED_W = 3;

  typedef enum logic [1:0] {
    PHASE_IDLE,  // beats are dropped without a count
    PHASE_FILL,  // columns are written into the own slot
    PHASE_TAIL   // K columns taken, the first extra beat counts
  } phase_e;

  // BEAT REGISTER
  // The combiner port is registered once so that every decision below starts
  // from flops.
  logic              beat_valid_q;
  logic              beat_first_q;
  logic [ SYM_W-1:0] beat_symbol_q;
  logic [BEAT_W-1:0] beat_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q  <= 1'b0;
      beat_first_q  <= 1'b0;
      beat_symbol_q <= '0;
    end else begin
      beat_valid_q  <= comb_valid_i;
      beat_first_q  <= comb_first_i;
      beat_symbol_q <= comb_symbol_i;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_data_q <= comb_data_i;
  end

  assign comb_ready_o = rst_ni;

  // STATE
  phase_e                   phase_d;
  phase_e                   phase_q;
  logic   [   UL_CTX_W-1:0] fill_ctx_d;
  logic   [   UL_CTX_W-1:0] fill_ctx_q;
  logic   [        K_W-1:0] column_d;
  logic   [        K_W-1:0] column_q;
  logic   [        K_W-1:0] last_column_d;
  logic   [        K_W-1:0] last_column_q;
  logic                     own_d;  // a FILLING slot is held by the intake
  logic                     own_q;
  logic   [            1:0] own_slot_d;
  logic   [            1:0] own_slot_q;
  logic                     alloc_d;
  logic                     alloc_q;
  logic   [      SYM_W-1:0] alloc_symbol_q;
  logic   [ CTB_WR_LAT-1:0] land_d;  // K-th column on its way to the banks
  logic   [ CTB_WR_LAT-1:0] land_q;
  logic                     land_counted_d;  // already counted for extra beats
  logic                     land_counted_q;
  logic   [   UL_CTX_W-1:0] land_ctx_d;
  logic   [   UL_CTX_W-1:0] land_ctx_q;
  logic   [            1:0] land_slot_d;
  logic   [            1:0] land_slot_q;
  logic   [     OWED_W-1:0] owed_d;
  logic   [     OWED_W-1:0] owed_q;

  // CONTEXT LOOKUP
  logic   [UL_CONTEXTS-1:0] hit;
  logic   [   UL_CTX_W-1:0] hit_ctx;
  logic                     first;
  logic                     column;
  logic                     start;
  logic                     need_alloc;
  logic   [            1:0] new_slot;

  always_comb begin
    hit_ctx = '0;
    for (int c = 0; c < UL_CONTEXTS; c++) begin
      hit[c] = ctx_open_i[c] && (ctx_symbol_i[c] == beat_symbol_q);
      if (hit[c]) hit_ctx = UL_CTX_W'(c);
    end
  end

  // RING POINTER
  // The ring allocates in order and takes every request made outside an
  // abandon, so its pointer is followed here. This and slot_full_i keep the
  // ring's outputs off the paths back into its requests.
  logic [1:0] alloc_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_slot_q <= '0;
    end else if (ring_alloc_o && !abandon_i) begin
      alloc_slot_q <= (alloc_slot_q == 2'(UL_SLOTS - 1)) ? '0 : alloc_slot_q + 2'd1;
    end
  end

  // An abandon stops the intake's own state, but the ring requests and
  // writes do not wait for it. The ring gives the abandon priority, and the
  // buffer drops a write to a slot that is not FILLING.
  logic first_hit;
  logic alloc_slot_full;

  always_comb begin
    alloc_slot_full = 1'b0;
    for (int slot = 0; slot < UL_SLOTS; slot++) begin
      if (alloc_slot_q == 2'(slot)) alloc_slot_full = slot_full_i[slot];
    end
  end

  assign first      = beat_valid_q && beat_first_q;
  assign column     = beat_valid_q && !beat_first_q;
  assign first_hit  = first && (|hit);
  assign start      = first_hit && !abandon_i;
  assign need_alloc = start && !own_q;
  assign new_slot   = own_q ? own_slot_q : alloc_slot_q;

  // SYMBOL END
  // A filling symbol ends early when a new first beat arrives or when its
  // context is freed. The landing stages are cancelled the same way.
  logic fill_freed;
  logic fill_abort;
  logic last_column;
  logic land_cancel;
  logic tail_extra;

  assign fill_freed = (phase_q == PHASE_FILL) && (ctx_free_i[fill_ctx_q] || abandon_i);
  assign fill_abort = (phase_q == PHASE_FILL) && (first || fill_freed);
  assign last_column = column && (phase_q == PHASE_FILL) && !fill_freed
      && (column_q == last_column_q);
  assign land_cancel = (|land_q) && (ctx_free_i[land_ctx_q] || abandon_i);
  assign tail_extra = column && (phase_q == PHASE_TAIL) && !land_cancel;

  // A symbol counts once, even when it gets extra beats and then loses its
  // context before its last column lands
  always_comb begin
    land_counted_d = land_counted_q;
    if (last_column) land_counted_d = 1'b0;
    else if (tail_extra) land_counted_d = 1'b1;
  end

  // CONTEXT REQUESTS
  assign claim_o        = start;
  assign claim_ctx_o    = hit_ctx;
  assign drop_o         = (phase_q == PHASE_FILL) && first && !fill_freed;
  assign drop_ctx_o     = fill_ctx_q;
  assign overrun_o      = first_hit && !own_q && alloc_slot_full;
  assign overrun_slot_o = alloc_slot_q;

  // NEXT STATE
  always_comb begin
    phase_d       = phase_q;
    fill_ctx_d    = fill_ctx_q;
    column_d      = column_q;
    last_column_d = last_column_q;
    own_d         = own_q;
    own_slot_d    = own_slot_q;
    alloc_d       = need_alloc;
    land_d        = {land_q[CTB_WR_LAT-2:0], last_column};
    land_ctx_d    = land_ctx_q;
    land_slot_d   = land_slot_q;

    if (fill_freed) phase_d = PHASE_IDLE;
    if (land_cancel) begin
      land_d = '0;
      if (phase_q == PHASE_TAIL) phase_d = PHASE_IDLE;
    end
    if (tail_extra) phase_d = PHASE_IDLE;

    // Column k of the filling symbol
    if (column && (phase_q == PHASE_FILL) && !fill_freed) begin
      column_d = column_q + K_W'(1);
    end
    if (last_column) begin
      phase_d     = PHASE_TAIL;
      own_d       = 1'b0;
      land_ctx_d  = fill_ctx_q;
      land_slot_d = own_slot_q;
    end

    // First beat, column 0 of a new symbol
    if (first) phase_d = PHASE_IDLE;
    if (start) begin
      phase_d       = PHASE_FILL;
      fill_ctx_d    = hit_ctx;
      column_d      = K_W'(1);
      last_column_d = K_W'(RE_PER_PRB * ctx_prbs_i[hit_ctx] - 1);
      own_d         = 1'b1;
      own_slot_d    = new_slot;
    end

    // The ring frees every slot, the landing symbol and the own slot with it
    if (abandon_i) begin
      own_d   = 1'b0;
      alloc_d = 1'b0;
      land_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= PHASE_IDLE;
      fill_ctx_q     <= '0;
      column_q       <= '0;
      last_column_q  <= '0;
      own_q          <= 1'b0;
      own_slot_q     <= '0;
      alloc_q        <= 1'b0;
      alloc_symbol_q <= '0;
      land_q         <= '0;
      land_counted_q <= 1'b0;
      land_ctx_q     <= '0;
      land_slot_q    <= '0;
    end else begin
      phase_q        <= phase_d;
      fill_ctx_q     <= fill_ctx_d;
      column_q       <= column_d;
      last_column_q  <= last_column_d;
      own_q          <= own_d;
      own_slot_q     <= own_slot_d;
      alloc_q        <= alloc_d;
      alloc_symbol_q <= beat_symbol_q;
      land_q         <= land_d;
      land_counted_q <= land_counted_d;
      land_ctx_q     <= land_ctx_d;
      land_slot_q    <= land_slot_d;
    end
  end

  // RING REQUESTS
  // The slot is allocated in the cycle after the first beat, after an
  // overrun release has emptied it. Column 0 reaches the banks one cycle
  // later still, so it finds the slot FILLING.
  logic advance;

  assign advance             = land_q[CTB_WR_LAT-1] && !land_cancel;
  assign ring_alloc_o        = alloc_q;
  assign ring_alloc_symbol_o = alloc_symbol_q;
  assign ring_advance_o      = land_q[CTB_WR_LAT-1] && !ctx_free_i[land_ctx_q];
  assign ring_advance_slot_o = land_slot_q;
  assign complete_o          = advance;
  assign complete_ctx_o      = land_ctx_q;

  // A landing symbol whose context is freed gives its slot back through the
  // release port of the contexts, because the ring pointer has moved past it.
  assign landing_o           = |land_q;
  assign landing_ctx_o       = land_ctx_q;
  assign landing_slot_o      = land_slot_q;

  // COLUMN WRITES
  assign wr_valid_o          = first_hit || (column && (phase_q == PHASE_FILL));
  assign wr_slot_o           = first_hit ? new_slot : own_slot_q;
  assign wr_k_o              = first_hit ? '0 : KS_W'(column_q);
  assign wr_lane_en_o        = '1;
  assign wr_data_o           = beat_data_q;

  // INCOMPLETE COUNT
  // Up to three symbols can end in one cycle (a landing symbol, the filling
  // one and a discarded first beat), so the pulses are queued.
  logic [1:0] ended;

  assign ended = 2'(fill_abort) + 2'(land_cancel && !land_counted_q) + 2'(first && !start)
      + 2'(tail_extra);

  always_comb begin
    owed_d = owed_q + OWED_W'(ended);
    if (owed_q != '0) owed_d = owed_d - OWED_W'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  assign incomplete_o = owed_q != '0;

  // ASSERTIONS
  logic                  pointer_usable;
  logic [CTB_WR_LAT-1:0] slot_lost_q;

  assign pointer_usable = (slot_state_i[ring_alloc_slot_i] == SLOT_FREE)
      || (slot_state_i[ring_alloc_slot_i] == SLOT_FULL);

  // Writes in flight are discarded only after the ring freed their slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_lost_q <= '0;
    end else begin
      slot_lost_q <= {slot_lost_q[CTB_WR_LAT-2:0], abandon_i || land_cancel};
    end
  end

  `MFH_ASSERT_ONEHOT0(OneContextPerSymbol, hit, clk_i, rst_ni)
  `MFH_ASSERT(AllocFindsFree,
              !ring_alloc_o || abandon_i || (slot_state_i[ring_alloc_slot_i] == SLOT_FREE), clk_i,
              rst_ni)
  `MFH_ASSERT(AllocTaken, !ring_alloc_o || abandon_i || ring_alloc_ok_i, clk_i, rst_ni)
  `MFH_ASSERT(PointerFollowed, alloc_slot_q == ring_alloc_slot_i, clk_i, rst_ni)
  `MFH_ASSERT(FullSlotSeen,
              !need_alloc || (alloc_slot_full == (slot_state_i[alloc_slot_q] == SLOT_FULL)), clk_i,
              rst_ni)
  `MFH_ASSERT(PointerFreeOrFull, !need_alloc || pointer_usable, clk_i, rst_ni)
  `MFH_ASSERT(OwnSlotFilling, !own_q || alloc_q || (slot_state_i[own_slot_q] == SLOT_FILLING),
              clk_i, rst_ni)
  `MFH_ASSERT(PointerPastOwnSlot, !own_q || alloc_q || (ring_alloc_slot_i != own_slot_q), clk_i,
              rst_ni)
  `MFH_ASSERT(FillHoldsSlot, (phase_q != PHASE_FILL) || own_q, clk_i, rst_ni)
  `MFH_ASSERT(AdvanceFromFilling, !ring_advance_o || (slot_state_i[land_slot_q] == SLOT_FILLING),
              clk_i, rst_ni)
  `MFH_ASSERT(LandingSlotNotOwn, !(|land_q) || !own_q || (land_slot_q != own_slot_q), clk_i, rst_ni)
  `MFH_ASSERT(DiscardOnlyAfterLoss, !wr_discard_i || (|slot_lost_q), clk_i, rst_ni)
  `MFH_ASSERT(OwedBound, 32'(owed_q) + 32'(ended) < (1 << OWED_W), clk_i, rst_ni)
  `MFH_ASSERT(ColumnInRange, (phase_q != PHASE_FILL) || (column_q <= last_column_q), clk_i, rst_ni)

  for (genvar slot = 0; slot < UL_SLOTS; slot++) begin : g_slot_assert
    logic held;

    assign held = (own_q && (own_slot_q == 2'(slot))) || ((|land_q) && (land_slot_q == 2'(slot)));

    // Every FILLING slot belongs to the intake, as its own or a landing slot
    `MFH_ASSERT(FillingSlotHeld, (slot_state_i[slot] != SLOT_FILLING) || held, clk_i, rst_ni)
  end

endmodule
