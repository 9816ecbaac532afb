// Uplink earliest-deadline-first scheduler and MTU split.
module mfh_ul_sched
  import mfh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input mfh_cfg_t                      cfg_active_i,
    input mfh_cfg_derived_t              cfg_derived_i,
    input logic             [TIME_W-1:0] block_time_i,

    // Contexts
    input  mfh_ul_ctx_t  [UL_CONTEXTS-1:0]                 ctx_i,
    input  logic         [UL_CONTEXTS-1:0][UL_ENTRIES-1:0] pending_i,
    output logic                                           desc_rd_valid_o,
    output logic         [   UL_CTX_W-1:0]                 desc_rd_ctx_o,
    output logic         [ UL_ENTRY_W-1:0]                 desc_rd_entry_o,
    input  logic                                           desc_rd_ack_i,
    input  mfh_ul_desc_t                                   desc_rd_data_i,
    output logic                                           sect_done_o,
    output logic         [   UL_CTX_W-1:0]                 sect_done_ctx_o,
    output logic         [ UL_ENTRY_W-1:0]                 sect_done_entry_o,
    output logic         [UL_CONTEXTS-1:0]                 busy_o,

    // Pacer
    output logic [FRAME_BYTES_W-1:0] pace_bytes_o,
    input  logic [      PACER_W-1:0] pace_level_i,
    output logic                     pace_take_o,

    // Egress
    output logic        pkt_valid_o,
    input  logic        pkt_ready_i,
    output mfh_ul_pkt_t pkt_o,

    // Counter events
    output logic late_o
);

  `include "mfh_assert.svh"

  localparam int unsigned PICK_LAT = 5;  // pending bits to candidate, cycles
  localparam int unsigned HOLD_W = $clog2(PICK_LAT + 2);
  localparam int unsigned LAT_NS_W = 12;  // start-to-last-beat time, up to 466 ns

  localparam int unsigned TRIPLE_W = PRB_W + 2;
  localparam int unsigned SCALED_W = LAT_NS_W + 5;

  // Packet offered to the egress
  typedef enum logic [1:0] {
    OFFER_EMPTY = 2'd0,
    OFFER_LIMIT = 2'd1,
    OFFER_READY = 2'd2
  } offer_state_e;

  // Packet being formed behind it
  typedef enum logic [2:0] {
    FORM_IDLE   = 3'd0,
    FORM_READ   = 3'd1,
    FORM_SPLIT  = 3'd2,
    FORM_LIMIT  = 3'd3,
    FORM_STAGED = 3'd4
  } form_state_e;

  // One packet in hand
  typedef struct packed {
    logic [UL_CTX_W-1:0]      ctx;
    logic [UL_ENTRY_W-1:0]    entry;    // {stream, section[1:0]}
    logic [SECT_W-1:0]        section;
    logic [PRB_W-1:0]         start;
    logic [PRB_W-1:0]         rest;     // PRBs of the section not yet started
    logic [PRB_W-1:0]         count;
    logic                     last;     // this packet ends the section
    logic [FRAME_BYTES_W-1:0] bytes;
    logic [FRAME_BEATS_W-1:0] beats;
    logic [DELTA_W-1:0]       due;      // D(n, s), low bits
    logic [DELTA_W-1:0]       limit;    // latest start time, low bits
  } hand_t;

  // PACKET SIZE
  // beats = ceil((32 + 48 x count) / 64), which is floor((3 x count + 5) / 4)
  function automatic hand_t split(input hand_t hand, input logic [PRB_W-1:0] max_prbs);
    hand.last = hand.rest <= max_prbs;
    hand.count = hand.last ? hand.rest : max_prbs;
    hand.bytes = FRAME_BYTES_W'(HDR_BYTES) + FRAME_BYTES_W'({hand.count, 5'b0}) +
                 FRAME_BYTES_W'({hand.count, 4'b0});
    hand.beats = FRAME_BEATS_W'((TRIPLE_W'(hand.count) + TRIPLE_W'({hand.count, 1'b0}) +
                                 TRIPLE_W'(5)) >> 2);
    return hand;
  endfunction

  // Latest start, D - ceil((UL_START_LAT + beats - 1) x 3.125 ns). The
  // ceiling is taken as (25 x cycles + 7) / 8.
  function automatic hand_t limit(input hand_t hand);
    logic [LAT_NS_W-1:0] cycles;
    logic [LAT_NS_W-1:0] lead_ns;
    cycles = LAT_NS_W'(hand.beats) + LAT_NS_W'(UL_START_LAT - 1);
    lead_ns    = LAT_NS_W'((SCALED_W'({cycles, 4'b0}) + SCALED_W'({cycles, 3'b0}) +
                            SCALED_W'(cycles) + SCALED_W'(7)) >> 3);
    hand.limit = hand.due - DELTA_W'(lead_ns);
    return hand;
  endfunction

  logic [DELTA_W-1:0] time_low;
  logic [UL_CONTEXTS-1:0] ctx_ok;

  assign time_low = block_time_i[DELTA_W-1:0];

  always_comb begin
    for (int c = 0; c < UL_CONTEXTS; c++) ctx_ok[c] = ctx_i[c].valid && ctx_i[c].full;
  end

  // DEADLINE ORDER
  logic [LAYERS-1:0][DELTA_W-1:0] deadline;
  logic [LAYERS-1:0][LAYER_W-1:0] order;
  logic                           table_changed;
  logic                           sort_busy;

  mfh_ul_sort u_sort (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .deadline_i(cfg_active_i.ul_deadline_ns),
      .deadline_o(deadline),
      .order_o   (order),
      .changed_o (table_changed),
      .busy_o    (sort_busy)
  );

  // CONFIGURATION CHANGES
  // A new deadline table or MTU flushes the choice in hand. Candidates stay
  // off until the new order has passed through the pick pipeline.
  logic [ PRB_W-1:0] max_prbs_q;
  logic              max_changed;
  logic              flush;
  logic [HOLD_W-1:0] hold_q;
  logic              hold;

  assign max_changed = cfg_derived_i.max_pkt_prbs != max_prbs_q;
  assign flush       = table_changed || max_changed;
  assign hold        = sort_busy || hold_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_prbs_q <= '0;
      hold_q     <= '0;
    end else begin
      max_prbs_q <= cfg_derived_i.max_pkt_prbs;
      if (sort_busy) hold_q <= HOLD_W'(PICK_LAT + 1);
      else if (hold_q != '0) hold_q <= hold_q - HOLD_W'(1);
    end
  end

  // SECTIONS ALREADY TAKEN
  // The contexts clear a pending bit a cycle after sect_done. The bit is
  // masked here from the next cycle until it is seen low. A pick made in the
  // sect_done cycle itself is refused by the retired check, which keeps
  // pkt_ready_i out of the pick pipeline.
  logic [UL_CONTEXTS-1:0][UL_ENTRIES-1:0] done_now;
  logic [UL_CONTEXTS-1:0][UL_ENTRIES-1:0] retired_q;
  logic [UL_CONTEXTS-1:0][UL_ENTRIES-1:0] pending_free;

  assign pending_free = pending_i & ~retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else begin
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        if (!ctx_i[c].valid) retired_q[c] <= '0;
        else retired_q[c] <= (retired_q[c] & pending_i[c]) | done_now[c];
      end
    end
  end

  // EDF PICKS
  // The first pick sees every pending section and tells whether the offer is
  // still the best. The second leaves out the offered section and chooses
  // the packet to form behind it.
  hand_t                                          offer_q;
  offer_state_e                                   offer_state_q;
  hand_t                                          form_q;
  form_state_e                                    form_state_q;

  logic         [UL_CONTEXTS-1:0][UL_ENTRIES-1:0] offer_mask;
  logic         [UL_CONTEXTS-1:0][UL_ENTRIES-1:0] pending_next;

  always_comb begin
    offer_mask = '0;
    offer_mask[offer_q.ctx][offer_q.entry] = offer_state_q != OFFER_EMPTY;
    pending_next = pending_free & ~offer_mask;
  end

  logic [UL_CONTEXTS-1:0][DELTA_W-1:0] open_at;
  logic [UL_CONTEXTS-1:0][DELTA_W-1:0] open_at_next;
  logic                                now_valid;
  logic [   UL_CTX_W-1:0]              now_ctx;
  logic [ UL_ENTRY_W-1:0]              now_entry;
  logic                                next_valid;
  logic [   UL_CTX_W-1:0]              next_ctx;
  logic [ UL_ENTRY_W-1:0]              next_entry;

  mfh_ul_edf u_edf_now (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctx_i       (ctx_i),
      .pending_i   (pending_free),
      .block_time_i(block_time_i),
      .tx_open_ns_i(cfg_active_i.ul_tx_open_ns),
      .deadline_i  (deadline),
      .order_i     (order),
      .hold_i      (hold),
      .open_at_o   (open_at),
      .cand_valid_o(now_valid),
      .cand_ctx_o  (now_ctx),
      .cand_entry_o(now_entry)
  );

  mfh_ul_edf u_edf_next (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctx_i       (ctx_i),
      .pending_i   (pending_next),
      .block_time_i(block_time_i),
      .tx_open_ns_i(cfg_active_i.ul_tx_open_ns),
      .deadline_i  (deadline),
      .order_i     (order),
      .hold_i      (hold),
      .open_at_o   (open_at_next),
      .cand_valid_o(next_valid),
      .cand_ctx_o  (next_ctx),
      .cand_entry_o(next_entry)
  );

  // Only the UL fields of the set are read here
  logic unused_inputs;
  assign unused_inputs = ^{cfg_active_i, block_time_i[TIME_W-1:DELTA_W], open_at_next};

  // PACING
  // The pacer's level is the bucket of a cycle that follows no start. A
  // start is never made in the cycle after another, so it is the bucket
  // whenever a start is possible.
  localparam int unsigned CHARGE_W = PACER_W + 2;

  logic [CHARGE_W:0] pace_gained;
  logic [CHARGE_W:0] pace_charge;
  logic              pace_ok;

  assign pace_gained = (CHARGE_W + 1)'(pace_level_i) + (CHARGE_W + 1)'(cfg_active_i.pacer_rate);
  assign pace_charge = (CHARGE_W + 1)'({
    (CHARGE_W + 1)'(offer_q.bytes) + (CHARGE_W + 1)'(cfg_active_i.pacer_overhead), 4'b0
  });
  assign pace_ok = pace_gained >= pace_charge;

  // OFFER CONDITIONS
  logic [LAYER_W-1:0] offer_stream;
  logic [LAYER_W-1:0] form_stream;
  logic               offer_alive;
  logic               form_alive;
  logic               now_ok;
  logic               next_ok;
  logic               preempt;
  logic               open_now;
  logic               late_now;
  logic               offer_go;
  logic               start;
  logic               drop;
  logic               start_q;  // a packet started in the cycle before
  logic               done;
  logic               handover;
  logic               form_take;
  logic               form_stale;
  logic [DELTA_W-1:0] open_since;
  logic [DELTA_W-1:0] slack;

  assign offer_stream = offer_q.entry[UL_ENTRY_W-1-:LAYER_W];
  assign form_stream = form_q.entry[UL_ENTRY_W-1-:LAYER_W];
  assign offer_alive = ctx_ok[offer_q.ctx] && !flush;
  assign form_alive = ctx_ok[form_q.ctx] && !flush;
  assign now_ok = now_valid && ctx_ok[now_ctx] && !retired_q[now_ctx][now_entry] && !hold;
  assign next_ok = next_valid && ctx_ok[next_ctx] && !retired_q[next_ctx][next_entry] && !hold;
  assign preempt      = offer_state_q == OFFER_READY && now_ok &&
                        {now_ctx, now_entry} != {offer_q.ctx, offer_q.entry};
  assign open_since = time_low - open_at[offer_q.ctx];
  assign open_now = !open_since[DELTA_W-1];
  assign slack = offer_q.limit - time_low;
  assign late_now = slack[DELTA_W-1];

  // The egress and the pacer learn of a start in the next cycle, so no
  // start follows another directly
  assign offer_go = offer_state_q == OFFER_READY && offer_alive && open_now && !late_now &&
                    !preempt && pace_ok && !start_q;
  assign start = offer_go && pkt_ready_i;
  assign drop = offer_state_q == OFFER_READY && offer_alive && late_now;
  assign done = drop || (start && offer_q.last);

  always_comb begin
    done_now = '0;
    done_now[offer_q.ctx][offer_q.entry] = done;
  end

  // A formed packet moves up when the offer is empty or leaves this cycle
  assign handover = form_state_q == FORM_STAGED && form_alive && !form_stale &&
                    (offer_state_q == OFFER_EMPTY || drop || (start && offer_q.last));

  // The next packet is formed while the offered section is still being sent
  assign form_take = form_state_q == FORM_IDLE && next_ok &&
                     (offer_state_q == OFFER_EMPTY ||
                      {next_ctx, next_entry} != {offer_q.ctx, offer_q.entry});
  assign form_stale = (next_ok && {next_ctx, next_entry} != {form_q.ctx, form_q.entry}) || preempt;

  // PER-CLASS PROGRESS
  // PRBs of the head section already started, so a preempted section
  // resumes where it stopped. A section formed behind the last packet of
  // its own class starts from zero.
  logic [UL_CONTEXTS-1:0][LAYERS-1:0][PRB_W-1:0] progress_q;
  logic [PRB_W-1:0] offer_progress;
  logic [PRB_W-1:0] form_progress;

  assign offer_progress = progress_q[offer_q.ctx][offer_stream];
  assign form_progress = (offer_state_q != OFFER_EMPTY && offer_q.ctx == form_q.ctx &&
                          offer_stream == form_stream) ? '0 : progress_q[form_q.ctx][form_stream];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_q <= '0;
    end else begin
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        if (!ctx_ok[c]) progress_q[c] <= '0;
      end
      if (start && !offer_q.last) begin
        progress_q[offer_q.ctx][offer_stream] <= offer_progress + offer_q.count;
      end else if (drop || (start && offer_q.last)) begin
        progress_q[offer_q.ctx][offer_stream] <= '0;
      end
    end
  end

  // FORMING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_state_q <= FORM_IDLE;
    end else begin
      unique case (form_state_q)
        FORM_IDLE:   if (form_take) form_state_q <= FORM_READ;
        FORM_READ:   if (desc_rd_ack_i) form_state_q <= form_alive ? FORM_SPLIT : FORM_IDLE;
        FORM_SPLIT:  form_state_q <= form_alive ? FORM_LIMIT : FORM_IDLE;
        FORM_LIMIT:  form_state_q <= form_alive ? FORM_STAGED : FORM_IDLE;
        FORM_STAGED: if (handover || !form_alive || form_stale) form_state_q <= FORM_IDLE;
        default:     form_state_q <= FORM_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_q <= '0;
    end else begin
      if (form_take) begin
        form_q.ctx   <= next_ctx;
        form_q.entry <= next_entry;
      end
      unique case (form_state_q)
        FORM_READ:
        if (desc_rd_ack_i) begin
          form_q.section <= desc_rd_data_i.section;
          form_q.start   <= desc_rd_data_i.start_prb + form_progress;
          form_q.rest    <= desc_rd_data_i.prb_count - form_progress;
          form_q.due     <= ctx_i[form_q.ctx].start_ns[DELTA_W-1:0] + deadline[form_stream];
        end
        FORM_SPLIT: begin
          form_q.count <= split(form_q, max_prbs_q).count;
          form_q.last  <= split(form_q, max_prbs_q).last;
          form_q.bytes <= split(form_q, max_prbs_q).bytes;
          form_q.beats <= split(form_q, max_prbs_q).beats;
        end
        FORM_LIMIT: form_q.limit <= limit(form_q).limit;
        default: ;
      endcase
    end
  end

  // OFFER
  // The packet after a start is sized in the start cycle, so a continued
  // section is offered again two cycles later
  hand_t follow;

  always_comb begin
    follow       = offer_q;
    follow.start = offer_q.start + offer_q.count;
    follow.rest  = offer_q.rest - offer_q.count;
    follow       = split(follow, max_prbs_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_state_q <= OFFER_EMPTY;
    end else begin
      unique case (offer_state_q)
        OFFER_EMPTY: if (handover) offer_state_q <= OFFER_READY;
        OFFER_LIMIT: offer_state_q <= offer_alive ? OFFER_READY : OFFER_EMPTY;
        OFFER_READY: begin
          if (!offer_alive) offer_state_q <= OFFER_EMPTY;
          else if (drop || (start && offer_q.last)) begin
            offer_state_q <= handover ? OFFER_READY : OFFER_EMPTY;
          end else if (start) offer_state_q <= OFFER_LIMIT;
          else if (preempt) offer_state_q <= OFFER_EMPTY;
        end
        default: offer_state_q <= OFFER_EMPTY;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
    end else if (handover) begin
      offer_q <= form_q;
    end else begin
      unique case (offer_state_q)
        OFFER_LIMIT: offer_q.limit <= limit(offer_q).limit;
        OFFER_READY: if (start) offer_q <= follow;
        default: ;
      endcase
    end
  end

  // OUTPUTS
  // Every output to another unit comes from a register. A start, a drop and
  // the end of a section are reported in the cycle after they happen.
  mfh_ul_pkt_t                  pkt;
  mfh_ul_pkt_t                  pkt_q;
  logic                         done_q;
  logic                         drop_q;
  logic        [  UL_CTX_W-1:0] done_ctx_q;
  logic        [UL_ENTRY_W-1:0] done_entry_q;

  always_comb begin
    pkt           = '0;
    pkt.ctx       = offer_q.ctx;
    pkt.slot      = ctx_i[offer_q.ctx].slot;
    pkt.stream    = offer_stream;
    pkt.symbol    = ctx_i[offer_q.ctx].symbol;
    pkt.section   = offer_q.section;
    pkt.start_prb = offer_q.start;
    pkt.prb_count = offer_q.count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q      <= 1'b0;
      done_q       <= 1'b0;
      drop_q       <= 1'b0;
      done_ctx_q   <= '0;
      done_entry_q <= '0;
      pkt_q        <= '0;
    end else begin
      start_q      <= start;
      done_q       <= done;
      drop_q       <= drop;
      done_ctx_q   <= offer_q.ctx;
      done_entry_q <= offer_q.entry;
      if (start) pkt_q <= pkt;
    end
  end

  assign desc_rd_valid_o   = form_state_q == FORM_READ;
  assign desc_rd_ctx_o     = form_q.ctx;
  assign desc_rd_entry_o   = form_q.entry;
  assign sect_done_o       = done_q;
  assign sect_done_ctx_o   = done_ctx_q;
  assign sect_done_entry_o = done_entry_q;
  assign late_o            = drop_q;
  assign pace_bytes_o      = offer_q.bytes;
  assign pace_take_o       = start_q;
  assign pkt_valid_o       = start_q;
  assign pkt_o             = pkt_q;

  // The egress takes over a context's busy bit in the cycle after a start
  // is reported
  always_comb begin
    busy_o = '0;
    busy_o[offer_q.ctx] = offer_state_q != OFFER_EMPTY;
    if (form_state_q != FORM_IDLE) busy_o[form_q.ctx] = 1'b1;
    if (start_q) busy_o[pkt_q.ctx] = 1'b1;
  end

  // ASSERTIONS
  `MFH_ASSERT(StartNeedsPace, !start || pace_ok, clk_i, rst_ni)
  `MFH_ASSERT(TakeOnlyAfterStart, pace_take_o == $past(start), clk_i, rst_ni)
  `MFH_ASSERT(StartsApart, !(start && start_q), clk_i, rst_ni)
  `MFH_ASSERT(StartWhenOpen, !start || open_now, clk_i, rst_ni)
  `MFH_ASSERT(StartBeforeLimit, !start || !late_now, clk_i, rst_ni)
  `MFH_ASSERT(StartInLiveContext, !start || ctx_ok[offer_q.ctx], clk_i, rst_ni)
  `MFH_ASSERT(BusyWhileOffered, !offer_go || busy_o[offer_q.ctx], clk_i, rst_ni)
  `MFH_ASSERT(BusyAfterStart, !pkt_valid_o || busy_o[pkt_o.ctx], clk_i, rst_ni)
  `MFH_ASSERT(PacketSize, !start || (offer_q.count != '0 && offer_q.count <= max_prbs_q), clk_i,
              rst_ni)
  `MFH_ASSERT(PacketFieldsKnown, !pkt_valid_o || !$isunknown(pkt_o), clk_i, rst_ni)
  `MFH_ASSERT(DescReadHeld, desc_rd_valid_o && !desc_rd_ack_i |=> desc_rd_valid_o && $stable
                            (desc_rd_ctx_o) && $stable(desc_rd_entry_o), clk_i, rst_ni)
  `MFH_ASSERT(FormHasRest, form_state_q != FORM_SPLIT || form_q.rest != '0, clk_i, rst_ni)
  `MFH_ASSERT(FollowHasRest, !start || offer_q.last || follow.rest != '0, clk_i, rst_ni)
  `MFH_ASSERT(DoneIsPending, !done || pending_i[offer_q.ctx][offer_q.entry], clk_i, rst_ni)
  `MFH_ASSERT(
      FormDiffersFromOffer,
      form_state_q == FORM_IDLE || offer_state_q == OFFER_EMPTY || {form_q.ctx, form_q.entry} != {offer_q.ctx, offer_q.entry},
      clk_i, rst_ni)
  `MFH_ASSERT_ONEHOT0(StartOrDrop, {start, drop}, clk_i, rst_ni)

  // The contexts add no section to a symbol once it may be sent
  for (genvar c = 0; c < UL_CONTEXTS; c++) begin : g_ctx_assert
    logic [DELTA_W-1:0] since;
    assign since = time_low - open_at[c];
    `MFH_ASSERT(NoNewSectionWhileOpen, !ctx_ok[c] || !$past(ctx_ok[c]) || $past(since[DELTA_W-1]
                ) || (pending_i[c] & ~$past(pending_i[c])) == '0, clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  // PRB ORDER INSIDE A SECTION
  // Tracks the next PRB of the section each class last started
  logic [UL_CONTEXTS-1:0][LAYERS-1:0][PRB_W-1:0] next_prb_q;
  logic [UL_CONTEXTS-1:0][LAYERS-1:0][SECT_W-1:0] open_section_q;
  logic [UL_CONTEXTS-1:0][LAYERS-1:0] in_section_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_section_q <= '0;
    end else begin
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        if (!ctx_ok[c]) in_section_q[c] <= '0;
      end
      if (start) begin
        in_section_q[offer_q.ctx][offer_stream]   <= !offer_q.last;
        next_prb_q[offer_q.ctx][offer_stream]     <= offer_q.start + offer_q.count;
        open_section_q[offer_q.ctx][offer_stream] <= offer_q.section;
      end
      if (drop) in_section_q[offer_q.ctx][offer_stream] <= 1'b0;
    end
  end

  `MFH_ASSERT(
      SectionInPrbOrder,
      !start || !in_section_q[offer_q.ctx][offer_stream] || (offer_q.section == open_section_q[offer_q.ctx][offer_stream] && offer_q.start == next_prb_q[offer_q.ctx][offer_stream]),
      clk_i, rst_ni)
`endif

endmodule
