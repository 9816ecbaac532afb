// Block time, symbol schedule and exact-cycle instants.
module mfh_timebase
  import mfh_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [    TIME_W-1:0] time_ns_i,
    input  logic                         time_step_i,
    input  logic                         enable_i,
    input  mfh_cfg_t                     cfg_active_i,
    input  logic                         cfg_pending_valid_i,
    input  mfh_cfg_t                     cfg_pending_i,
    output logic                         cfg_apply_o,
    output logic        [SLOT_NUM_W-1:0] cfg_apply_slot_o,
    output logic                         running_o,
    output logic        [    TIME_W-1:0] block_time_o,
    output logic        [    TIME_W-1:0] block_time_ahead_o,   // two cycles on
    output mfh_sym_ev_t                  ev_dl_open_o,
    output logic        [    TIME_W-1:0] ev_dl_open_start_o,
    output mfh_sym_ev_t                  ev_dl_close_o,
    output mfh_sym_ev_t                  ev_prefetch_next_o,   // seen two cycles ahead
    output mfh_sym_ev_t                  ev_playout_next_o,    // seen two cycles ahead
    output mfh_sym_ev_t                  ev_sym_start_o,
    output logic                         ev_abandon_o,
    output logic                         step_o,
    output logic        [           2:0] abandoned_o,
    output logic        [     SYM_W-1:0] next_open_symbol_o,
    output logic                         next_open_valid_o
);

  `include "mfh_assert.svh"

  localparam int unsigned DEPTH = 8;  // schedule ring entries
  localparam int unsigned ALIGN_HOLD = 256;  // cycles without a known next window
  localparam int unsigned HOLD_W = $clog2(ALIGN_HOLD + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // Trackers, in the order of the instants of one symbol
  localparam int unsigned OPEN = 0;
  localparam int unsigned CLOSE = 1;
  localparam int unsigned PREFETCH = 2;
  localparam int unsigned PLAYOUT = 3;
  localparam int unsigned START = 4;
  localparam int unsigned TRACKERS = 5;

  // Delay-line taps. A value of time_ns_i in cycle t is in stage 0 in cycle
  // t + 1, so stage TIME_LATENCY - 1 - a holds the block time of a cycles on.
  localparam int unsigned STAGES = TIME_LATENCY;
  localparam int unsigned NOW = TIME_LATENCY - 1;
  localparam int unsigned AHEAD_1 = NOW - 1;
  localparam int unsigned AHEAD_2 = NOW - 2;
  localparam int unsigned AHEAD_3 = NOW - 3;
  localparam int unsigned AHEAD_4 = NOW - 4;

  // BLOCK TIME
  logic [STAGES-1:0][TIME_W-1:0] time_q;
  logic [STAGES-1:0]             step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      step_q <= '0;
    end else begin
      time_q <= {time_q[STAGES-2:0], time_ns_i};
      step_q <= {step_q[STAGES-2:0], time_step_i};
    end
  end

  assign block_time_o       = time_q[NOW];
  assign block_time_ahead_o = time_q[AHEAD_2];
  assign step_o             = step_q[NOW];

  // SCHEDULE CONTROL
  // Decisions made in cycle y produce events seen in y + 1 for instants in
  // y + 2. A step in y + 2 is handled in y, so the abandon is seen in the
  // cycle before the step cycle and T_a is the step cycle's block time.
  // The prefetch and play-out trackers run one cycle earlier still, so that
  // the play-out can register what it does on their instants. Their hold is
  // the hold of the next cycle as far as it is known.
  // A cleared ENABLE is abandoned in the cycle it is seen. The events leave
  // here ungated and mfh_top withdraws those of that cycle, so that no path
  // runs from the registers through this unit.
  // A step whose step cycle is the first or second running cycle is a step
  // of the running schedule, so it is taken in the cycle ENABLE is seen. For
  // the first one T_a is read a cycle early and there is no abandon, because
  // nothing can be in flight.
  logic running_q;
  logic ev_abandon_q;
  logic enable_seen;
  logic stop;
  logic step_restart;
  logic step_at_enable;
  logic flush;
  logic hold;
  logic hold_next;

  assign enable_seen    = enable_i & ~running_q;
  assign stop           = running_q & ~enable_i;
  assign step_restart   = enable_i & step_q[AHEAD_2];
  assign step_at_enable = enable_seen & step_q[AHEAD_1];
  assign flush          = stop | step_restart;
  assign hold           = ~running_q | ~enable_i | step_q[AHEAD_2] | step_q[AHEAD_1];
  assign hold_next      = ~running_q | ~enable_i | step_q[AHEAD_3] | step_q[AHEAD_2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      ev_abandon_q <= 1'b0;
    end else begin
      ev_abandon_q <= step_restart;
      if (enable_seen) begin
        running_q <= 1'b1;
      end else if (stop) begin
        running_q <= 1'b0;
      end
    end
  end

  assign running_o    = running_q;
  assign ev_abandon_o = ev_abandon_q;

  // GENERATOR
  logic                                    gen_start;
  logic                                    gen_start_step;
  logic         [  TIME_W-1:0]             gen_start_time;
  logic                                    gen_wr;
  logic         [   SYM_W-1:0]             gen_symbol;
  mfh_sym_cfg_t                            gen_cfg;
  logic         [TRACKERS-1:0][TIME_W-1:0] gen_instant;
  logic                                    gen_skip;
  logic                                    gen_skip_window;
  logic                                    gen_counting;
  logic                                    ring_full;

  assign gen_start      = enable_seen | step_restart;
  assign gen_start_step = step_restart | step_at_enable;

  always_comb begin
    gen_start_time = time_q[NOW];
    if (step_restart) begin
      gen_start_time = time_q[AHEAD_2];
    end else if (step_at_enable) begin
      gen_start_time = time_q[AHEAD_1];
    end
  end

  mfh_tb_gen u_gen (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (gen_start),
      .start_time_i       (gen_start_time),
      .start_step_i       (gen_start_step),
      .start_enable_i     (enable_seen),
      .stop_i             (stop),
      .full_i             (ring_full),
      .cfg_active_i       (cfg_active_i),
      .cfg_pending_valid_i(cfg_pending_valid_i),
      .pending_period_i   (cfg_pending_i.slot_period_ns),
      .wr_o               (gen_wr),
      .wr_symbol_o        (gen_symbol),
      .wr_cfg_o           (gen_cfg),
      .wr_open_o          (gen_instant[OPEN]),
      .wr_close_o         (gen_instant[CLOSE]),
      .wr_prefetch_o      (gen_instant[PREFETCH]),
      .wr_playout_o       (gen_instant[PLAYOUT]),
      .wr_start_o         (gen_instant[START]),
      .apply_o            (cfg_apply_o),
      .apply_slot_o       (cfg_apply_slot_o),
      .skip_o             (gen_skip),
      .skip_window_o      (gen_skip_window),
      .counting_o         (gen_counting)
  );

  // Only the period of a waiting set is read here, the rest arrives through the active set
  logic unused_pending;
  assign unused_pending = ^{cfg_pending_i.layers, cfg_pending_i.prbs,
                            cfg_pending_i.sym_offset_ns, cfg_pending_i.playout_advance_ns,
                            cfg_pending_i.rx_early_ns, cfg_pending_i.rx_late_ns,
                            cfg_pending_i.prefetch_lead_ns, cfg_pending_i.mtu,
                            cfg_pending_i.ethertype, cfg_pending_i.dst_mac,
                            cfg_pending_i.src_mac, cfg_pending_i.ul_tx_open_ns,
                            cfg_pending_i.ul_deadline_ns, cfg_pending_i.pacer_rate,
                            cfg_pending_i.pacer_overhead};

  // SCHEDULE RING
  logic         [     PTR_W:0]                        wr_ptr_q;
  logic         [   DEPTH-1:0][SYM_W-1:0]             ring_symbol_q;
  mfh_sym_cfg_t [   DEPTH-1:0]                        ring_cfg_q;
  logic         [TRACKERS-1:0][DEPTH-1:0][TIME_W-1:0] ring_instant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
    end else if (gen_wr) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  // Entries are read only between a tracker's pointer and the write pointer
  always_ff @(posedge clk_i) begin
    if (gen_wr && !flush) begin
      ring_symbol_q[wr_ptr_q[PTR_W-1:0]] <= gen_symbol;
      ring_cfg_q[wr_ptr_q[PTR_W-1:0]]    <= gen_cfg;
      for (int t = 0; t < TRACKERS; t++) begin
        ring_instant_q[t][wr_ptr_q[PTR_W-1:0]] <= gen_instant[t];
      end
    end
  end

  // TRACKERS
  logic [TRACKERS-1:0]          fire;
  logic [TRACKERS-1:0][PTR_W:0] rd_ptr;
  logic [TRACKERS-1:0][PTR_W:0] count;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_track
    localparam bit EARLY = (t == PREFETCH) || (t == PLAYOUT);

    mfh_tb_track #(
        .DEPTH(DEPTH)
    ) u_track (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush),
        .hold_i      (EARLY ? hold_next : hold),
        .wr_ptr_i    (wr_ptr_q),
        .instant_i   (ring_instant_q[t]),
        .time_ahead_i(EARLY ? time_q[AHEAD_4] : time_q[AHEAD_3]),
        .fire_o      (fire[t]),
        .rd_ptr_o    (rd_ptr[t]),
        .count_o     (count[t])
    );
  end

  // The write in flight counts as used, because the generator checks for
  // room several cycles before it writes. The early trackers never hold more
  // than the start tracker, so the ring fills as before.
  always_comb begin
    ring_full = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (count[t] + (PTR_W + 1)'(gen_wr) >= (PTR_W + 1)'(DEPTH)) begin
        ring_full = 1'b1;
      end
    end
  end

  // EVENTS
  mfh_sym_ev_t [TRACKERS-1:0] ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        ev_q[t] <= '0;
        if (fire[t]) begin
          ev_q[t].valid  <= 1'b1;
          ev_q[t].symbol <= ring_symbol_q[rd_ptr[t][PTR_W-1:0]];
          ev_q[t].cfg    <= ring_cfg_q[rd_ptr[t][PTR_W-1:0]];
        end
      end
    end
  end

  logic [TRACKERS-1:0] ev_valid;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      ev_valid[t] = ev_q[t].valid;
    end
  end

  // Symbol start of the symbol whose window opens, for the UL contexts
  logic [TIME_W-1:0] open_start_q;

  always_ff @(posedge clk_i) begin
    if (fire[OPEN]) begin
      open_start_q <= ring_instant_q[START][rd_ptr[OPEN][PTR_W-1:0]];
    end
  end

  assign ev_dl_open_start_o = open_start_q;

  assign ev_dl_open_o       = ev_q[OPEN];
  assign ev_dl_close_o      = ev_q[CLOSE];
  assign ev_prefetch_next_o = ev_q[PREFETCH];
  assign ev_playout_next_o  = ev_q[PLAYOUT];
  assign ev_sym_start_o     = ev_q[START];

  // ALIGNMENT HOLD
  // The next window stays unknown for exactly ALIGN_HOLD cycles from the
  // first running cycle or the step cycle, however soon the generator is
  // done, so that the ingress calls every frame in them early.
  logic [HOLD_W-1:0] align_left_d;
  logic [HOLD_W-1:0] align_left_q;
  logic              running_d;

  always_comb begin
    align_left_d = align_left_q - HOLD_W'(align_left_q != '0);
    if (enable_seen || ev_abandon_q) begin
      align_left_d = HOLD_W'(ALIGN_HOLD);
    end
  end

  assign running_d = enable_seen | (running_q & ~stop);

  // SKIPPED SYMBOLS
  // The skipped symbols of a step are held and counted in the last cycle of
  // its alignment hold, so that a stop in the hold does not change when they
  // count. A new alignment that starts before then drops them. They leave at
  // most six a cycle, so that an order-rule skip still fits the output.
  localparam int unsigned SKIP_W = 4;
  localparam int unsigned SKIP_OUT_MAX = 6;

  logic [SKIP_W-1:0] skip_held_q;
  logic [SKIP_W-1:0] skip_out_q;
  logic [SKIP_W-1:0] skip_chunk;
  logic              skip_release;

  assign skip_release = align_left_q == HOLD_W'(1);
  assign skip_chunk   = (skip_out_q > SKIP_W'(SKIP_OUT_MAX)) ? SKIP_W'(SKIP_OUT_MAX) : skip_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_held_q <= '0;
      skip_out_q  <= '0;
    end else begin
      if (gen_start || skip_release) begin
        skip_held_q <= '0;
      end else begin
        skip_held_q <= skip_held_q + SKIP_W'(gen_skip_window);
      end
      if (skip_release) begin
        skip_out_q <= skip_held_q;
      end else begin
        skip_out_q <= skip_out_q - skip_chunk;
      end
    end
  end

  assign abandoned_o = skip_chunk[2:0] + {2'b00, gen_skip};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_left_q <= '0;
    end else begin
      align_left_q <= align_left_d;
    end
  end

  // NEXT WINDOW TO OPEN
  // The open tracker has already moved past a symbol whose event is being
  // seen, so this register changes in the cycle of W(n) itself. It is
  // withdrawn in the abandon cycle, together with the contexts.
  logic [SYM_W-1:0] next_open_symbol_q;
  logic             next_open_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_open_valid_q <= 1'b0;
    end else begin
      next_open_valid_q <= running_d & (align_left_d == '0) & (count[OPEN] != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    next_open_symbol_q <= ring_symbol_q[rd_ptr[OPEN][PTR_W-1:0]];
  end

  assign next_open_symbol_o = next_open_symbol_q;
  assign next_open_valid_o  = next_open_valid_q;

  // ASSERTIONS
  // An event fires in the cycle before its instant is first reached, and an
  // early one a cycle before that
  logic [TRACKERS-1:0] fired_late;
  logic [TRACKERS-1:0] fired_early;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (t == PREFETCH || t == PLAYOUT) begin
        fired_late[t]  = fire[t] && time_q[AHEAD_2] >= ring_instant_q[t][rd_ptr[t][PTR_W-1:0]];
        fired_early[t] = fire[t] && time_q[AHEAD_3] < ring_instant_q[t][rd_ptr[t][PTR_W-1:0]];
      end else begin
        fired_late[t]  = fire[t] && time_q[AHEAD_1] >= ring_instant_q[t][rd_ptr[t][PTR_W-1:0]];
        fired_early[t] = fire[t] && time_q[AHEAD_2] < ring_instant_q[t][rd_ptr[t][PTR_W-1:0]];
      end
    end
  end

  `MFH_ASSERT(EventNotEarly, fired_early == '0, clk_i, rst_ni)
  `MFH_ASSERT(EventNotLate, fired_late == '0, clk_i, rst_ni)

  `MFH_ASSERT(AbandonBeforeStep, !ev_abandon_q || step_q[AHEAD_1], clk_i, rst_ni)
  `MFH_ASSERT_NEVER(EventWithAbandon, ev_abandon_q && ev_valid != '0, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(EventStopped, !running_q && ev_valid != '0, clk_i, rst_ni)
  `MFH_ASSERT(EarlyWithinStart, count[PREFETCH] <= count[START] && count[PLAYOUT] <= count[START],
              clk_i, rst_ni)
  // The next window to open moves only in the cycle after an open event
  logic             open_seen_q;
  logic [SYM_W-1:0] next_open_prev_q;
  logic             next_open_prev_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_seen_q            <= 1'b0;
      next_open_prev_q       <= '0;
      next_open_prev_valid_q <= 1'b0;
    end else begin
      open_seen_q            <= ev_valid[OPEN] & ~stop;
      next_open_prev_q       <= next_open_symbol_q;
      next_open_prev_valid_q <= next_open_valid_q;
    end
  end

  logic next_open_moved;

  assign next_open_moved = next_open_valid_q & next_open_prev_valid_q &
                           (next_open_symbol_q != next_open_prev_q);

  `MFH_ASSERT(NextOpenMovesOnOpen, !next_open_moved || open_seen_q, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(RingOverflow, gen_wr && count[START] >= (PTR_W + 1)'(DEPTH), clk_i, rst_ni)
  `MFH_ASSERT_NEVER(ApplyStopped, cfg_apply_o && !running_q, clk_i, rst_ni)
  // A step that flushes the ring in the last cycle of a hold starts its own
  `MFH_ASSERT(
      AlignedWithinHold,
      !(running_q && enable_i && align_left_q == HOLD_W'(1) && !ev_abandon_q) || count[OPEN] != '0,
      clk_i, rst_ni)
  `MFH_ASSERT_NEVER(SkipsWalkedWithinHold,
                    skip_release && !ev_abandon_q && (gen_counting || gen_skip_window), clk_i,
                    rst_ni)
  `MFH_ASSERT_NEVER(SkipHeldOverflow, gen_skip_window && skip_held_q == '1, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(SkipOutLeft, skip_release && skip_out_q != '0, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(OpenDuringHold, align_left_q != '0 && ev_valid[OPEN] && !stop, clk_i, rst_ni)

endmodule
