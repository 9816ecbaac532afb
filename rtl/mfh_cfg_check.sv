// Sequential check of a committed configuration set against the scheduling limits.
module mfh_cfg_check
  import mfh_pkg::*;
#(
    parameter int unsigned MAX_PRB_P = MAX_PRB  // carrier the buffers hold
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  mfh_cfg_t               cfg_i,         // held stable from start until done
    input  mfh_cfg_t               cfg_active_i,
    input  logic                   running_i,
    output logic                   done_o,
    output logic             [3:0] code_o,        // 0 when the set passes
    output mfh_cfg_derived_t       derived_o
);

  `include "mfh_assert.svh"

  // LIMITS
  localparam int unsigned MIN_LEAD_NS = 40;
  localparam int unsigned MAX_LEAD_NS = 1000;
  localparam int unsigned UPLANE_EXTRA = 18;  // our header bytes inside the MTU
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned LATE_MARGIN_BEATS = 16;
  localparam int unsigned CLEAR_CYCLES = LANES * ((RE_PER_PRB * MAX_PRB_P + LANES - 1) / LANES);
  localparam int unsigned CLEAR_MARGIN = CLEAR_CYCLES + 16;
  localparam int unsigned MAX_PACER_RATE = 625;  // 100 Gb/s in 1/16 byte per cycle
  localparam int unsigned CONTEXT_MARGIN_NS = 10;

  // CHECK CODES
  localparam logic [3:0] CODE_PASS = 4'd0;
  localparam logic [3:0] CODE_LAYERS = 4'd1;
  localparam logic [3:0] CODE_PRBS = 4'd2;
  localparam logic [3:0] CODE_MTU = 4'd3;
  localparam logic [3:0] CODE_OFFSETS = 4'd4;
  localparam logic [3:0] CODE_LEAD = 4'd5;
  localparam logic [3:0] CODE_LATE = 4'd6;
  localparam logic [3:0] CODE_EARLY_LATE = 4'd7;
  localparam logic [3:0] CODE_CLEAR = 4'd8;
  localparam logic [3:0] CODE_CONTEXTS = 4'd9;
  localparam logic [3:0] CODE_DRAIN = 4'd10;
  localparam logic [3:0] CODE_PLAYOUT = 4'd11;
  localparam logic [3:0] CODE_PACER = 4'd12;
  localparam logic [3:0] CODE_TX_OPEN = 4'd13;
  localparam logic [3:0] CODE_CHANGEOVER = 4'd14;

  // WIDTHS
  localparam int unsigned SCALE_W = 12;  // times are compared in 1/4,096 ns
  localparam int unsigned SUM_W = DELTA_W + SCALE_W + 1;
  localparam int unsigned TERM_W = 18;
  localparam int unsigned MUL_A_W = DELTA_W;
  localparam int unsigned MUL_B_W = 16;
  localparam int unsigned PROD_W = MUL_A_W + MUL_B_W;
  localparam int unsigned DIV_W = 16;
  localparam int unsigned INDEX_W = 5;

  typedef enum logic [5:0] {
    CHK_IDLE,
    CHK_RANGE,
    CHK_ORDER,
    CHK_LEAD,
    CHK_MPP,
    CHK_BEATS,
    CHK_LATE_TERM,
    CHK_LATE_SUM,
    CHK_LATE,
    CHK_TMIN,
    CHK_DEADLINE,
    CHK_EARLY_BASE,
    CHK_EARLY_TERM,
    CHK_EARLY_SUM,
    CHK_EARLY,
    CHK_CONTEXT_BASE,
    CHK_CONTEXT_SUM,
    CHK_CONTEXTS,
    CHK_PACKETS,
    CHK_MUL_PRBS,
    CHK_MUL_PACKETS,
    CHK_MUL_OVERHEAD,
    CHK_MUL_RATE,
    CHK_DRAIN_SUM,
    CHK_DRAIN_TERM,
    CHK_DRAIN_SCALE,
    CHK_DRAIN,
    CHK_PLAY_TERM,
    CHK_PLAY_SUM,
    CHK_PLAY,
    CHK_OPEN_TERM,
    CHK_OPEN_SUM,
    CHK_OPEN,
    CHK_CROSS_BASE,
    CHK_CROSS_MAX,
    CHK_CROSS_SUM,
    CHK_CROSS,
    CHK_DONE
  } chk_state_e;

  chk_state_e               state_q;

  logic       [INDEX_W-1:0] index_q;
  logic       [        1:0] phase_q;
  logic       [        3:0] code_q;
  logic       [    K_W-1:0] k_q;  // 12 x PRBS
  logic       [  PRB_W-1:0] mpp_q;  // max_pkt_prbs
  logic       [        7:0] beats_q;
  logic       [ TERM_W-1:0] term_q;
  logic       [  SUM_W-1:0] sum_q;
  logic       [DELTA_W-1:0] max_deadline_q;
  logic       [DELTA_W-1:0] min_deadline_q;

  // Shortest distance to the symbol 1, 3 and 4 later
  localparam int unsigned SPANS = 3;
  localparam int unsigned SPAN_1 = 0;
  localparam int unsigned SPAN_3 = 1;
  localparam int unsigned SPAN_4 = 2;
  localparam int unsigned SPAN_STEP[SPANS] = '{1, 3, 4};
  logic [  SPANS-1:0][DELTA_W:0] span_q;  // later start, plus a period when it wrapped
  logic [  SPANS-1:0][DELTA_W:0] diff_q;
  logic [  SPANS-1:0][DELTA_W:0] tmin_q;

  // Rule 9 across the changeover from the active set
  logic [  DELTA_W:0]            active_span_q;
  logic [  DELTA_W:0]            active_diff_q;
  logic [  DELTA_W:0]            cross_span_q;
  logic [  DELTA_W:0]            cross_diff_q;
  logic [  DELTA_W:0]            cross_tmin_q;  // min of active Tmin(4) and the boundary spans
  logic [DELTA_W-1:0]            cross_deadline_q;  // max over both deadline tables
  logic [  SUM_W-1:0]            active_sum_q;
  logic                          cross_fail_q;

  // Drain of a full UL symbol
  logic [  PRB_W-1:0]            per_layer_q;  // packets per layer
  logic [       12:0]            re_prbs_q;  // L x PRBS
  logic [       22:0]            overhead_bytes_q;
  logic [       23:0]            bytes_q;
  logic [ PROD_W-1:0]            drain_q;  // 12,825 x bytes
  logic [ PROD_W-1:0]            budget_q;  // Tmin(1) x PACER_RATE

  // SHARED MULTIPLIER
  // Shift-add, one multiplier bit per cycle: hi accumulates, lo shifts out b
  logic                          mul_start;
  logic [MUL_A_W-1:0]            mul_a;
  logic [MUL_B_W-1:0]            mul_b;
  logic                          mul_busy_q;
  logic                          mul_done_q;
  logic [        4:0]            mul_count_q;
  logic [MUL_A_W-1:0]            mul_a_q;
  logic [  MUL_A_W:0]            mul_high_q;
  logic [MUL_B_W-1:0]            mul_low_q;
  logic [  MUL_A_W:0]            mul_sum;
  logic [ PROD_W-1:0]            product;

  assign mul_sum = mul_low_q[0] ? mul_high_q + {1'b0, mul_a_q} : mul_high_q;
  assign product = {mul_high_q[MUL_A_W-1:0], mul_low_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_busy_q  <= 1'b0;
      mul_done_q  <= 1'b0;
      mul_count_q <= '0;
      mul_a_q     <= '0;
      mul_high_q  <= '0;
      mul_low_q   <= '0;
    end else begin
      mul_done_q <= 1'b0;
      if (mul_start) begin
        mul_busy_q  <= 1'b1;
        mul_count_q <= 5'(MUL_B_W);
        mul_a_q     <= mul_a;
        mul_high_q  <= '0;
        mul_low_q   <= mul_b;
      end else if (mul_busy_q) begin
        {mul_high_q, mul_low_q} <= {1'b0, mul_sum, mul_low_q[MUL_B_W-1:1]};
        mul_count_q             <= mul_count_q - 1'b1;
        if (mul_count_q == 5'd1) begin
          mul_busy_q <= 1'b0;
          mul_done_q <= 1'b1;
        end
      end
    end
  end

  // SHARED DIVIDER
  // Restoring shift-subtract, one quotient bit per cycle
  logic             div_start;
  logic [DIV_W-1:0] div_dividend;
  logic [DIV_W-1:0] div_divisor;
  logic             div_busy_q;
  logic             div_done_q;
  logic [      4:0] div_count_q;
  logic [DIV_W-1:0] div_divisor_q;
  logic [DIV_W-1:0] div_rem_q;
  logic [DIV_W-1:0] div_quot_q;
  logic [  DIV_W:0] div_partial;
  logic [  DIV_W:0] div_diff;

  assign div_partial = {div_rem_q, div_quot_q[DIV_W-1]};
  assign div_diff    = div_partial - {1'b0, div_divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_busy_q    <= 1'b0;
      div_done_q    <= 1'b0;
      div_count_q   <= '0;
      div_divisor_q <= '0;
      div_rem_q     <= '0;
      div_quot_q    <= '0;
    end else begin
      div_done_q <= 1'b0;
      if (div_start) begin
        div_busy_q    <= 1'b1;
        div_count_q   <= 5'(DIV_W);
        div_divisor_q <= div_divisor;
        div_rem_q     <= '0;
        div_quot_q    <= div_dividend;
      end else if (div_busy_q) begin
        div_rem_q   <= div_diff[DIV_W] ? div_partial[DIV_W-1:0] : div_diff[DIV_W-1:0];
        div_quot_q  <= {div_quot_q[DIV_W-2:0], ~div_diff[DIV_W]};
        div_count_q <= div_count_q - 1'b1;
        if (div_count_q == 5'd1) begin
          div_busy_q <= 1'b0;
          div_done_q <= 1'b1;
        end
      end
    end
  end

  // RULE TERMS
  logic [DELTA_W-1:0]              offset_here;
  logic                            offset_bad;
  logic [  SPANS-1:0][DELTA_W-1:0] offset_later;
  logic [  SPANS-1:0]              wrapped;
  logic [  SPANS-1:0][INDEX_W-1:0] later_index;

  assign offset_here = cfg_i.sym_offset_ns[index_q[SYM_IDX_W-1:0]];
  assign offset_bad  = (index_q == INDEX_W'(SYMBOLS_PER_SLOT - 1)) ?
                       offset_here >= cfg_i.slot_period_ns :
                       offset_here >= cfg_i.sym_offset_ns[index_q[SYM_IDX_W-1:0]+1'b1];

  always_comb begin
    for (int s = 0; s < SPANS; s++) begin
      logic [INDEX_W-1:0] later;
      later = index_q + INDEX_W'(SPAN_STEP[s]);
      wrapped[s] = later >= INDEX_W'(SYMBOLS_PER_SLOT);
      if (wrapped[s]) begin
        later = later - INDEX_W'(SYMBOLS_PER_SLOT);
      end
      offset_later[s] = cfg_i.sym_offset_ns[later[SYM_IDX_W-1:0]];
      later_index[s]  = later;
    end
  end

  // The four symbols after active offset i are active ones up to index 13 and then the new
  // set's from its slot start, which is never before the end of the active set's slot
  logic [DELTA_W-1:0] active_here;
  logic [DELTA_W-1:0] active_later;

  assign active_here  = cfg_active_i.sym_offset_ns[index_q[SYM_IDX_W-1:0]];
  assign active_later = cfg_active_i.sym_offset_ns[later_index[SPAN_4][SYM_IDX_W-1:0]];

  // A cycle counts as 3.125 x 513 / 512 ns, 12,825 units of 1/4,096 ns, so that a set
  // still holds while PTP time runs up to 1,953 ppm faster than clk_i
  logic [SUM_W-1:0] late_scaled;
  logic [SUM_W-1:0] lead_scaled;
  logic [SUM_W-1:0] early_scaled;
  logic [SUM_W-1:0] open_scaled;

  assign late_scaled  = {1'b0, cfg_i.rx_late_ns, SCALE_W'(0)};
  assign lead_scaled  = {1'b0, cfg_i.prefetch_lead_ns, SCALE_W'(0)};
  assign early_scaled = {1'b0, cfg_i.rx_early_ns, SCALE_W'(0)};
  assign open_scaled  = {1'b0, cfg_i.ul_tx_open_ns, SCALE_W'(0)};

  // Bytes of the largest U-plane frame, rounded up to whole beats
  logic [15:0] frame_round_up;

  assign frame_round_up = (16'(mpp_q) << 5) + (16'(mpp_q) << 4) + 16'(HDR_BYTES + BEAT_BYTES - 1);

  // Cycles to time in two steps: times 25, then times 513
  function automatic logic [TERM_W-1:0] times_25(input logic [TERM_W-1:0] value);
    return (value << 4) + (value << 3) + value;
  endfunction

  function automatic logic [SUM_W-1:0] times_513(input logic [TERM_W-1:0] value);
    return (SUM_W'(value) << 9) + SUM_W'(value);
  endfunction

  // SEQUENCER
  logic fail;
  logic [3:0] fail_code;

  always_comb begin
    mul_start    = 1'b0;
    mul_a        = '0;
    mul_b        = '0;
    div_start    = 1'b0;
    div_dividend = '0;
    div_divisor  = '0;
    fail         = 1'b0;
    fail_code    = CODE_PASS;
    unique case (state_q)
      CHK_RANGE: begin
        if (cfg_i.layers < LAYER_CNT_W'(1) || cfg_i.layers > LAYER_CNT_W'(LAYERS)) begin
          fail      = 1'b1;
          fail_code = CODE_LAYERS;
        end else if (cfg_i.prbs < PRB_W'(1) || cfg_i.prbs > PRB_W'(MAX_PRB_P)) begin
          fail      = 1'b1;
          fail_code = CODE_PRBS;
        end else if (cfg_i.mtu < MTU_W'(MIN_MTU) || cfg_i.mtu > MTU_W'(MAX_MTU)) begin
          fail      = 1'b1;
          fail_code = CODE_MTU;
        end else if (cfg_i.pacer_rate < 16'd1 || cfg_i.pacer_rate > 16'(MAX_PACER_RATE)) begin
          fail      = 1'b1;
          fail_code = CODE_PACER;
        end
      end
      CHK_ORDER: begin
        fail      = offset_bad;
        fail_code = CODE_OFFSETS;
      end
      CHK_LEAD: begin
        fail      = cfg_i.prefetch_lead_ns < DELTA_W'(MIN_LEAD_NS) ||
                    cfg_i.prefetch_lead_ns > DELTA_W'(MAX_LEAD_NS);
        fail_code = CODE_LEAD;
        div_start = ~fail;
        div_dividend = DIV_W'(cfg_i.mtu) - DIV_W'(UPLANE_EXTRA);
        div_divisor = DIV_W'(PRB_BYTES);
      end
      CHK_LATE: begin
        if (late_scaled < sum_q) begin
          fail      = 1'b1;
          fail_code = CODE_LATE;
        end else if (cfg_i.rx_early_ns <= cfg_i.rx_late_ns) begin
          fail      = 1'b1;
          fail_code = CODE_EARLY_LATE;
        end
      end
      CHK_EARLY: begin
        fail      = sum_q > {tmin_q[SPAN_3], SCALE_W'(0)};
        fail_code = CODE_CLEAR;
      end
      CHK_CONTEXTS: begin
        fail         = sum_q >= SUM_W'(tmin_q[SPAN_4]);
        fail_code    = CODE_CONTEXTS;
        div_start    = ~fail;
        div_dividend = DIV_W'(cfg_i.prbs) + DIV_W'(mpp_q) - 1'b1;
        div_divisor  = DIV_W'(mpp_q);
      end
      CHK_PACKETS: begin
        mul_start = div_done_q;
        mul_a     = MUL_A_W'(cfg_i.prbs);
        mul_b     = MUL_B_W'(cfg_i.layers);
      end
      CHK_MUL_PRBS: begin
        mul_start = mul_done_q;
        mul_a     = MUL_A_W'(per_layer_q);
        mul_b     = MUL_B_W'(cfg_i.layers);
      end
      CHK_MUL_PACKETS: begin
        mul_start = mul_done_q;
        mul_a     = MUL_A_W'(product);
        mul_b     = MUL_B_W'(HDR_BYTES) + MUL_B_W'(cfg_i.pacer_overhead);
      end
      CHK_MUL_OVERHEAD: begin
        mul_start = mul_done_q;
        mul_a     = tmin_q[SPAN_1][DELTA_W-1:0];
        mul_b     = cfg_i.pacer_rate;
      end
      // 16 x bytes x 12,825 / 4,096 against Tmin(1) x PACER_RATE
      CHK_DRAIN: begin
        fail      = {8'b0, drain_q} > {budget_q, 8'b0};
        fail_code = CODE_DRAIN;
      end
      CHK_PLAY: begin
        fail      = sum_q > {tmin_q[SPAN_1], SCALE_W'(0)};
        fail_code = CODE_PLAYOUT;
      end
      // The deadline is whole ns, so the time exceeds it exactly when its ceil does
      CHK_OPEN: begin
        fail      = sum_q > {1'b0, min_deadline_q, SCALE_W'(0)};
        fail_code = CODE_TX_OPEN;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= CHK_IDLE;
      index_q          <= '0;
      phase_q          <= '0;
      code_q           <= CODE_PASS;
      k_q              <= '0;
      mpp_q            <= '0;
      beats_q          <= '0;
      term_q           <= '0;
      sum_q            <= '0;
      max_deadline_q   <= '0;
      min_deadline_q   <= '0;
      span_q           <= '0;
      diff_q           <= '0;
      tmin_q           <= '0;
      per_layer_q      <= '0;
      re_prbs_q        <= '0;
      overhead_bytes_q <= '0;
      bytes_q          <= '0;
      drain_q          <= '0;
      budget_q         <= '0;
      active_span_q    <= '0;
      active_diff_q    <= '0;
      cross_span_q     <= '0;
      cross_diff_q     <= '0;
      cross_tmin_q     <= '0;
      cross_deadline_q <= '0;
      active_sum_q     <= '0;
      cross_fail_q     <= 1'b0;
    end else if (start_i) begin
      state_q      <= CHK_RANGE;
      code_q       <= CODE_PASS;
      cross_fail_q <= 1'b0;
    end else if (fail) begin
      state_q <= CHK_DONE;
      code_q  <= fail_code;
    end else begin
      unique case (state_q)
        CHK_IDLE: ;

        // Rules 1 to 5 and 12
        CHK_RANGE: begin
          k_q     <= K_W'({cfg_i.prbs, 3'b000}) + K_W'({cfg_i.prbs, 2'b00});
          index_q <= '0;
          state_q <= CHK_ORDER;
        end
        CHK_ORDER: begin
          index_q <= index_q + 1'b1;
          if (index_q == INDEX_W'(SYMBOLS_PER_SLOT - 1)) begin
            state_q <= CHK_LEAD;
          end
        end
        CHK_LEAD: state_q <= CHK_MPP;
        CHK_MPP: begin
          if (div_done_q) begin
            mpp_q   <= div_quot_q[PRB_W-1:0];
            state_q <= CHK_BEATS;
          end
        end

        // Rules 6 and 7
        CHK_BEATS: begin
          beats_q <= 8'(frame_round_up >> 6);
          state_q <= CHK_LATE_TERM;
        end
        CHK_LATE_TERM: begin
          term_q  <= times_25(TERM_W'(beats_q) + TERM_W'(LATE_MARGIN_BEATS));
          state_q <= CHK_LATE_SUM;
        end
        CHK_LATE_SUM: begin
          sum_q   <= lead_scaled + times_513(term_q);
          state_q <= CHK_LATE;
        end
        CHK_LATE: begin
          index_q      <= '0;
          phase_q      <= '0;
          tmin_q       <= '1;
          cross_tmin_q <= '1;
          state_q      <= CHK_TMIN;
        end

        // Shortest spans, three steps per start
        CHK_TMIN: begin
          phase_q <= phase_q + 1'b1;
          for (int s = 0; s < SPANS; s++) begin
            if (phase_q == 2'd0) begin
              span_q[s] <= {1'b0, offset_later[s]} +
                           (wrapped[s] ? {1'b0, cfg_i.slot_period_ns} : '0);
            end
            if (phase_q == 2'd1) begin
              diff_q[s] <= span_q[s] - {1'b0, offset_here};
            end
            if (phase_q == 2'd2 && diff_q[s] < tmin_q[s]) begin
              tmin_q[s] <= diff_q[s];
            end
          end
          unique case (phase_q)
            2'd0: begin
              active_span_q <= {1'b0, active_later} +
                               (wrapped[SPAN_4] ? {1'b0, cfg_active_i.slot_period_ns} : '0);
              cross_span_q <= {1'b0, offset_later[SPAN_4]} + {1'b0, cfg_active_i.slot_period_ns};
            end
            2'd1: begin
              active_diff_q <= active_span_q - {1'b0, active_here};
              cross_diff_q  <= cross_span_q - {1'b0, active_here};
            end
            2'd2: begin
              if (active_diff_q < cross_tmin_q) begin
                cross_tmin_q <= active_diff_q;
              end
              if (wrapped[SPAN_4] && cross_diff_q < active_diff_q && cross_diff_q < cross_tmin_q) begin
                cross_tmin_q <= cross_diff_q;
              end
            end
            default: ;
          endcase
          if (phase_q == 2'd2) begin
            phase_q <= '0;
            index_q <= index_q + 1'b1;
            if (index_q == INDEX_W'(SYMBOLS_PER_SLOT - 1)) begin
              index_q          <= '0;
              max_deadline_q   <= '0;
              min_deadline_q   <= '1;
              cross_deadline_q <= '0;
              state_q          <= CHK_DEADLINE;
            end
          end
        end
        CHK_DEADLINE: begin
          if (cfg_i.ul_deadline_ns[index_q[LAYER_W-1:0]] > max_deadline_q) begin
            max_deadline_q <= cfg_i.ul_deadline_ns[index_q[LAYER_W-1:0]];
          end
          if (cfg_i.ul_deadline_ns[index_q[LAYER_W-1:0]] < min_deadline_q) begin
            min_deadline_q <= cfg_i.ul_deadline_ns[index_q[LAYER_W-1:0]];
          end
          if (cfg_i.ul_deadline_ns[index_q[LAYER_W-1:0]] > cross_deadline_q) begin
            cross_deadline_q <= cfg_i.ul_deadline_ns[index_q[LAYER_W-1:0]];
          end
          if (cfg_active_i.ul_deadline_ns[index_q[LAYER_W-1:0]] > cross_deadline_q &&
              cfg_active_i.ul_deadline_ns[index_q[LAYER_W-1:0]] >
              cfg_i.ul_deadline_ns[index_q[LAYER_W-1:0]]) begin
            cross_deadline_q <= cfg_active_i.ul_deadline_ns[index_q[LAYER_W-1:0]];
          end
          index_q <= index_q + 1'b1;
          if (index_q == INDEX_W'(LAYERS - 1)) begin
            state_q <= CHK_EARLY_BASE;
          end
        end

        // Rule 8
        CHK_EARLY_BASE: begin
          term_q  <= TERM_W'(k_q) + TERM_W'(CLEAR_MARGIN);
          state_q <= CHK_EARLY_TERM;
        end
        CHK_EARLY_TERM: begin
          term_q  <= times_25(term_q);
          state_q <= CHK_EARLY_SUM;
        end
        CHK_EARLY_SUM: begin
          sum_q   <= early_scaled + times_513(term_q);
          state_q <= CHK_EARLY;
        end

        // Rule 9
        CHK_EARLY: begin
          sum_q   <= SUM_W'(cfg_i.rx_early_ns) + SUM_W'(cfg_i.playout_advance_ns);
          state_q <= CHK_CONTEXT_BASE;
        end
        CHK_CONTEXT_BASE: begin
          sum_q   <= sum_q + SUM_W'(max_deadline_q);
          state_q <= CHK_CONTEXT_SUM;
        end
        CHK_CONTEXT_SUM: begin
          sum_q   <= sum_q + SUM_W'(CONTEXT_MARGIN_NS);
          state_q <= CHK_CONTEXTS;
        end
        CHK_CONTEXTS: state_q <= CHK_PACKETS;

        // Rule 10
        CHK_PACKETS: begin
          if (div_done_q) begin
            per_layer_q <= div_quot_q[PRB_W-1:0];
            state_q     <= CHK_MUL_PRBS;
          end
        end
        CHK_MUL_PRBS: begin
          if (mul_done_q) begin
            re_prbs_q <= product[12:0];
            state_q   <= CHK_MUL_PACKETS;
          end
        end
        CHK_MUL_PACKETS: begin
          if (mul_done_q) begin
            state_q <= CHK_MUL_OVERHEAD;
          end
        end
        CHK_MUL_OVERHEAD: begin
          if (mul_done_q) begin
            overhead_bytes_q <= product[22:0];
            state_q          <= CHK_MUL_RATE;
          end
        end
        CHK_MUL_RATE: begin
          if (mul_done_q) begin
            budget_q <= product;
            state_q  <= CHK_DRAIN_SUM;
          end
        end
        CHK_DRAIN_SUM: begin
          bytes_q <= {6'b0, re_prbs_q, 5'b0} + {7'b0, re_prbs_q, 4'b0} + {1'b0, overhead_bytes_q};
          state_q <= CHK_DRAIN_TERM;
        end
        CHK_DRAIN_TERM: begin
          drain_q <= PROD_W'({bytes_q, 4'b0}) + PROD_W'({bytes_q, 3'b0}) + PROD_W'(bytes_q);
          state_q <= CHK_DRAIN_SCALE;
        end
        CHK_DRAIN_SCALE: begin
          drain_q <= (drain_q << 9) + drain_q;
          state_q <= CHK_DRAIN;
        end

        // Rule 11
        CHK_DRAIN: begin
          term_q  <= times_25(TERM_W'(k_q));
          state_q <= CHK_PLAY_TERM;
        end
        CHK_PLAY_TERM: begin
          sum_q   <= lead_scaled + times_513(term_q);
          state_q <= CHK_PLAY_SUM;
        end
        CHK_PLAY_SUM: state_q <= CHK_PLAY;
        CHK_PLAY: state_q <= CHK_OPEN_TERM;

        // Rule 13
        CHK_OPEN_TERM: begin
          term_q  <= times_25(TERM_W'(beats_q) + TERM_W'(UL_START_LAT - 1));
          state_q <= CHK_OPEN_SUM;
        end
        CHK_OPEN_SUM: begin
          sum_q   <= open_scaled + times_513(term_q);
          state_q <= CHK_OPEN;
        end
        CHK_OPEN: state_q <= CHK_CROSS_BASE;

        // Rule 14
        CHK_CROSS_BASE: begin
          sum_q <= SUM_W'(cfg_i.rx_early_ns) + SUM_W'(cfg_i.playout_advance_ns);
          active_sum_q <= SUM_W'(cfg_active_i.rx_early_ns) + SUM_W'(cfg_active_i.playout_advance_ns);
          state_q <= CHK_CROSS_MAX;
        end
        CHK_CROSS_MAX: begin
          if (active_sum_q > sum_q) begin
            sum_q <= active_sum_q;
          end
          state_q <= CHK_CROSS_SUM;
        end
        CHK_CROSS_SUM: begin
          sum_q   <= sum_q + SUM_W'(cross_deadline_q) + SUM_W'(CONTEXT_MARGIN_NS);
          state_q <= CHK_CROSS;
        end
        CHK_CROSS: begin
          cross_fail_q <= (sum_q >= SUM_W'(tmin_q[SPAN_4])) || (sum_q >= SUM_W'(cross_tmin_q));
          state_q      <= CHK_DONE;
        end

        CHK_DONE: state_q <= CHK_IDLE;
        default:  state_q <= CHK_IDLE;
      endcase
    end
  end

  assign done_o = state_q == CHK_DONE;
  // The changeover rule counts only when the set will wait for a slot boundary,
  // so it is applied with the running state of the cycle that decides that
  assign code_o = ((code_q == CODE_PASS) && cross_fail_q && running_i) ? CODE_CHANGEOVER : code_q;
  assign derived_o.max_pkt_prbs = mpp_q;

  // Fields that no rule reads
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.ethertype, cfg_i.dst_mac, cfg_i.src_mac};

  logic unused_active;
  assign unused_active = ^{cfg_active_i.layers, cfg_active_i.prbs, cfg_active_i.rx_late_ns,
                           cfg_active_i.prefetch_lead_ns, cfg_active_i.mtu,
                           cfg_active_i.ethertype, cfg_active_i.dst_mac, cfg_active_i.src_mac,
                           cfg_active_i.ul_tx_open_ns, cfg_active_i.pacer_rate,
                           cfg_active_i.pacer_overhead};

  // The shared units run only while the sequencer waits on them
  `MFH_ASSERT(
      CheckMulOwner,
      !mul_busy_q || state_q inside {CHK_MUL_PRBS, CHK_MUL_PACKETS, CHK_MUL_OVERHEAD, CHK_MUL_RATE},
      clk_i, rst_ni)
  `MFH_ASSERT(CheckDivOwner, !div_busy_q || state_q inside {CHK_MPP, CHK_PACKETS}, clk_i, rst_ni)
  `MFH_ASSERT(CheckMulIdleCount, mul_busy_q || mul_count_q == '0, clk_i, rst_ni)
  `MFH_ASSERT(CheckDivIdleCount, div_busy_q || div_count_q == '0, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(CheckRestart, start_i && state_q != CHK_IDLE, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(CheckMulOverlap, mul_start && mul_busy_q, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(CheckDivOverlap, div_start && div_busy_q, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(CheckDivZero, div_start && div_divisor == '0, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(CheckRateZero, state_q == CHK_MUL_OVERHEAD && cfg_i.pacer_rate == '0, clk_i,
                    rst_ni)

  // PARAMETER CHECKS
  if (MAX_PRB_P < 1 || MAX_PRB_P > MAX_PRB) begin : g_bad_max_prb
    $error("mfh_cfg_check: MAX_PRB_P must be 1 to MAX_PRB");
  end
  if (CLEAR_MARGIN + RE_PER_PRB * MAX_PRB_P > (1 << TERM_W) / 25) begin : g_bad_term_w
    $error("mfh_cfg_check: TERM_W too narrow for the clear rule");
  end

endmodule
