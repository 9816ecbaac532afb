// Slot alignment and symbol generator feeding the schedule ring.
module mfh_tb_gen
  import mfh_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic         [    TIME_W-1:0] start_time_i,         // T_a
    input  logic                          start_step_i,         // alignment after a time step
    input  logic                          start_enable_i,       // alignment after an enable
    input  logic                          stop_i,
    input  logic                          full_i,
    input  mfh_cfg_t                      cfg_active_i,
    input  logic                          cfg_pending_valid_i,
    input  logic         [   DELTA_W-1:0] pending_period_i,
    output logic                          wr_o,
    output logic         [     SYM_W-1:0] wr_symbol_o,
    output mfh_sym_cfg_t                  wr_cfg_o,
    output logic         [    TIME_W-1:0] wr_open_o,
    output logic         [    TIME_W-1:0] wr_close_o,
    output logic         [    TIME_W-1:0] wr_prefetch_o,
    output logic         [    TIME_W-1:0] wr_playout_o,
    output logic         [    TIME_W-1:0] wr_start_o,
    output logic                          apply_o,
    output logic         [SLOT_NUM_W-1:0] apply_slot_o,
    output logic                          skip_o,               // by the order rule
    output logic                          skip_window_o,        // in the skip window of a step
    output logic                          counting_o            // skip window not yet walked
);

  `include "mfh_assert.svh"

  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned LAST_INDEX = SYMBOLS_PER_SLOT - 1;

  // Instants kept per symbol, all measured back from S(n)
  localparam int unsigned OPEN = 0;
  localparam int unsigned CLOSE = 1;
  localparam int unsigned PREFETCH = 2;
  localparam int unsigned PLAYOUT = 3;
  localparam int unsigned INSTANTS = 4;

  typedef enum logic [4:0] {
    GEN_IDLE,
    GEN_DELTA,
    GEN_SUM_LOW,
    GEN_SUM_HIGH,
    GEN_DIV_START,
    GEN_DIVIDE,
    GEN_BASE_LOW,
    GEN_BASE_HIGH,
    GEN_SETTLE,
    GEN_SLOT,
    GEN_FIND,
    GEN_LOAD,
    GEN_START_HIGH,
    GEN_INSTANT_LOW,
    GEN_INSTANT_HIGH,
    GEN_COMPARE,
    GEN_DECIDE
  } gen_state_e;

  gen_state_e state_q, state_d;

  // ALIGNMENT STATE
  logic [TIME_W-1:0] align_time_q;  // T_a
  logic [TIME_W-1:0] holdoff_time_q;  // T_a + STEP_HOLDOFF_NS
  logic count_skips_q;
  logic holdoff_q;
  logic report_first_q;  // report the first scheduled slot after enable
  logic count_only_q;  // stopped, walking the rest of a step's skip window
  logic realign_q;  // period change: ceil division, then apply
  logic find_q;  // skip the symbols of the first slot that start too early
  logic first_slot_early_q;  // the first slot after an alignment starts before T_a
  logic [DELTA_W+1:0] align_offset_q;  // added to T_a before the division
  logic [DELTA_W-1:0] period_less_one_q;
  logic [TIME_W-1:0] dividend_q;
  logic [DELTA_W-1:0] divisor_q;
  logic sum_carry_q;
  logic holdoff_carry_q;

  // GENERATOR STATE
  logic [TIME_W-1:0] slot_start_q;
  logic [TIME_W-1:0] next_slot_start_q;
  logic [SLOT_NUM_W-1:0] slot_num_q;
  logic [SYM_IDX_W-1:0] index_q;
  logic [SYM_W-1:0] symbol_q;
  mfh_sym_cfg_t sym_cfg_q;
  logic [INSTANTS-1:0][DELTA_W:0] delta_q;
  logic [TIME_W-1:0] start_q;  // S(n)
  logic start_carry_q;
  logic next_carry_q;
  logic [INSTANTS-1:0][TIME_W:0] instant_q;  // sign bit on top
  logic [INSTANTS-1:0] borrow_q;

  // Previous scheduled symbol, for the order rule: W, C, F, P and S
  localparam int unsigned ORDERED = INSTANTS + 1;
  localparam int unsigned START = INSTANTS;
  logic have_prev_q;
  logic [ORDERED-1:0][TIME_W-1:0] prev_q;
  logic [ORDERED-1:0][TIME_W:0] current;  // sign bit on top

  // Split compares against T_a and T_a + STEP_HOLDOFF_NS: high less, high
  // equal, low less
  localparam int unsigned CMP_ALIGN = 0;
  localparam int unsigned CMP_HOLDOFF = 1;
  localparam int unsigned COMPARES = 2;
  logic         [  COMPARES-1:0] high_less_q;
  logic         [  COMPARES-1:0] high_equal_q;
  logic         [  COMPARES-1:0] low_less_q;

  // Split compares against the previous symbol: high less, high equal, low
  // at or below
  logic         [   ORDERED-1:0] order_high_less_q;
  logic         [   ORDERED-1:0] order_high_equal_q;
  logic         [   ORDERED-1:0] order_low_at_or_below_q;

  // Outputs
  logic                          wr_q;
  logic         [     SYM_W-1:0] wr_symbol_q;
  mfh_sym_cfg_t                  wr_cfg_q;
  logic                          apply_q;
  logic         [SLOT_NUM_W-1:0] apply_slot_q;
  logic                          skip_q;
  logic                          skip_window_q;

  // STOP
  // A stop during the skip window of a step does not end the walk. The
  // generator goes on deciding symbols without writing or applying anything,
  // so that the skipped symbols are counted as in a running schedule, and
  // goes idle at the first symbol it would schedule.
  logic                          counting;
  logic                          halt;
  logic                          quiet;

  assign counting = (state_q != GEN_IDLE) & holdoff_q & count_skips_q;
  assign halt     = stop_i & ~counting;
  assign quiet    = stop_i | count_only_q;

  // DIVIDER
  logic               div_start;
  logic               div_done;
  logic [ TIME_W-1:0] quotient;
  logic [DELTA_W-1:0] remainder;

  mfh_tb_div u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .abort_i    (halt | start_i),
      .dividend_i (dividend_q),
      .divisor_i  (divisor_q),
      .done_o     (div_done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  assign div_start = (state_q == GEN_DIV_START) & ~halt & ~start_i;

  // PER-SET DIFFERENCES
  // S(n) minus each of these gives W, C, F and P
  logic [INSTANTS-1:0][DELTA_W:0] delta;

  logic [DELTA_W:0] advance;

  assign advance = {1'b0, cfg_active_i.playout_advance_ns};

  always_comb begin
    delta[OPEN]     = advance + {1'b0, cfg_active_i.rx_early_ns};
    delta[CLOSE]    = advance + {1'b0, cfg_active_i.rx_late_ns};
    delta[PREFETCH] = advance + {1'b0, cfg_active_i.prefetch_lead_ns};
    delta[PLAYOUT]  = advance;
  end

  // DECISION
  logic [COMPARES-1:0] less;
  logic [ ORDERED-1:0] at_or_before;
  logic                open_negative;
  logic                before_align;
  logic                before_holdoff;
  logic                out_of_order;
  logic                schedule;
  logic                skip;
  logic                skip_window;
  logic                decide;

  assign open_negative = instant_q[OPEN][TIME_W];
  assign less = high_less_q | (high_equal_q & low_less_q);
  assign before_align = open_negative | less[CMP_ALIGN];
  assign before_holdoff = open_negative | less[CMP_HOLDOFF];
  assign at_or_before = order_high_less_q | (order_high_equal_q & order_low_at_or_below_q);
  assign out_of_order = have_prev_q & (at_or_before != '0 || open_negative);
  assign decide = (state_q == GEN_DECIDE) & ~halt & ~start_i;

  always_comb begin
    for (int k = 0; k < INSTANTS; k++) begin
      current[k] = instant_q[k];
    end
    current[START] = {1'b0, start_q};
  end

  always_comb begin
    schedule    = 1'b0;
    skip        = 1'b0;
    skip_window = 1'b0;
    if (holdoff_q) begin
      if (!before_align && before_holdoff) begin
        skip_window = count_skips_q;
      end else if (!before_holdoff) begin
        schedule = 1'b1;
      end
    end else if (out_of_order) begin
      skip = 1'b1;
    end else begin
      schedule = 1'b1;
    end
  end

  logic pass_over;

  // Still passing over symbols that start before the aligned time
  assign pass_over = (index_q != SYM_IDX_W'(LAST_INDEX)) &&
                       (cfg_active_i.sym_offset_ns[index_q] < remainder);

  // NEXT STATE
  // A waiting set takes the next slot boundary. The first slot after an
  // alignment counts as one only when it starts at or after T_a, because a
  // slot that began before a time step has no boundary after it.
  logic pending_new_period;
  logic take_boundary;

  assign pending_new_period = pending_period_i != cfg_active_i.slot_period_ns;
  assign take_boundary = cfg_pending_valid_i & ~(find_q & first_slot_early_q);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      GEN_IDLE:         state_d = GEN_IDLE;
      GEN_DELTA:        state_d = GEN_SUM_LOW;
      GEN_SUM_LOW:      state_d = GEN_SUM_HIGH;
      GEN_SUM_HIGH:     state_d = GEN_DIV_START;
      GEN_DIV_START:    state_d = GEN_DIVIDE;
      GEN_DIVIDE:       if (div_done) state_d = GEN_BASE_LOW;
      GEN_BASE_LOW:     state_d = GEN_BASE_HIGH;
      GEN_BASE_HIGH:    state_d = realign_q ? GEN_SETTLE : GEN_SLOT;
      GEN_SETTLE:       state_d = GEN_SLOT;
      GEN_SLOT: begin
        if (!full_i) begin
          if (take_boundary && pending_new_period) begin
            state_d = GEN_SUM_LOW;
          end else if (take_boundary) begin
            state_d = GEN_SETTLE;
          end else begin
            state_d = find_q ? GEN_FIND : GEN_LOAD;
          end
        end
      end
      GEN_FIND:         if (!pass_over) state_d = GEN_LOAD;
      GEN_LOAD:         if (!full_i) state_d = GEN_START_HIGH;
      GEN_START_HIGH:   state_d = GEN_INSTANT_LOW;
      GEN_INSTANT_LOW:  state_d = GEN_INSTANT_HIGH;
      GEN_INSTANT_HIGH: state_d = GEN_COMPARE;
      GEN_COMPARE:      state_d = GEN_DECIDE;
      GEN_DECIDE: begin
        if (quiet && schedule) begin
          state_d = GEN_IDLE;
        end else begin
          state_d = (index_q == SYM_IDX_W'(LAST_INDEX)) ? GEN_SLOT : GEN_LOAD;
        end
      end
      default:          state_d = GEN_IDLE;
    endcase
    if (halt) begin
      state_d = GEN_IDLE;
    end else if (start_i) begin
      state_d = GEN_DELTA;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GEN_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ALIGNMENT AND SLOT DATAPATH
  // Alignment divides T_a + PLAYOUT_ADVANCE + RX_EARLY by the slot period, so
  // the walk starts in the slot of the first symbol whose window opens at or
  // after T_a. An enable adds STEP_HOLDOFF_NS as well, because nothing before
  // the holdoff is counted then. Symbols of that slot whose offset is below
  // the remainder are passed over at one per cycle. A period change divides
  // T_b + period - 1 instead (a ceiling).
  logic [HALF_W:0] sum_low;
  logic [HALF_W:0] holdoff_low;

  assign sum_low = realign_q ?
      {1'b0, slot_start_q[HALF_W-1:0]} + {1'b0, period_less_one_q} :
      {1'b0, align_time_q[HALF_W-1:0]} + {1'b0, align_offset_q[HALF_W-1:0]};
  assign holdoff_low = {1'b0, align_time_q[HALF_W-1:0]} + (HALF_W + 1)'(STEP_HOLDOFF_NS);

  logic [HALF_W:0] base_low;


  assign base_low = {1'b0, dividend_q[HALF_W-1:0]} - {1'b0, remainder};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_time_q            <= '0;
      holdoff_time_q          <= '0;
      count_skips_q           <= 1'b0;
      holdoff_q               <= 1'b0;
      realign_q               <= 1'b0;
      find_q                  <= 1'b0;
      first_slot_early_q      <= 1'b0;
      align_offset_q          <= '0;
      period_less_one_q       <= '0;
      dividend_q              <= '0;
      divisor_q               <= '0;
      sum_carry_q             <= 1'b0;
      holdoff_carry_q         <= 1'b0;
      slot_start_q            <= '0;
      next_slot_start_q       <= '0;
      slot_num_q              <= '0;
      index_q                 <= '0;
      symbol_q                <= '0;
      sym_cfg_q               <= '0;
      delta_q                 <= '0;
      start_q                 <= '0;
      start_carry_q           <= 1'b0;
      next_carry_q            <= 1'b0;
      instant_q               <= '0;
      borrow_q                <= '0;
      have_prev_q             <= 1'b0;
      prev_q                  <= '0;
      high_less_q             <= '0;
      high_equal_q            <= '0;
      low_less_q              <= '0;
      order_high_less_q       <= '0;
      order_high_equal_q      <= '0;
      order_low_at_or_below_q <= '0;
    end else if (start_i) begin
      align_time_q  <= start_time_i;
      count_skips_q <= start_step_i;
      holdoff_q     <= 1'b1;
      realign_q     <= 1'b0;
      find_q        <= 1'b1;
      have_prev_q   <= 1'b0;
    end else begin
      unique case (state_q)
        GEN_DELTA: begin
          delta_q <= delta;
          divisor_q <= cfg_active_i.slot_period_ns;
          align_offset_q <= {1'b0, delta[OPEN]} +
                            (count_skips_q ? '0 : (DELTA_W + 2)'(STEP_HOLDOFF_NS));
        end

        GEN_SUM_LOW: begin
          dividend_q[HALF_W-1:0]     <= sum_low[HALF_W-1:0];
          sum_carry_q                <= sum_low[HALF_W];
          holdoff_time_q[HALF_W-1:0] <= holdoff_low[HALF_W-1:0];
          holdoff_carry_q            <= holdoff_low[HALF_W];
        end

        GEN_SUM_HIGH: begin
          if (realign_q) begin
            dividend_q[TIME_W-1:HALF_W] <= slot_start_q[TIME_W-1:HALF_W] + HALF_W'(sum_carry_q);
          end else begin
            dividend_q[TIME_W-1:HALF_W] <= align_time_q[TIME_W-1:HALF_W] +
                                           HALF_W'(align_offset_q[DELTA_W+1:DELTA_W]) +
                                           HALF_W'(sum_carry_q);
          end
          holdoff_time_q[TIME_W-1:HALF_W] <= align_time_q[TIME_W-1:HALF_W] +
                                             HALF_W'(holdoff_carry_q);
        end

        GEN_BASE_LOW: begin
          slot_start_q[HALF_W-1:0] <= base_low[HALF_W-1:0];
          start_carry_q            <= base_low[HALF_W];
          first_slot_early_q       <= (DELTA_W + 2)'(remainder) > align_offset_q;
        end

        GEN_BASE_HIGH: begin
          slot_start_q[TIME_W-1:HALF_W] <= dividend_q[TIME_W-1:HALF_W] - HALF_W'(start_carry_q);
          slot_num_q <= quotient[SLOT_NUM_W-1:0];
          symbol_q <= {quotient[SYM_W-5:0], 4'b0000} - {quotient[SYM_W-2:0], 1'b0};
          index_q <= '0;
        end

        GEN_SETTLE: begin
          realign_q <= 1'b0;
        end

        GEN_SLOT: begin
          if (!full_i && take_boundary && pending_new_period) begin
            realign_q         <= 1'b1;
            find_q            <= 1'b0;
            divisor_q         <= pending_period_i;
            period_less_one_q <= pending_period_i - 1'b1;
          end
        end

        GEN_FIND: begin
          if (pass_over) begin
            index_q  <= index_q + 1'b1;
            symbol_q <= symbol_q + 1'b1;
          end else begin
            find_q <= 1'b0;
          end
        end

        GEN_LOAD: begin
          if (!full_i) begin
            delta_q <= delta;
            sym_cfg_q <= '{layers: cfg_active_i.layers, prbs: cfg_active_i.prbs};
            {start_carry_q, start_q[HALF_W-1:0]} <=
                {1'b0, slot_start_q[HALF_W-1:0]} +
                {1'b0, cfg_active_i.sym_offset_ns[index_q]};
            {next_carry_q, next_slot_start_q[HALF_W-1:0]} <=
                {1'b0, slot_start_q[HALF_W-1:0]} + {1'b0, cfg_active_i.slot_period_ns};
          end
        end

        GEN_START_HIGH: begin
          start_q[TIME_W-1:HALF_W] <= slot_start_q[TIME_W-1:HALF_W] + HALF_W'(start_carry_q);
          next_slot_start_q[TIME_W-1:HALF_W] <= slot_start_q[TIME_W-1:HALF_W] +
                                                HALF_W'(next_carry_q);
        end

        GEN_INSTANT_LOW: begin
          for (int k = 0; k < INSTANTS; k++) begin
            {borrow_q[k], instant_q[k][HALF_W-1:0]} <=
                {1'b0, start_q[HALF_W-1:0]} - {1'b0, delta_q[k][HALF_W-1:0]};
          end
        end

        GEN_INSTANT_HIGH: begin
          for (int k = 0; k < INSTANTS; k++) begin
            instant_q[k][TIME_W:HALF_W] <= {1'b0, start_q[TIME_W-1:HALF_W]} -
                                           (HALF_W + 1)'(delta_q[k][DELTA_W]) -
                                           (HALF_W + 1)'(borrow_q[k]);
          end
        end

        GEN_COMPARE: begin
          high_less_q[CMP_ALIGN] <=
              instant_q[OPEN][TIME_W-1:HALF_W] < align_time_q[TIME_W-1:HALF_W];
          high_equal_q[CMP_ALIGN] <=
              instant_q[OPEN][TIME_W-1:HALF_W] == align_time_q[TIME_W-1:HALF_W];
          low_less_q[CMP_ALIGN] <= instant_q[OPEN][HALF_W-1:0] < align_time_q[HALF_W-1:0];
          high_less_q[CMP_HOLDOFF] <=
              instant_q[OPEN][TIME_W-1:HALF_W] < holdoff_time_q[TIME_W-1:HALF_W];
          high_equal_q[CMP_HOLDOFF] <=
              instant_q[OPEN][TIME_W-1:HALF_W] == holdoff_time_q[TIME_W-1:HALF_W];
          low_less_q[CMP_HOLDOFF] <= instant_q[OPEN][HALF_W-1:0] < holdoff_time_q[HALF_W-1:0];
          for (int k = 0; k < ORDERED; k++) begin
            order_high_less_q[k] <= current[k][TIME_W-1:HALF_W] < prev_q[k][TIME_W-1:HALF_W];
            order_high_equal_q[k] <= current[k][TIME_W-1:HALF_W] == prev_q[k][TIME_W-1:HALF_W];
            order_low_at_or_below_q[k] <= current[k][HALF_W-1:0] <= prev_q[k][HALF_W-1:0];
          end
        end

        GEN_DECIDE: begin
          if (!halt) begin
            if (schedule) begin
              holdoff_q   <= 1'b0;
              have_prev_q <= 1'b1;
              for (int k = 0; k < ORDERED; k++) begin
                prev_q[k] <= current[k][TIME_W-1:0];
              end
            end
            symbol_q <= symbol_q + 1'b1;
            if (index_q == SYM_IDX_W'(LAST_INDEX)) begin
              index_q      <= '0;
              slot_start_q <= next_slot_start_q;
              slot_num_q   <= slot_num_q + 1'b1;
            end else begin
              index_q <= index_q + 1'b1;
            end
          end
        end

        default: ;
      endcase
    end
  end

  // OUTPUTS
  logic take_pending;

  assign take_pending = (state_q == GEN_SLOT) & ~full_i & take_boundary & ~pending_new_period &
                        ~quiet & ~start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q          <= 1'b0;
      wr_symbol_q   <= '0;
      wr_cfg_q      <= '0;
      apply_q       <= 1'b0;
      apply_slot_q  <= '0;
      skip_q        <= 1'b0;
      skip_window_q <= 1'b0;
    end else begin
      wr_q    <= decide & schedule & ~quiet;
      skip_q  <= decide & skip;
      skip_window_q <= decide & skip_window;
      apply_q <= 1'b0;
      if (decide) begin
        wr_symbol_q <= symbol_q;
        wr_cfg_q    <= sym_cfg_q;
      end
      if (take_pending) begin
        apply_q      <= 1'b1;
        apply_slot_q <= slot_num_q;
      end else if (state_q == GEN_BASE_HIGH && realign_q && !quiet && !start_i) begin
        apply_q      <= 1'b1;
        apply_slot_q <= quotient[SLOT_NUM_W-1:0];
      end else if (decide && schedule && report_first_q && !quiet) begin
        apply_q      <= 1'b1;
        apply_slot_q <= slot_num_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_first_q <= 1'b0;
    end else if (start_i) begin
      report_first_q <= report_first_q | start_enable_i;
    end else if (decide && schedule && !quiet) begin
      report_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_only_q <= 1'b0;
    end else if (start_i || state_d == GEN_IDLE) begin
      count_only_q <= 1'b0;
    end else if (stop_i) begin
      count_only_q <= 1'b1;
    end
  end

  assign wr_o          = wr_q;
  assign wr_symbol_o   = wr_symbol_q;
  assign wr_cfg_o      = wr_cfg_q;
  assign wr_open_o     = instant_q[OPEN][TIME_W-1:0];
  assign wr_close_o    = instant_q[CLOSE][TIME_W-1:0];
  assign wr_prefetch_o = instant_q[PREFETCH][TIME_W-1:0];
  assign wr_playout_o  = instant_q[PLAYOUT][TIME_W-1:0];
  assign wr_start_o    = start_q;
  assign apply_o       = apply_q;
  assign apply_slot_o  = apply_slot_q;
  assign skip_o        = skip_q;
  assign skip_window_o = skip_window_q;
  assign counting_o    = counting;

  // Fields of the set that the schedule does not use
  logic unused_cfg;
  assign unused_cfg = ^{cfg_active_i.mtu, cfg_active_i.ethertype, cfg_active_i.dst_mac,
                        cfg_active_i.src_mac, cfg_active_i.ul_tx_open_ns,
                        cfg_active_i.ul_deadline_ns, cfg_active_i.pacer_rate,
                        cfg_active_i.pacer_overhead, quotient[TIME_W-1:SLOT_NUM_W]};

  // ASSERTIONS
  // Checked sets keep every instant of a scheduled symbol after its window open
  `MFH_ASSERT_NEVER(GenScheduleNegative, decide && schedule && open_negative, clk_i, rst_ni)
  `MFH_ASSERT(GenIndexRange, index_q <= SYM_IDX_W'(LAST_INDEX), clk_i, rst_ni)
  `MFH_ASSERT_NEVER(GenWriteQuiet, wr_q && count_only_q, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(GenQuietOutsideWindow, count_only_q && !counting, clk_i, rst_ni)

endmodule
