// Earliest-deadline-first pick of the next UL section over the complete symbols.
module mfh_ul_edf
  import mfh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input mfh_ul_ctx_t [UL_CONTEXTS-1:0] ctx_i,
    input logic [UL_CONTEXTS-1:0][UL_ENTRIES-1:0] pending_i,  // not yet taken by the scheduler
    input logic [TIME_W-1:0] block_time_i,
    input logic [DELTA_W-1:0] tx_open_ns_i,
    input logic [LAYERS-1:0][DELTA_W-1:0] deadline_i,
    input logic [LAYERS-1:0][LAYER_W-1:0] order_i,
    input logic hold_i,  // order or table not settled

    output logic [UL_CONTEXTS-1:0][DELTA_W-1:0] open_at_o,     // S(n) + UL_TX_OPEN, low bits
    output logic                                cand_valid_o,
    output logic [   UL_CTX_W-1:0]              cand_ctx_o,
    output logic [ UL_ENTRY_W-1:0]              cand_entry_o
);

  `include "mfh_assert.svh"

  localparam int unsigned SECT_IDX_W = $clog2(SECTIONS_PER_STREAM);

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

  // TRANSMIT OPEN
  // The open time is fixed while a context lives, so one cycle of lag after
  // allocation is harmless. The compare itself is serial over 32 bits.
  logic [UL_CONTEXTS-1:0][DELTA_W-1:0] open_at_q;
  logic [UL_CONTEXTS-1:0][DELTA_W-1:0] open_since;
  logic [UL_CONTEXTS-1:0]              open_q;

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

  assign open_at_o = open_at_q;

  // ELIGIBLE CLASSES
  logic [UL_CONTEXTS-1:0][LAYERS-1:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else begin
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        mask_q[c] <= (open_q[c] && ctx_ok[c]) ? stream_pending[c] : '0;
      end
    end
  end

  // HEAD CLASS PER SYMBOL
  // Priority encoder over the stream mask permuted into deadline order
  logic [UL_CONTEXTS-1:0][ LAYERS-1:0] ranked;
  logic [UL_CONTEXTS-1:0][LAYER_W-1:0] head_rank;
  logic [UL_CONTEXTS-1:0]              head_valid_q;
  logic [UL_CONTEXTS-1:0][LAYER_W-1:0] head_stream_q;

  always_comb begin
    for (int c = 0; c < UL_CONTEXTS; c++) begin
      head_rank[c] = '0;
      for (int r = 0; r < LAYERS; r++) ranked[c][r] = mask_q[c][order_i[r]];
      for (int r = LAYERS - 1; r >= 0; r--) begin
        if (ranked[c][r]) head_rank[c] = LAYER_W'(r);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= '0;
      head_stream_q <= '0;
    end else begin
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        head_valid_q[c]  <= |mask_q[c];
        head_stream_q[c] <= order_i[head_rank[c]];
      end
    end
  end

  // HEAD DEADLINES
  logic [UL_CONTEXTS-1:0]              due_valid_q;
  logic [UL_CONTEXTS-1:0][LAYER_W-1:0] due_stream_q;
  logic [UL_CONTEXTS-1:0][DELTA_W-1:0] due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_valid_q  <= '0;
      due_stream_q <= '0;
    end else begin
      due_valid_q  <= head_valid_q;
      due_stream_q <= head_stream_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < UL_CONTEXTS; c++) begin
      due_q[c] <= start_low[c] + deadline_i[head_stream_q[c]];
    end
  end

  // PAIRWISE ORDER OF THE HEADS
  // Earlier deadline first, then the older symbol, then the lower stream
  logic [UL_CONTEXTS-1:0][UL_CONTEXTS-1:0] ahead;
  logic [UL_CONTEXTS-1:0][UL_CONTEXTS-1:0] ahead_q;
  logic [UL_CONTEXTS-1:0]                  cmp_valid_q;
  logic [UL_CONTEXTS-1:0][    LAYER_W-1:0] cmp_stream_q;

  always_comb begin
    logic [DELTA_W-1:0] diff;
    logic               tie_first;
    ahead = '0;
    for (int a = 0; a < UL_CONTEXTS; a++) begin
      ahead[a][a] = 1'b1;
      for (int b = a + 1; b < UL_CONTEXTS; b++) begin
        diff = due_q[a] - due_q[b];
        if (ctx_i[a].symbol != ctx_i[b].symbol) begin
          tie_first = sym_at_or_after(ctx_i[b].symbol, ctx_i[a].symbol);
        end else begin
          tie_first = due_stream_q[a] <= due_stream_q[b];
        end
        ahead[a][b] = diff[DELTA_W-1] || (diff == '0 && tie_first);
        ahead[b][a] = !ahead[a][b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q      <= '0;
      cmp_valid_q  <= '0;
      cmp_stream_q <= '0;
    end else begin
      ahead_q      <= ahead;
      cmp_valid_q  <= due_valid_q;
      cmp_stream_q <= due_stream_q;
    end
  end

  // WINNER AND ITS FIRST ENTRY
  // The entry is taken from the live pending bits, so a section the
  // scheduler has just finished is never picked again.
  logic [        UL_CONTEXTS-1:0] wins;
  logic [           UL_CTX_W-1:0] win_ctx;
  logic [            LAYER_W-1:0] win_stream;
  logic [SECTIONS_PER_STREAM-1:0] win_sections;
  logic [         SECT_IDX_W-1:0] win_section;

  always_comb begin
    win_ctx = '0;
    for (int a = 0; a < UL_CONTEXTS; a++) begin
      wins[a] = cmp_valid_q[a] && &(ahead_q[a] | ~cmp_valid_q);
    end
    for (int a = UL_CONTEXTS - 1; a >= 0; a--) begin
      if (wins[a]) win_ctx = UL_CTX_W'(a);
    end
    win_stream   = cmp_stream_q[win_ctx];
    win_sections = pending_i[win_ctx][win_stream*SECTIONS_PER_STREAM+:SECTIONS_PER_STREAM];
    win_section  = '0;
    for (int j = SECTIONS_PER_STREAM - 1; j >= 0; j--) begin
      if (win_sections[j]) win_section = SECT_IDX_W'(j);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_o <= 1'b0;
      cand_ctx_o   <= '0;
      cand_entry_o <= '0;
    end else begin
      cand_valid_o <= |wins && |win_sections && ctx_ok[win_ctx] && !hold_i;
      cand_ctx_o   <= win_ctx;
      cand_entry_o <= {win_stream, win_section};
    end
  end

  // ASSERTIONS
  `MFH_ASSERT_ONEHOT0(OneWinner, wins, clk_i, rst_ni)
  `MFH_ASSERT(WinnerWhenAny, !(|cmp_valid_q) || (|wins), clk_i, rst_ni)

endmodule
