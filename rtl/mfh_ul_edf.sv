// Earliest-deadline-first merge of the UL classes of the complete symbols.
module mfh_ul_edf
  import mfh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input mfh_ul_ctx_t [UL_CONTEXTS-1:0] ctx_i,
    input logic [UL_CONTEXTS-1:0][UL_ENTRIES-1:0] pending_i,  // not yet finished by the scheduler
    input logic [TIME_W-1:0] block_time_i,
    input logic [DELTA_W-1:0] tx_open_ns_i,
    input logic [LAYERS-1:0][DELTA_W-1:0] deadline_i,
    input logic [LAYERS-1:0][LAYER_W-1:0] order_i,
    input logic hold_i,  // order or table not settled
    input logic restart_i,  // every class taken so far is given back
    input logic idle_i,  // no class taken is still waiting to start
    input logic take_ready_i,

    output logic [UL_CONTEXTS-1:0][DELTA_W-1:0] open_at_o,  // S(n) + UL_TX_OPEN, low bits
    output logic [UL_CONTEXTS-1:0] eligible_o,
    output logic reorder_o,  // a symbol turned eligible with a class ahead of one taken
    output logic take_o,
    output logic [UL_CTX_W-1:0] take_ctx_o,
    output logic [LAYER_W-1:0] take_stream_o,
    output logic [DELTA_W-1:0] take_due_o,  // D(n, s), low bits
    output logic [SECTIONS_PER_STREAM-1:0] take_sections_o
);

  `include "mfh_assert.svh"

  localparam int unsigned CURSOR_W = LAYER_W + 1;

  logic [    DELTA_W-1:0]              time_low;
  logic [UL_CONTEXTS-1:0]              ctx_ok;
  logic [UL_CONTEXTS-1:0][DELTA_W-1:0] start_low;
  logic [UL_CONTEXTS-1:0][ LAYERS-1:0] stream_pending;

  assign time_low = block_time_i[DELTA_W-1:0];

  logic unused_time;
  assign unused_time = ^block_time_i[TIME_W-1:DELTA_W];

  always_comb begin
    for (int c = 0; c < UL_CONTEXTS; c++) begin
      ctx_ok[c]    = ctx_i[c].valid && ctx_i[c].full;
      start_low[c] = ctx_i[c].start_ns[DELTA_W-1:0];
      for (int s = 0; s < LAYERS; s++) begin
        stream_pending[c][s] = |pending_i[c][s*SECTIONS_PER_STREAM+:SECTIONS_PER_STREAM];
      end
    end
  end

  // Class a goes before class b: earlier deadline, then the older symbol,
  // then the lower stream
  function automatic logic goes_first(
      input logic [DELTA_W-1:0] due_a, input logic [DELTA_W-1:0] due_b,
      input logic [SYM_W-1:0] symbol_a, input logic [SYM_W-1:0] symbol_b,
      input logic [LAYER_W-1:0] stream_a, input logic [LAYER_W-1:0] stream_b);
    logic [DELTA_W-1:0] diff;
    logic               tie_first;
    diff = due_a - due_b;
    if (symbol_a != symbol_b) tie_first = sym_at_or_after(symbol_b, symbol_a);
    else tie_first = stream_a <= stream_b;
    return diff[DELTA_W-1] || (diff == '0 && tie_first);
  endfunction

  // TRANSMIT OPEN
  // The open time is fixed while a context lives, so one cycle of lag after
  // allocation is harmless. The compare itself is serial over 32 bits.
  logic [UL_CONTEXTS-1:0][DELTA_W-1:0] open_at_q;
  logic [UL_CONTEXTS-1:0][DELTA_W-1:0] open_since;
  logic [UL_CONTEXTS-1:0]              open_q;
  logic [UL_CONTEXTS-1:0]              eligible;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < UL_CONTEXTS; c++) open_at_q[c] <= start_low[c] + tx_open_ns_i;
  end

  always_comb begin
    for (int c = 0; c < UL_CONTEXTS; c++) open_since[c] = time_low - open_at_q[c];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        open_q[c] <= ctx_ok[c] && !open_since[c][DELTA_W-1];
      end
    end
  end

  assign eligible   = open_q & ctx_ok;
  assign open_at_o  = open_at_q;
  assign eligible_o = eligible;

  // CLASSES IN DEADLINE ORDER
  // Inside one symbol the classes go in the order of their deadline offsets,
  // so the stream mask is permuted into that order and taken in rank order.
  logic [UL_CONTEXTS-1:0][LAYERS-1:0] ranked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranked_q <= '0;
    end else begin
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        for (int r = 0; r < LAYERS; r++) ranked_q[c][r] <= stream_pending[c][order_i[r]];
      end
    end
  end

  // LANES
  // Each symbol has a lane that finds its next class after a cursor, one a
  // cycle, and holds it as the lane's head with its deadline. A lane starts
  // again from rank 0 whenever its symbol is not eligible or the scheduler
  // gives back what it has taken.
  logic [UL_CONTEXTS-1:0]               lane_reset;
  logic [UL_CONTEXTS-1:0][CURSOR_W-1:0] cursor_q;
  logic [UL_CONTEXTS-1:0][  LAYERS-1:0] beyond;
  logic [UL_CONTEXTS-1:0]               found;
  logic [UL_CONTEXTS-1:0][ LAYER_W-1:0] found_rank;
  logic [UL_CONTEXTS-1:0]               next_valid_q;
  logic [UL_CONTEXTS-1:0][ LAYER_W-1:0] next_stream_q;
  logic [UL_CONTEXTS-1:0]               head_valid_q;
  logic [UL_CONTEXTS-1:0][ LAYER_W-1:0] head_stream_q;
  logic [UL_CONTEXTS-1:0][ DELTA_W-1:0] head_due_q;
  logic [UL_CONTEXTS-1:0]               pop;
  logic [UL_CONTEXTS-1:0]               head_load;
  logic [UL_CONTEXTS-1:0]               next_load;
  logic [UL_CONTEXTS-1:0]               lane_ready;

  always_comb begin
    for (int c = 0; c < UL_CONTEXTS; c++) begin
      lane_reset[c] = !eligible[c] || hold_i || restart_i;
      found[c]      = 1'b0;
      found_rank[c] = '0;
      for (int r = 0; r < LAYERS; r++) beyond[c][r] = CURSOR_W'(r) >= cursor_q[c];
      for (int r = LAYERS - 1; r >= 0; r--) begin
        if (ranked_q[c][r] && beyond[c][r]) begin
          found[c]      = 1'b1;
          found_rank[c] = LAYER_W'(r);
        end
      end
      pop[c]        = take_o && take_ctx_o == UL_CTX_W'(c);
      head_load[c]  = next_valid_q[c] && (!head_valid_q[c] || pop[c]);
      next_load[c]  = found[c] && (!next_valid_q[c] || head_load[c]);
      // Ready once the head is known, or the lane has nothing left
      lane_ready[c] = head_valid_q[c] || (!next_valid_q[c] && !found[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q      <= '0;
      next_valid_q  <= '0;
      next_stream_q <= '0;
      head_valid_q  <= '0;
      head_stream_q <= '0;
    end else begin
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        if (lane_reset[c]) begin
          cursor_q[c]     <= '0;
          next_valid_q[c] <= 1'b0;
          head_valid_q[c] <= 1'b0;
        end else begin
          if (next_load[c]) begin
            cursor_q[c]      <= CURSOR_W'(found_rank[c]) + CURSOR_W'(1);
            next_valid_q[c]  <= 1'b1;
            next_stream_q[c] <= order_i[found_rank[c]];
          end else if (head_load[c]) begin
            next_valid_q[c] <= 1'b0;
          end
          if (head_load[c]) begin
            head_valid_q[c]  <= 1'b1;
            head_stream_q[c] <= next_stream_q[c];
          end else if (pop[c]) begin
            head_valid_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < UL_CONTEXTS; c++) begin
      if (head_load[c]) head_due_q[c] <= start_low[c] + deadline_i[next_stream_q[c]];
    end
  end

  // PAIRWISE ORDER OF THE HEADS
  // Compared in one cycle and taken in the next. A take is made only from a
  // comparison of heads that have not moved since, so at most every second
  // cycle.
  logic [UL_CONTEXTS-1:0][UL_CONTEXTS-1:0] ahead;
  logic [UL_CONTEXTS-1:0][UL_CONTEXTS-1:0] ahead_q;
  logic [UL_CONTEXTS-1:0]                  cmp_valid_q;
  logic                                    all_ready_q;
  logic                                    moved_q;

  always_comb begin
    ahead = '0;
    for (int a = 0; a < UL_CONTEXTS; a++) begin
      ahead[a][a] = 1'b1;
      for (int b = a + 1; b < UL_CONTEXTS; b++) begin
        ahead[a][b] = goes_first(
          head_due_q[a],
          head_due_q[b],
          ctx_i[a].symbol,
          ctx_i[b].symbol,
          head_stream_q[a],
          head_stream_q[b]
        );
        ahead[b][a] = !ahead[a][b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q     <= '0;
      cmp_valid_q <= '0;
      all_ready_q <= 1'b0;
      moved_q     <= 1'b0;
    end else begin
      ahead_q     <= ahead;
      cmp_valid_q <= head_valid_q & eligible & ~lane_reset;
      all_ready_q <= &(lane_ready | ~eligible) && !(|(lane_reset & eligible));
      moved_q     <= |(head_load | pop | (lane_reset & head_valid_q));
    end
  end

  // TAKE
  // The winner's sections are read from the live pending bits
  logic [UL_CONTEXTS-1:0] wins;
  logic [   UL_CTX_W-1:0] win_ctx;
  logic [ UL_ENTRIES-1:0] win_entries;

  always_comb begin
    win_ctx = '0;
    for (int a = 0; a < UL_CONTEXTS; a++) begin
      wins[a] = cmp_valid_q[a] && &(ahead_q[a] | ~cmp_valid_q);
    end
    for (int a = UL_CONTEXTS - 1; a >= 0; a--) begin
      if (wins[a]) win_ctx = UL_CTX_W'(a);
    end
  end

  assign take_ctx_o = win_ctx;
  assign take_stream_o = head_stream_q[win_ctx];
  assign take_due_o = head_due_q[win_ctx];
  assign win_entries = pending_i[win_ctx];
  assign take_sections_o = win_entries[take_stream_o*SECTIONS_PER_STREAM+:SECTIONS_PER_STREAM];
  assign take_o = |wins && all_ready_q && !moved_q && eligible[win_ctx] && |take_sections_o &&
                  take_ready_i && !hold_i && !restart_i;

  // LAST TAKE
  // Takes leave in deadline order while the set of eligible symbols stays.
  // A symbol that turns eligible later is checked once, when its lane's head
  // is known, against the last class taken.
  logic                   last_valid_q;
  logic [   UL_CTX_W-1:0] last_ctx_q;
  logic [    LAYER_W-1:0] last_stream_q;
  logic [    DELTA_W-1:0] last_due_q;
  logic [UL_CONTEXTS-1:0] fresh_q;
  logic [UL_CONTEXTS-1:0] overtakes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q  <= 1'b0;
      last_ctx_q    <= '0;
      last_stream_q <= '0;
      fresh_q       <= '0;
    end else begin
      if (take_o) begin
        last_valid_q  <= 1'b1;
        last_ctx_q    <= take_ctx_o;
        last_stream_q <= take_stream_o;
      end else if (idle_i || restart_i || hold_i || reorder_o) begin
        last_valid_q <= 1'b0;
      end
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        if (lane_reset[c]) fresh_q[c] <= 1'b1;
        else if (lane_ready[c]) fresh_q[c] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_o) last_due_q <= take_due_o;
  end

  always_comb begin
    for (int c = 0; c < UL_CONTEXTS; c++) begin
      overtakes[c] = fresh_q[c] && head_valid_q[c] && !goes_first(
        last_due_q,
        head_due_q[c],
        ctx_i[last_ctx_q].symbol,
        ctx_i[c].symbol,
        last_stream_q,
        head_stream_q[c]
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reorder_o <= 1'b0;
    else reorder_o <= last_valid_q && |(overtakes & eligible & ~lane_reset);
  end

  // ASSERTIONS
  `MFH_ASSERT_ONEHOT0(OneWinner, wins, clk_i, rst_ni)
  `MFH_ASSERT(WinnerWhenAny, !(|cmp_valid_q) || (|wins), clk_i, rst_ni)
  `MFH_ASSERT(TakeFromHead, !take_o || head_valid_q[take_ctx_o], clk_i, rst_ni)
  `MFH_ASSERT(TakesApart, !(take_o && $past(take_o)), clk_i, rst_ni)
  `MFH_ASSERT(TakesInOrder, !take_o || !last_valid_q || reorder_o || goes_first(
              last_due_q, take_due_o, ctx_i[last_ctx_q].symbol, ctx_i[take_ctx_o].symbol,
              last_stream_q, take_stream_o), clk_i, rst_ni)

  for (genvar c = 0; c < UL_CONTEXTS; c++) begin : g_lane_assert
    `MFH_ASSERT(CursorInRange, cursor_q[c] <= CURSOR_W'(LAYERS), clk_i, rst_ni)
    `MFH_ASSERT(HeadOnlyWhenEligible, !head_valid_q[c] || $past(eligible[c]), clk_i, rst_ni)
  end

endmodule
