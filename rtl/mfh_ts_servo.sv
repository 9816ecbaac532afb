// PI servo of the time-sync core, from path delay and offset samples to the PHC rate and steps.
module mfh_ts_servo
  import mfh_ts_pkg::*;
  import mfh_ts_servo_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  mfh_ts_cfg_t                      cfg_i,
    input  logic                             sample_valid_i,
    input  mfh_ts_sample_t                   sample_i,
    input  logic                             sync_timeout_i,
    input  logic           [    EPOCH_W-1:0] epoch_i,
    input  logic                             rate_write_i,
    input  logic           [     RATE_W-1:0] rate_wdata_i,
    output logic signed    [     RATE_W-1:0] rate_o,
    output mfh_ts_state_e                    state_o,
    output logic                             servo_step_valid_o,
    output mfh_ts_step_t                     servo_step_o,
    output logic           [    EPOCH_W-1:0] servo_step_epoch_o,
    output logic                             servo_step_needs_en_o,
    output mfh_ts_last_t                     last_o,
    output logic                             new_sample_o,
    output logic                             pd_valid_o,
    output logic           [TS_COUNTERS-1:0] cnt_ev_o
);

  `include "mfh_assert.svh"

  localparam int unsigned QUEUE_COUNT_W = $clog2(SAMPLE_QUEUE + 1);
  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam logic signed [ACC_W-1:0] DIFF_MAX = ACC_W'({1'b0, {(DIFF_W - 1) {1'b1}}});
  localparam logic signed [ACC_W-1:0] DIFF_MIN = -DIFF_MAX - ACC_W'(1);
  localparam logic signed [NSUM_W:0] GIGA = (NSUM_W + 1)'(1_000_000_000);
  localparam logic signed [NSUM_W-1:0] NS_ONE = NSUM_W'(1_000_000_000);
  localparam logic signed [NSUM_W-1:0] NS_TWO = NSUM_W'(2_000_000_000);
  localparam logic signed [PI_W-1:0] RATE_MAX = PI_W'(RATE_LIMIT_MAX);

  // RATE LIMIT
  logic        [RATE_W-1:0] limit;
  logic signed [  PI_W-1:0] limit_pos;
  logic signed [  PI_W-1:0] limit_neg;

  assign limit     = (cfg_i.rate_limit > RATE_LIMIT_MAX) ? RATE_LIMIT_MAX : cfg_i.rate_limit;
  assign limit_pos = PI_W'(limit);
  assign limit_neg = -limit_pos;

  // SAMPLE QUEUE
  mfh_ts_sample_t      [ SAMPLE_QUEUE-1:0] queue_q;
  logic                [QUEUE_COUNT_W-1:0] queue_count_q;
  logic                                    queue_head_q;
  logic                                    queue_tail;
  logic                                    queue_push;
  logic                                    queue_pop;
  logic                                    overrun;
  mfh_ts_servo_phase_e                     phase_q;
  mfh_ts_servo_phase_e                     phase_d;

  // A sample formed while two wait is dropped, even when one of them starts
  // in the same cycle.
  assign overrun    = sample_valid_i && (queue_count_q == QUEUE_COUNT_W'(SAMPLE_QUEUE));
  assign queue_push = sample_valid_i && !overrun;
  assign queue_pop  = (phase_q == PH_IDLE) && (queue_count_q != '0);
  assign queue_tail = queue_head_q ^ queue_count_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q       <= '0;
      queue_count_q <= '0;
      queue_head_q  <= 1'b0;
    end else begin
      if (queue_push) queue_q[queue_tail] <= sample_i;
      if (queue_pop) queue_head_q <= !queue_head_q;
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);
    end
  end

  // SERVO STATE
  mfh_ts_state_e               state_q;
  logic           [ RUN_W-1:0] lock_run_q;
  logic signed    [RATE_W-1:0] integral_q;
  logic signed    [RATE_W-1:0] rate_q;
  logic signed    [DIFF_W-1:0] pd_q;
  logic                        pd_valid_q;
  logic           [ RUN_W-1:0] pd_run_q;  // outliers in a row
  logic                        enable_seen_q;  // SERVO_EN set since the last enable rule

  // WORKING REGISTERS
  mfh_ts_sample_t              sample_q;
  logic                        enable_q;  // SERVO_EN at the start of the sample
  logic                        stale;
  logic signed    [ ACC_W-1:0] acc_q;
  logic signed    [DIFF_W-1:0] offset_q;
  logic signed    [  DIFF_W:0] offset_neg_q;
  logic           [  DIFF_W:0] magnitude_q;
  logic                        offset_valid_q;
  logic                        unpaired_q;
  logic                        over_step_q;
  logic                        under_lock_q;
  logic                        over_unlock_q;
  logic signed    [NSUM_W-1:0] step_ns_q;  // whole nanoseconds of the step
  logic signed    [  NSUM_W:0] step_base_q;  // step seconds times 10^9
  logic signed    [       2:0] step_sec_q;
  mfh_ts_step_t                step_q;
  logic                        far_step_q;
  logic                        act_q;  // an offset acts on the servo
  logic           [ LAT_W-1:0] gain_magnitude_q;
  logic                        gain_negative_q;
  logic signed    [ MUL_W-1:0] prop_q;
  logic signed    [ MUL_W-1:0] int_step_q;
  logic                        prop_seen_q;
  logic signed    [  PI_W-1:0] integral_raw_q;
  logic signed    [RATE_W-1:0] integral_new_q;
  logic                        integral_hit_q;
  logic signed    [  PI_W-1:0] rate_raw_q;
  logic signed    [RATE_W-1:0] rate_new_q;
  logic                        rate_hit_q;
  logic signed    [DIFF_W-1:0] raw_q;
  logic signed    [  DIFF_W:0] error_q;
  logic signed    [  DIFF_W:0] scaled_q;
  logic signed    [DIFF_W-1:0] pd_next_q;
  logic                        outlier_q;

  assign stale = (sample_q.epoch != epoch_i);

  // SHARED MULTIPLIER
  logic                      mul_start;
  logic                      mul_valid;
  logic signed [  MUL_W-1:0] mul_product;
  logic        [ GAIN_W-1:0] mul_gain;
  logic        [SHIFT_W-1:0] mul_shift;

  assign mul_start = (phase_q == PH_MUL_KP) || (phase_q == PH_MUL_KI);
  assign mul_gain  = (phase_q == PH_MUL_KP) ? cfg_i.kp : cfg_i.ki;
  assign mul_shift = (phase_q == PH_MUL_KP) ? cfg_i.kp_shift : cfg_i.ki_shift;

  mfh_ts_servo_mul #(
      .OUT_W(MUL_W)
  ) u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (mul_start),
      .gain_i     (mul_gain),
      .magnitude_i(gain_magnitude_q),
      .negative_i (gain_negative_q),
      .shift_i    (mul_shift),
      .valid_o    (mul_valid),
      .product_o  (mul_product)
  );

  // DECISIONS
  logic signed [NSUM_W-1:0] ns_total;
  logic                     offset_step;
  logic                     do_step;
  logic                     do_pi;
  logic                     over_flag;
  logic        [ LAT_W-1:0] magnitude_low;

  assign ns_total = NSUM_W'(offset_neg_q >>> SFRAC_W);
  assign over_flag = (magnitude_q[DIFF_W:LAT_W] != '0);
  assign magnitude_low = magnitude_q[LAT_W-1:0];
  // The step decision reads the state in the sample's last cycle, like the
  // lock rule, so the PI runs for every acting offset and may go unused.
  assign offset_step = act_q && ((state_q == SERVO_FREE_RUN) || (over_step_q && cfg_i.step_en));
  assign do_step = far_step_q || offset_step;
  assign do_pi = act_q && !offset_step;

  // STEP REQUEST
  // The PHC drops a request of an older epoch, and one that needs STEP_EN
  // while it is clear, in the same cycle as the commit below does. The epoch
  // and the configuration therefore reach the PHC only through registers.
  logic step_first;  // far start or the first offset, steps whatever STEP_EN says
  logic step_request;

  assign step_first   = far_step_q || (act_q && (state_q == SERVO_FREE_RUN));
  assign step_request = (phase_q == PH_COMMIT) && (step_first || (act_q && over_step_q));

  // PHASES
  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      PH_IDLE: if (queue_pop) phase_d = PH_CHECK;
      PH_CHECK: begin
        if (stale) phase_d = PH_IDLE;
        else if (sample_q.far) phase_d = PH_COMMIT;
        else if (sample_q.kind == SAMPLE_MS) phase_d = pd_valid_q ? PH_OFFSET_DIFF : PH_COMMIT;
        else phase_d = sample_q.pair_valid ? PH_PD_SUM : PH_COMMIT;
      end
      PH_OFFSET_DIFF: phase_d = PH_OFFSET_ASYM;
      PH_OFFSET_ASYM: phase_d = PH_OFFSET_SAT;
      PH_OFFSET_SAT: phase_d = PH_OFFSET_MAG;
      PH_OFFSET_MAG: phase_d = PH_OFFSET_COMPARE;
      PH_OFFSET_COMPARE: phase_d = PH_STEP_FORM;
      PH_STEP_FORM: phase_d = enable_q ? PH_MUL_KP : PH_COMMIT;
      PH_MUL_KP: phase_d = PH_MUL_KI;
      PH_MUL_KI: phase_d = PH_MUL_WAIT;
      PH_MUL_WAIT: if (mul_valid && prop_seen_q) phase_d = PH_INTEGRAL;
      PH_INTEGRAL: phase_d = PH_INTEGRAL_CLAMP;
      PH_INTEGRAL_CLAMP: phase_d = PH_RATE;
      PH_RATE: phase_d = PH_RATE_CLAMP;
      PH_RATE_CLAMP: phase_d = PH_COMMIT;
      PH_PD_SUM: phase_d = PH_PD_ERROR;
      PH_PD_ERROR: phase_d = PH_PD_SCALE;
      PH_PD_SCALE: phase_d = PH_PD_UPDATE;
      PH_PD_UPDATE: phase_d = PH_COMMIT;
      PH_COMMIT: phase_d = PH_IDLE;
      default: phase_d = PH_IDLE;
    endcase
  end

  // Clamp to the rate limit
  function automatic logic signed [RATE_W-1:0] clamp_rate(input logic signed [PI_W-1:0] value,
                                                          input logic signed [PI_W-1:0] high,
                                                          input logic signed [PI_W-1:0] low);
    if (value > high) return RATE_W'(high);
    if (value < low) return RATE_W'(low);
    return RATE_W'(value);
  endfunction

  // WORKING REGISTER UPDATES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q          <= PH_IDLE;
      sample_q         <= '0;
      enable_q         <= 1'b0;
      acc_q            <= '0;
      offset_q         <= '0;
      offset_neg_q     <= '0;
      magnitude_q      <= '0;
      offset_valid_q   <= 1'b0;
      unpaired_q       <= 1'b0;
      over_step_q      <= 1'b0;
      under_lock_q     <= 1'b0;
      over_unlock_q    <= 1'b0;
      step_ns_q        <= '0;
      step_base_q      <= '0;
      step_sec_q       <= '0;
      step_q           <= '0;
      far_step_q       <= 1'b0;
      act_q            <= 1'b0;
      gain_magnitude_q <= '0;
      gain_negative_q  <= 1'b0;
      prop_q           <= '0;
      int_step_q       <= '0;
      prop_seen_q      <= 1'b0;
      integral_raw_q   <= '0;
      integral_new_q   <= '0;
      integral_hit_q   <= 1'b0;
      rate_raw_q       <= '0;
      rate_new_q       <= '0;
      rate_hit_q       <= 1'b0;
      raw_q            <= '0;
      error_q          <= '0;
      scaled_q         <= '0;
      pd_next_q        <= '0;
      outlier_q        <= 1'b0;
    end else begin
      phase_q <= phase_d;
      unique case (phase_q)
        PH_IDLE: begin
          if (queue_pop) begin
            sample_q       <= queue_q[queue_head_q];
            enable_q       <= cfg_i.servo_en;
            offset_valid_q <= 1'b0;
            unpaired_q     <= 1'b0;
            over_step_q    <= 1'b0;
            far_step_q     <= 1'b0;
            act_q          <= 1'b0;
            prop_seen_q    <= 1'b0;
            outlier_q      <= 1'b0;
          end
        end

        // Far start: -(ds x 10^9 + dns) in floor form
        PH_CHECK: begin
          if (!stale && sample_q.far && (sample_q.kind == SAMPLE_MS)) begin
            far_step_q  <= enable_q;
            step_q.set  <= 1'b0;
            step_q.frac <= '0;
            if ($signed(sample_q.far_ns) > 0) begin
              step_q.sec <= ~sample_q.far_sec;
              step_q.ns  <= NS_PER_SEC - NS_W'(sample_q.far_ns);
            end else begin
              step_q.sec <= -sample_q.far_sec;
              step_q.ns  <= NS_W'(-$signed(sample_q.far_ns));
            end
          end
          offset_valid_q <= (sample_q.kind == SAMPLE_MS) && !sample_q.far && pd_valid_q;
          unpaired_q     <= (sample_q.kind == SAMPLE_SM) && !sample_q.far && !sample_q.pair_valid;
        end

        // OFFSET
        PH_OFFSET_DIFF: acc_q <= ACC_W'($signed(sample_q.value)) - ACC_W'(pd_q);
        PH_OFFSET_ASYM: acc_q <= acc_q - ACC_W'($signed(cfg_i.asymmetry));
        PH_OFFSET_SAT: begin
          if (acc_q > DIFF_MAX) offset_q <= DIFF_W'(DIFF_MAX);
          else if (acc_q < DIFF_MIN) offset_q <= DIFF_W'(DIFF_MIN);
          else offset_q <= DIFF_W'(acc_q);
        end
        PH_OFFSET_MAG: begin
          offset_neg_q <= -(DIFF_W + 1)'(offset_q);
          magnitude_q  <= (offset_q < 0) ? -(DIFF_W + 1)'(offset_q) : (DIFF_W + 1)'(offset_q);
        end

        // Thresholds, and the seconds of -offset by compares against whole seconds
        PH_OFFSET_COMPARE: begin
          over_step_q   <= over_flag || (magnitude_low > cfg_i.step_thresh);
          under_lock_q  <= !over_flag && (magnitude_low < cfg_i.lock_thresh);
          over_unlock_q <= over_flag || (magnitude_low > cfg_i.unlock_thresh);
          step_ns_q     <= ns_total;
          if (ns_total >= NS_TWO) begin
            step_sec_q  <= 3'sd2;
            step_base_q <= 2 * GIGA;
          end else if (ns_total >= NS_ONE) begin
            step_sec_q  <= 3'sd1;
            step_base_q <= GIGA;
          end else if (ns_total >= 0) begin
            step_sec_q  <= 3'sd0;
            step_base_q <= '0;
          end else if (ns_total >= -NS_ONE) begin
            step_sec_q  <= -3'sd1;
            step_base_q <= -GIGA;
          end else if (ns_total >= -NS_TWO) begin
            step_sec_q  <= -3'sd2;
            step_base_q <= -2 * GIGA;
          end else begin
            step_sec_q  <= -3'sd3;
            step_base_q <= -3 * GIGA;
          end
        end

        // The fraction of the step is (-offset mod 2^16) x 2^16
        PH_STEP_FORM: begin
          step_q.set       <= 1'b0;
          step_q.sec       <= SEC_W'(step_sec_q);
          step_q.ns        <= NS_W'((NSUM_W + 1)'(step_ns_q) - step_base_q);
          step_q.frac      <= {offset_neg_q[SFRAC_W-1:0], SFRAC_W'(0)};
          act_q            <= enable_q;
          gain_magnitude_q <= over_step_q ? cfg_i.step_thresh : magnitude_low;
          gain_negative_q  <= (offset_q < 0);
        end

        // PI
        PH_MUL_WAIT: begin
          if (mul_valid) begin
            if (!prop_seen_q) prop_q <= mul_product;
            else int_step_q <= mul_product;
            prop_seen_q <= 1'b1;
          end
        end
        PH_INTEGRAL: integral_raw_q <= PI_W'(integral_q) - PI_W'(int_step_q);
        PH_INTEGRAL_CLAMP: begin
          integral_new_q <= clamp_rate(integral_raw_q, limit_pos, limit_neg);
          integral_hit_q <= (integral_raw_q > limit_pos) || (integral_raw_q < limit_neg);
        end
        PH_RATE: rate_raw_q <= PI_W'(integral_new_q) - PI_W'(prop_q);
        PH_RATE_CLAMP: begin
          rate_new_q <= clamp_rate(rate_raw_q, limit_pos, limit_neg);
          rate_hit_q <= (rate_raw_q > limit_pos) || (rate_raw_q < limit_neg);
        end

        // PATH DELAY
        PH_PD_SUM: acc_q <= ACC_W'($signed(sample_q.pair)) + ACC_W'($signed(sample_q.value));
        PH_PD_ERROR: begin
          raw_q   <= acc_q[DIFF_W:1];
          error_q <= (DIFF_W + 1)'($signed(acc_q[DIFF_W:1])) - (DIFF_W + 1)'(pd_q);
        end
        PH_PD_SCALE: begin
          magnitude_q <= (error_q < 0) ? -error_q : error_q;
          scaled_q    <= error_q >>> cfg_i.pd_shift;
        end
        PH_PD_UPDATE: begin
          outlier_q <= (cfg_i.pd_outlier != '0) &&
              (over_flag || (magnitude_low > cfg_i.pd_outlier));
          pd_next_q <= DIFF_W'((DIFF_W + 1)'(pd_q) + scaled_q);
        end
        default:   ;
      endcase
    end
  end

  // COMMIT
  // A sample acts in one cycle, then a Sync timeout, the enable and a RATE
  // write act on the result in that order. A sample whose epoch has gone
  // while it was processed is dropped there instead, so that nothing from
  // before a step acts after it.
  logic                            commit;
  logic                            step_valid;
  mfh_ts_state_e                   state_d;
  logic          [      RUN_W-1:0] lock_run_d;
  logic signed   [     RATE_W-1:0] integral_d;
  logic signed   [     RATE_W-1:0] rate_d;
  logic signed   [     DIFF_W-1:0] pd_d;
  logic                            pd_valid_d;
  logic          [      RUN_W-1:0] pd_run_d;
  mfh_ts_last_t                    last_q;
  mfh_ts_last_t                    last_d;
  logic          [TS_COUNTERS-1:0] events;
  logic                            enable_hold;
  logic          [      RUN_W-1:0] pd_run_next;
  logic          [      RUN_W-1:0] lock_target;

  assign commit      = (phase_q == PH_COMMIT) && !stale;
  // An enabled sample sees SERVO_EN as it read at its start, so the enable
  // rule waits for the sample's last cycle and then acts after it.
  assign enable_hold = enable_q && (phase_q != PH_IDLE) && (phase_d != PH_IDLE);
  assign step_valid  = commit && do_step;
  assign pd_run_next = (pd_run_q == RUN_MAX) ? RUN_MAX : pd_run_q + RUN_W'(1);
  assign lock_target = (cfg_i.lock_count == '0) ? RUN_W'(1) : cfg_i.lock_count;

  always_comb begin
    state_d                    = state_q;
    lock_run_d                 = lock_run_q;
    integral_d                 = integral_q;
    rate_d                     = rate_q;
    pd_d                       = pd_q;
    pd_valid_d                 = pd_valid_q;
    pd_run_d                   = pd_run_q;
    last_d                     = last_q;
    events                     = '0;

    events[CNT_SAMPLE_OVERRUN] = overrun;
    events[CNT_EPOCH_DISCARD]  = ((phase_q == PH_CHECK) || (phase_q == PH_COMMIT)) && stale;

    if (commit && (sample_q.kind == SAMPLE_MS)) begin
      last_d.t1 = '{
          epoch: '0,
          sec: sample_q.master_stamp.sec,
          ns: sample_q.master_stamp.ns,
          frac: '0
      };
      last_d.t2 = sample_q.local_stamp;
      last_d.ms = sample_q.value;
      last_d.ms_far = sample_q.far;
      last_d.offset_valid = offset_valid_q;
      if (offset_valid_q) last_d.offset = offset_q;
      events[CNT_FAR_SAMPLE] = sample_q.far;
    end

    if (commit && (sample_q.kind == SAMPLE_SM)) begin
      last_d.t3 = sample_q.local_stamp;
      last_d.t4 = '{
          epoch: '0,
          sec: sample_q.master_stamp.sec,
          ns: sample_q.master_stamp.ns,
          frac: '0
      };
      last_d.sm = sample_q.value;
      last_d.sm_far = sample_q.far;
      events[CNT_FAR_SAMPLE] = sample_q.far;
      events[CNT_PD_UNPAIRED] = unpaired_q;
      if (!sample_q.far && !unpaired_q) begin
        if (!pd_valid_q) begin
          pd_d       = raw_q;
          pd_valid_d = 1'b1;
          pd_run_d   = '0;
        end else if (outlier_q) begin
          events[CNT_PD_OUTLIER] = 1'b1;
          pd_run_d = pd_run_next;
          if ((cfg_i.pd_restart != '0) && (pd_run_next >= cfg_i.pd_restart)) begin
            events[CNT_PD_RESTART] = 1'b1;
            pd_d                   = raw_q;
            pd_run_d               = '0;
          end
        end else begin
          // Unlocked, the filter takes each sample whole
          pd_d     = ((state_q == SERVO_LOCKED) || (state_q == SERVO_HOLDOVER)) ? pd_next_q : raw_q;
          pd_run_d = '0;
        end
      end
      last_d.path_delay = pd_d;
    end

    // Steps leave the integral, the rate and the lock at zero. A far start
    // goes back to FREE_RUN, so that the next offset steps again.
    if (commit && do_step) begin
      integral_d = '0;
      rate_d     = '0;
      lock_run_d = '0;
      state_d    = sample_q.far ? SERVO_FREE_RUN : SERVO_ACQUIRE;
    end else if (commit && do_pi) begin
      integral_d               = integral_new_q;
      rate_d                   = rate_new_q;
      events[CNT_OFFSET_CLAMP] = over_step_q;
      events[CNT_RATE_CLAMP]   = integral_hit_q || rate_hit_q;
      if (state_q == SERVO_HOLDOVER) begin
        state_d    = SERVO_ACQUIRE;
        lock_run_d = '0;
      end
      if (state_d == SERVO_ACQUIRE) begin
        lock_run_d = !under_lock_q ? '0 : (lock_run_d == RUN_MAX) ? RUN_MAX :
            lock_run_d + RUN_W'(1);
        if (lock_run_d >= lock_target) state_d = SERVO_LOCKED;
      end else if ((state_d == SERVO_LOCKED) && over_unlock_q) begin
        state_d    = SERVO_ACQUIRE;
        lock_run_d = '0;
      end
    end
    if (commit) last_d.rate = rate_d;

    // HOLDOVER
    if (sync_timeout_i && ((state_d == SERVO_ACQUIRE) || (state_d == SERVO_LOCKED))) begin
      state_d = SERVO_HOLDOVER;
      rate_d  = integral_d;
    end

    // SOFTWARE MODE
    // The lock run is not read in FREE_RUN, because the next acting offset
    // steps and clears it, so it is left as it is here.
    if (!enable_hold && !cfg_i.servo_en) begin
      state_d = SERVO_FREE_RUN;
    end else if (!enable_hold && !enable_seen_q) begin
      integral_d = rate_d;
      state_d    = SERVO_FREE_RUN;
    end
    if (rate_write_i) rate_d = clamp_rate(PI_W'($signed(rate_wdata_i)), limit_pos, limit_neg);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SERVO_FREE_RUN;
      lock_run_q    <= '0;
      integral_q    <= '0;
      rate_q        <= '0;
      pd_q          <= '0;
      pd_valid_q    <= 1'b0;
      pd_run_q      <= '0;
      enable_seen_q <= 1'b0;
      last_q        <= '0;
      new_sample_o  <= 1'b0;
      cnt_ev_o      <= '0;
    end else begin
      state_q       <= state_d;
      lock_run_q    <= lock_run_d;
      integral_q    <= integral_d;
      rate_q        <= rate_d;
      pd_q          <= pd_d;
      pd_valid_q    <= pd_valid_d;
      pd_run_q      <= pd_run_d;
      enable_seen_q <= cfg_i.servo_en && (enable_seen_q || !enable_hold);
      last_q        <= last_d;
      new_sample_o  <= commit;
      cnt_ev_o      <= events;
    end
  end

  // OUTPUTS
  assign rate_o                = rate_q;
  assign state_o               = state_q;
  assign servo_step_valid_o    = step_request;
  assign servo_step_o          = step_q;
  assign servo_step_epoch_o    = sample_q.epoch;
  assign servo_step_needs_en_o = !step_first;
  assign last_o                = last_q;
  assign pd_valid_o            = pd_valid_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.dreq_en, cfg_i.vlan_en, cfg_i.inc_nominal, cfg_i.rx_latency,
                        cfg_i.tx_latency, cfg_i.time_lead, cfg_i.pps_width, cfg_i.domain,
                        cfg_i.parent_port, cfg_i.own_port, cfg_i.dst_mac, cfg_i.src_mac,
                        cfg_i.vlan_tci, cfg_i.dreq_interval, cfg_i.sync_timeout};

  // ASSERTIONS
  logic       step_sent_q;  // this sample has asked for its step
  logic [6:0] busy_cycles_q;  // since the sample left the queue

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_sent_q   <= 1'b0;
      busy_cycles_q <= '0;
    end else begin
      if (queue_pop) step_sent_q <= 1'b0;
      else if (step_valid) step_sent_q <= 1'b1;
      if (queue_pop) busy_cycles_q <= '0;
      else if ((phase_q != PH_IDLE) && (busy_cycles_q != '1)) busy_cycles_q <= busy_cycles_q + 7'd1;
    end
  end

  `MFH_ASSERT(QueueNeverOverTwo, queue_count_q <= QUEUE_COUNT_W'(SAMPLE_QUEUE), clk_i, rst_ni)
  `MFH_ASSERT(OneStepPerSample, !(step_valid && step_sent_q), clk_i, rst_ni)
  `MFH_ASSERT(StepWithinRequest, !step_valid || servo_step_valid_o, clk_i, rst_ni)
  `MFH_ASSERT(
      RequestTakenAsCommitted,
      !servo_step_valid_o || (step_valid == (!stale && (!servo_step_needs_en_o || cfg_i.step_en))),
      clk_i, rst_ni)
  `MFH_ASSERT(StepFloorForm, !step_valid || (servo_step_o.ns < NS_PER_SEC), clk_i, rst_ni)
  `MFH_ASSERT(IntegralWithinMax,
              (PI_W'(integral_q) <= RATE_MAX) && (PI_W'(integral_q) >= -RATE_MAX), clk_i, rst_ni)
  `MFH_ASSERT(RateWithinMax, (PI_W'(rate_q) <= RATE_MAX) && (PI_W'(rate_q) >= -RATE_MAX), clk_i,
              rst_ni)
  `MFH_ASSERT(IntegralClampHolds, (phase_q != PH_INTEGRAL_CLAMP) || ((PI_W'(clamp_rate(
              integral_raw_q, limit_pos, limit_neg)) <= limit_pos) && (PI_W'(clamp_rate(
              integral_raw_q, limit_pos, limit_neg)) >= limit_neg)), clk_i, rst_ni)
  `MFH_ASSERT(PiCommitWithinLimit, !(commit && do_pi) || ((PI_W'(rate_new_q) <= $past(limit_pos)
              ) && (PI_W'(rate_new_q) >= $past(limit_neg))), clk_i, rst_ni)
  // The clamp proof's properties, as steps from one cycle to the next
  logic integral_in_limit;
  logic rate_in_limit;
  logic new_in_limit;

  assign integral_in_limit = (PI_W'(integral_q) <= limit_pos) && (PI_W'(integral_q) >= limit_neg);
  assign rate_in_limit = (PI_W'(rate_q) <= limit_pos) && (PI_W'(rate_q) >= limit_neg);
  assign new_in_limit = (PI_W'(integral_new_q) <= limit_pos) && (PI_W'(integral_new_q) >= limit_neg)
      && (PI_W'(rate_new_q) <= limit_pos) && (PI_W'(rate_new_q) >= limit_neg);

  `MFH_ASSERT(IntegralStaysInLimit, !($stable(limit) && $past
              (integral_in_limit && rate_in_limit && new_in_limit)) || integral_in_limit, clk_i,
              rst_ni)
  `MFH_ASSERT(RateStaysInLimit, !($stable(limit) && $past
              (integral_in_limit && rate_in_limit && new_in_limit)) || rate_in_limit, clk_i, rst_ni)
  `MFH_ASSERT(NewValuesStayInLimit, !$stable(limit) || $past(!new_in_limit) || new_in_limit, clk_i,
              rst_ni)
  `MFH_ASSERT(RateWriteInSoftwareMode, !rate_write_i || !cfg_i.servo_en, clk_i, rst_ni)
  `MFH_ASSERT(SampleWithin64, (phase_q == PH_IDLE) || (busy_cycles_q < 7'd64), clk_i, rst_ni)
  `MFH_ASSERT_KNOWN(OutputsKnown, {rate_o, state_o, servo_step_valid_o, servo_step_needs_en_o,
                                   new_sample_o, cnt_ev_o}, clk_i, rst_ni)

endmodule
