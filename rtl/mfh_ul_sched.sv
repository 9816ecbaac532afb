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

  localparam int unsigned QUEUE_DEPTH = 4;  // sections read ahead of the offer
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SECT_IDX_W = $clog2(SECTIONS_PER_STREAM);
  localparam int unsigned LAT_NS_W = 12;  // start-to-last-beat time, up to 466 ns
  localparam int unsigned KEPT_W = $clog2(SECTIONS_PER_STREAM + QUEUE_DEPTH + 2);
  // Cycles from a reorder to the flush of what it kept. The reorder comes
  // four cycles after the change of eligibility.
  localparam int unsigned GRACE_CYCLES = UL_CHOICE_LAT - 4;
  localparam int unsigned GRACE_W = $clog2(GRACE_CYCLES);

  localparam int unsigned TRIPLE_W = PRB_W + 2;
  localparam int unsigned SCALED_W = LAT_NS_W + 5;

  // Packet offered to the egress
  typedef enum logic [1:0] {
    OFFER_EMPTY = 2'd0,
    OFFER_LIMIT = 2'd1,
    OFFER_READY = 2'd2
  } offer_state_e;

  // One section read ahead of the offer
  typedef struct packed {
    logic [UL_CTX_W-1:0]   ctx;
    logic [UL_ENTRY_W-1:0] entry;    // {stream, section[1:0]}
    logic [SECT_W-1:0]     section;
    logic [PRB_W-1:0]      start;
    logic [PRB_W-1:0]      rest;     // PRBs of the section not yet started
    logic [DELTA_W-1:0]    due;      // D(n, s), low bits
  } section_t;

  // The packet offered
  typedef struct packed {
    logic [UL_CTX_W-1:0]      ctx;
    logic [UL_ENTRY_W-1:0]    entry;
    logic [SECT_W-1:0]        section;
    logic [PRB_W-1:0]         start;
    logic [PRB_W-1:0]         rest;
    logic [PRB_W-1:0]         count;
    logic                     last;     // this packet ends the section
    logic [FRAME_BYTES_W-1:0] bytes;
    logic [FRAME_BEATS_W-1:0] beats;
    logic [DELTA_W-1:0]       due;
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
  // A new deadline table gives back every section taken. The lanes stay off
  // until the cycle after the sort ends, when their ranked pending bits
  // follow the finished order. A new MTU only resizes the packet offered,
  // because the sections taken do not depend on it.
  logic [PRB_W-1:0] max_prbs_q;
  logic             max_changed;
  logic             hold_q;
  logic             hold;

  assign max_changed = cfg_derived_i.max_pkt_prbs != max_prbs_q;
  assign hold        = sort_busy || hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_prbs_q <= '0;
      hold_q     <= 1'b0;
    end else begin
      max_prbs_q <= cfg_derived_i.max_pkt_prbs;
      hold_q     <= sort_busy;
    end
  end

  // SECTIONS ALREADY FINISHED
  // The contexts clear a pending bit a cycle after sect_done. The bit is
  // masked here from the next cycle until it is seen low.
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

  // EDF TAKES
  // Whole classes are taken in deadline order and their sections read one
  // by one behind the offer. Sections taken are left out of later takes by
  // the lanes' cursors, until a flush gives every unstarted one back.
  logic                                        flush;
  logic                                        idle;
  logic                                        take;
  logic [           UL_CTX_W-1:0]              take_ctx;
  logic [            LAYER_W-1:0]              take_stream;
  logic [            DELTA_W-1:0]              take_due;
  logic [SECTIONS_PER_STREAM-1:0]              take_sections;
  logic [        UL_CONTEXTS-1:0][DELTA_W-1:0] open_at;
  logic [        UL_CONTEXTS-1:0]              eligible;
  logic                                        reorder;
  logic                                        class_valid_q;

  mfh_ul_edf u_edf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_i          (ctx_i),
      .pending_i      (pending_free),
      .block_time_i   (block_time_i),
      .tx_open_ns_i   (cfg_active_i.ul_tx_open_ns),
      .deadline_i     (deadline),
      .order_i        (order),
      .hold_i         (hold),
      .restart_i      (flush),
      .idle_i         (idle),
      .take_ready_i   (!class_valid_q),
      .open_at_o      (open_at),
      .eligible_o     (eligible),
      .reorder_o      (reorder),
      .take_o         (take),
      .take_ctx_o     (take_ctx),
      .take_stream_o  (take_stream),
      .take_due_o     (take_due),
      .take_sections_o(take_sections)
  );

  // Only the UL fields of the set are read here
  logic unused_inputs;
  assign unused_inputs = ^{cfg_active_i, block_time_i[TIME_W-1:DELTA_W]};

  // CLASS TAKEN
  logic [           UL_CTX_W-1:0] class_ctx_q;
  logic [            LAYER_W-1:0] class_stream_q;
  logic [            DELTA_W-1:0] class_due_q;
  logic [SECTIONS_PER_STREAM-1:0] class_sections_q;
  logic [         SECT_IDX_W-1:0] class_first;
  logic [SECTIONS_PER_STREAM-1:0] class_rest;

  always_comb begin
    class_first = '0;
    for (int j = SECTIONS_PER_STREAM - 1; j >= 0; j--) begin
      if (class_sections_q[j]) class_first = SECT_IDX_W'(j);
    end
    class_rest = class_sections_q & ~(SECTIONS_PER_STREAM'(1) << class_first);
  end

  // DESCRIPTOR READ
  // A read stays up until it is acknowledged, even when a flush has made it
  // stale, because the contexts may already have made it. The sections
  // being read, formed and queued never outnumber the queue.
  logic                  read_valid_q;
  logic                  read_stale_q;
  logic [  UL_CTX_W-1:0] read_ctx_q;
  logic [UL_ENTRY_W-1:0] read_entry_q;
  logic [   DELTA_W-1:0] read_due_q;
  logic                  read_live;
  logic                  read_free;
  logic                  read_load;
  logic                  form_valid_q;
  logic [   COUNT_W-1:0] queue_count_q;
  logic [   COUNT_W-1:0] occupancy;

  assign read_live = read_valid_q && !read_stale_q;
  assign read_free = !read_valid_q || desc_rd_ack_i;
  assign occupancy = COUNT_W'(read_live) + COUNT_W'(form_valid_q) + queue_count_q;
  assign read_load = class_valid_q && read_free && occupancy < COUNT_W'(QUEUE_DEPTH) && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_valid_q    <= 1'b0;
      class_ctx_q      <= '0;
      class_stream_q   <= '0;
      class_sections_q <= '0;
    end else if (flush) begin
      class_valid_q <= 1'b0;
    end else if (take) begin
      class_valid_q    <= 1'b1;
      class_ctx_q      <= take_ctx;
      class_stream_q   <= take_stream;
      class_sections_q <= take_sections;
    end else if (read_load) begin
      class_valid_q    <= class_rest != '0;
      class_sections_q <= class_rest;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) class_due_q <= take_due;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_stale_q <= 1'b0;
      read_ctx_q   <= '0;
      read_entry_q <= '0;
    end else if (read_load) begin
      read_valid_q <= 1'b1;
      read_stale_q <= 1'b0;
      read_ctx_q   <= class_ctx_q;
      read_entry_q <= {class_stream_q, class_first};
    end else if (desc_rd_ack_i) begin
      read_valid_q <= 1'b0;
    end else if (flush) begin
      read_stale_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_load) read_due_q <= class_due_q;
  end

  // PER-CLASS PROGRESS
  // PRBs of the head section already started, so a section given back by a
  // flush resumes where it stopped. Only the lowest section of a class left
  // can have started.
  logic [        UL_CONTEXTS-1:0][LAYERS-1:0][PRB_W-1:0] progress_q;
  logic [            LAYER_W-1:0]                        read_stream;
  logic [         UL_ENTRIES-1:0]                        read_entries;
  logic [SECTIONS_PER_STREAM-1:0]                        read_class;
  logic [SECTIONS_PER_STREAM-1:0]                        read_below;
  logic [              PRB_W-1:0]                        read_progress;

  assign read_stream = read_entry_q[UL_ENTRY_W-1-:LAYER_W];
  assign read_entries = pending_free[read_ctx_q];
  assign read_class = read_entries[read_stream*SECTIONS_PER_STREAM+:SECTIONS_PER_STREAM];
  assign read_below = read_class &
      ((SECTIONS_PER_STREAM'(1) << read_entry_q[SECT_IDX_W-1:0]) - SECTIONS_PER_STREAM'(1));
  assign read_progress = read_below == '0 ? progress_q[read_ctx_q][read_stream] : '0;

  // FORM AND QUEUE
  section_t                   form_q;
  section_t [QUEUE_DEPTH-1:0] queue_q;
  logic     [    QUEUE_W-1:0] queue_head_q;
  logic     [    QUEUE_W-1:0] queue_tail_q;
  logic                       form_load;
  logic                       push;
  logic                       handover;

  assign form_load = desc_rd_ack_i && read_live && !flush;
  assign push      = form_valid_q && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_valid_q <= 1'b0;
    end else begin
      form_valid_q <= form_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (form_load) begin
      form_q.ctx     <= read_ctx_q;
      form_q.entry   <= read_entry_q;
      form_q.section <= desc_rd_data_i.section;
      form_q.start   <= desc_rd_data_i.start_prb + read_progress;
      form_q.rest    <= desc_rd_data_i.prb_count - read_progress;
      form_q.due     <= read_due_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else if (flush) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (push) queue_tail_q <= queue_tail_q + QUEUE_W'(1);
      if (handover) queue_head_q <= queue_head_q + QUEUE_W'(1);
      queue_count_q <= queue_count_q + COUNT_W'(push) - COUNT_W'(handover);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) queue_q[queue_tail_q] <= form_q;
  end

  // PACING
  // The pacer's level is the bucket of a cycle that follows no start. A
  // start is never made in the cycle after another, so it is the bucket
  // whenever a start is possible.
  localparam int unsigned CHARGE_W = PACER_W + 2;

  hand_t                     offer_q;
  offer_state_e              offer_state_q;
  logic         [CHARGE_W:0] pace_gained;
  logic         [CHARGE_W:0] pace_charge;
  logic                      pace_ok;

  assign pace_gained = (CHARGE_W + 1)'(pace_level_i) + (CHARGE_W + 1)'(cfg_active_i.pacer_rate);
  assign pace_charge = (CHARGE_W + 1)'({
    (CHARGE_W + 1)'(offer_q.bytes) + (CHARGE_W + 1)'(cfg_active_i.pacer_overhead), 4'b0
  });
  assign pace_ok = pace_gained >= pace_charge;

  // OFFER CONDITIONS
  logic [LAYER_W-1:0] offer_stream;
  logic               offer_alive;
  logic               open_now;
  logic               late_now;
  logic               offer_go;
  logic               start;
  logic               drop;
  logic               start_q;  // a packet started in the cycle before
  logic               done;
  logic [DELTA_W-1:0] open_since;
  logic [DELTA_W-1:0] slack;

  assign offer_stream = offer_q.entry[UL_ENTRY_W-1-:LAYER_W];
  assign offer_alive = ctx_ok[offer_q.ctx] && !flush;
  assign open_since = time_low - open_at[offer_q.ctx];
  assign open_now = !open_since[DELTA_W-1];
  assign slack = offer_q.limit - time_low;
  assign late_now = slack[DELTA_W-1];

  // The egress and the pacer learn of a start in the next cycle, so no
  // start follows another directly
  assign offer_go = offer_state_q == OFFER_READY && offer_alive && open_now && !late_now &&
                    pace_ok && !start_q && !max_changed;
  assign start = offer_go && pkt_ready_i;
  assign drop = offer_state_q == OFFER_READY && offer_alive && late_now && !max_changed;
  assign done = drop || (start && offer_q.last);

  always_comb begin
    done_now = '0;
    done_now[offer_q.ctx][offer_q.entry] = done;
  end

  // The queue head moves up when the offer is empty or its section ends
  assign handover = queue_count_q != '0 && !flush && !max_changed &&
                    (offer_state_q == OFFER_EMPTY || done);

  // FLUSH
  // Every section taken and not started is given back on a new table, or
  // when a symbol loses eligibility with sections taken. A symbol
  // that turns eligible with a class ahead of one taken flushes nothing, so
  // the port stays busy while its classes queue up behind. The sections
  // taken by then are counted, and those not ended GRACE_CYCLES after the
  // reorder are flushed, so that every start out of deadline order falls
  // within UL_CHOICE_LAT of the change.
  logic [UL_CONTEXTS-1:0] taken;
  logic [     KEPT_W-1:0] in_flight;
  logic [     KEPT_W-1:0] kept_q;  // taken before a reorder, not yet ended
  logic [    GRACE_W-1:0] grace_q;
  logic                   overdue;

  always_comb begin
    taken = '0;
    in_flight = KEPT_W'(read_live) + KEPT_W'(form_valid_q) + KEPT_W'(queue_count_q) +
                KEPT_W'(offer_state_q != OFFER_EMPTY);
    if (class_valid_q) begin
      taken[class_ctx_q] = 1'b1;
      for (int j = 0; j < SECTIONS_PER_STREAM; j++) in_flight += KEPT_W'(class_sections_q[j]);
    end
    if (read_live) taken[read_ctx_q] = 1'b1;
    if (form_valid_q) taken[form_q.ctx] = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (COUNT_W'(QUEUE_W'(i) - queue_head_q) < queue_count_q) taken[queue_q[i].ctx] = 1'b1;
    end
    if (offer_state_q != OFFER_EMPTY) taken[offer_q.ctx] = 1'b1;
  end

  assign overdue = kept_q != '0 && grace_q == '0;
  assign flush   = table_changed || |(taken & ~eligible) || overdue;
  assign idle    = taken == '0;

  // A second reorder recounts the sections but keeps the first deadline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q  <= '0;
      grace_q <= '0;
    end else if (flush) begin
      kept_q  <= '0;
      grace_q <= '0;
    end else begin
      if (reorder) kept_q <= in_flight - KEPT_W'(done);
      else if (kept_q != '0) kept_q <= kept_q - KEPT_W'(done);
      if (reorder && kept_q == '0) grace_q <= GRACE_W'(GRACE_CYCLES - 1);
      else if (grace_q != '0) grace_q <= grace_q - GRACE_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_q <= '0;
    end else begin
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        if (!ctx_ok[c]) progress_q[c] <= '0;
      end
      if (start && !offer_q.last) begin
        progress_q[offer_q.ctx][offer_stream] <= progress_q[offer_q.ctx][offer_stream] +
            offer_q.count;
      end else if (done) begin
        progress_q[offer_q.ctx][offer_stream] <= '0;
      end
    end
  end

  // OFFER
  // The packet after a start, and the queue head, are sized in the cycle
  // they move up and get their latest start in the next, so a packet is
  // offered again two cycles after a start
  hand_t arriving;
  hand_t follow;

  always_comb begin
    arriving         = '0;
    arriving.ctx     = queue_q[queue_head_q].ctx;
    arriving.entry   = queue_q[queue_head_q].entry;
    arriving.section = queue_q[queue_head_q].section;
    arriving.start   = queue_q[queue_head_q].start;
    arriving.rest    = queue_q[queue_head_q].rest;
    arriving.due     = queue_q[queue_head_q].due;
    arriving         = split(arriving, max_prbs_q);

    follow           = offer_q;
    follow.start     = offer_q.start + offer_q.count;
    follow.rest      = offer_q.rest - offer_q.count;
    follow           = split(follow, max_prbs_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_state_q <= OFFER_EMPTY;
    end else begin
      unique case (offer_state_q)
        OFFER_EMPTY: if (handover) offer_state_q <= OFFER_LIMIT;
        OFFER_LIMIT: begin
          if (!offer_alive) offer_state_q <= OFFER_EMPTY;
          else if (!max_changed) offer_state_q <= OFFER_READY;
        end
        OFFER_READY: begin
          if (!offer_alive) offer_state_q <= OFFER_EMPTY;
          else if (max_changed) offer_state_q <= OFFER_LIMIT;
          else if (done) offer_state_q <= handover ? OFFER_LIMIT : OFFER_EMPTY;
          else if (start) offer_state_q <= OFFER_LIMIT;
        end
        default: offer_state_q <= OFFER_EMPTY;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
    end else if (handover) begin
      offer_q <= arriving;
    end else if (max_changed && offer_state_q != OFFER_EMPTY) begin
      offer_q <= split(offer_q, cfg_derived_i.max_pkt_prbs);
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

  assign desc_rd_valid_o   = read_valid_q;
  assign desc_rd_ctx_o     = read_ctx_q;
  assign desc_rd_entry_o   = read_entry_q;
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
    busy_o = taken;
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
  `MFH_ASSERT(AckOnlyForRead, !desc_rd_ack_i || read_valid_q, clk_i, rst_ni)
  `MFH_ASSERT(TakeOnlyWhenFree, !take || !class_valid_q, clk_i, rst_ni)
  `MFH_ASSERT(ClassHasSections, !class_valid_q || class_sections_q != '0, clk_i, rst_ni)
  `MFH_ASSERT(OccupancyBound, occupancy <= COUNT_W'(QUEUE_DEPTH), clk_i, rst_ni)
  `MFH_ASSERT(QueueRoom, !push || handover || queue_count_q < COUNT_W'(QUEUE_DEPTH), clk_i, rst_ni)
  `MFH_ASSERT(HandoverFromQueue, !handover || queue_count_q != '0, clk_i, rst_ni)
  `MFH_ASSERT(FormHasRest, !form_valid_q || form_q.rest != '0, clk_i, rst_ni)
  `MFH_ASSERT(FormIsPending, !form_valid_q || flush || pending_i[form_q.ctx][form_q.entry], clk_i,
              rst_ni)
  `MFH_ASSERT(FollowHasRest, !start || offer_q.last || follow.rest != '0, clk_i, rst_ni)
  `MFH_ASSERT(DoneIsPending, !done || pending_i[offer_q.ctx][offer_q.entry], clk_i, rst_ni)
  `MFH_ASSERT(NoTakeWhileFlush, !(take && flush), clk_i, rst_ni)
  `MFH_ASSERT_ONEHOT0(StartOrDrop, {start, drop}, clk_i, rst_ni)

  // The contexts add no section to a symbol once it may be sent
  for (genvar c = 0; c < UL_CONTEXTS; c++) begin : g_ctx_assert
    logic [DELTA_W-1:0] since;
    assign since = time_low - open_at[c];
    `MFH_ASSERT(NoNewSectionWhileOpen, !ctx_ok[c] || !$past(ctx_ok[c]) || $past(since[DELTA_W-1]
                ) || (pending_i[c] & ~$past(pending_i[c])) == '0, clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  // SECTIONS IN FLIGHT
  // A section is taken once until it ends or a flush gives it back, and the
  // one offered is the lowest left of its class
  logic [        UL_CONTEXTS-1:0][UL_ENTRIES-1:0] held;
  logic                                           held_twice;
  logic [         UL_ENTRIES-1:0]                 offer_entries;
  logic [SECTIONS_PER_STREAM-1:0]                 offer_class;
  logic [SECTIONS_PER_STREAM-1:0]                 offer_below;

  always_comb begin
    held       = '0;
    held_twice = 1'b0;
    for (int j = 0; j < SECTIONS_PER_STREAM; j++) begin
      if (class_valid_q && class_sections_q[j])
        held[class_ctx_q][{class_stream_q, SECT_IDX_W'(j)}] = 1'b1;
    end
    if (read_live) begin
      held_twice |= held[read_ctx_q][read_entry_q];
      held[read_ctx_q][read_entry_q] = 1'b1;
    end
    if (form_valid_q) begin
      held_twice |= held[form_q.ctx][form_q.entry];
      held[form_q.ctx][form_q.entry] = 1'b1;
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (COUNT_W'(QUEUE_W'(i) - queue_head_q) < queue_count_q) begin
        held_twice |= held[queue_q[i].ctx][queue_q[i].entry];
        held[queue_q[i].ctx][queue_q[i].entry] = 1'b1;
      end
    end
    if (offer_state_q != OFFER_EMPTY) begin
      held_twice |= held[offer_q.ctx][offer_q.entry];
    end
    offer_entries = pending_free[offer_q.ctx];
    offer_class = offer_entries[offer_stream*SECTIONS_PER_STREAM+:SECTIONS_PER_STREAM];
    offer_below   = offer_class & ((SECTIONS_PER_STREAM'(1) << offer_q.entry[SECT_IDX_W-1:0]) -
                                   SECTIONS_PER_STREAM'(1));
  end

  `MFH_ASSERT(TakenOnce, !held_twice, clk_i, rst_ni)
  `MFH_ASSERT(OfferInEntryOrder, offer_state_q != OFFER_READY || offer_below == '0, clk_i, rst_ni)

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
