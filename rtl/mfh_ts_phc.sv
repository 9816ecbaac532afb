// PTP hardware clock with steps, time bus, scheduler time and pulse per second.
module mfh_ts_phc
  import mfh_ts_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  mfh_ts_cfg_t                    cfg_i,
    input  logic signed  [     RATE_W-1:0] rate_i,
    input  logic                           sw_step_valid_i,
    input  mfh_ts_step_t                   sw_step_i,
    input  logic                           servo_step_valid_i,
    input  mfh_ts_step_t                   servo_step_i,
    input  logic         [    EPOCH_W-1:0] servo_step_epoch_i,     // epoch of the stepping sample
    input  logic                           servo_step_needs_en_i,  // taken only with STEP_EN
    input  logic                           snapshot_i,
    output mfh_ts_time_t                   snapshot_o,
    output logic         [    EPOCH_W-1:0] snapshot_epoch_o,
    output mfh_ts_bus_t                    bus_o,
    output logic         [    EPOCH_W-1:0] epoch_o,
    output logic         [  TIME_NS_W-1:0] time_ns_o,
    output logic                           time_step_o,
    output logic                           pps_o,
    output logic         [TS_COUNTERS-1:0] cnt_ev_o
);

  `include "mfh_assert.svh"

  localparam int unsigned CAND_W = NS_W + 2;  // signed nanosecond candidates
  localparam logic signed [CAND_W-1:0] ONE_SEC = CAND_W'(NS_PER_SEC);
  localparam logic signed [CAND_W-1:0] TWO_SEC = CAND_W'(2 * NS_PER_SEC);
  localparam int unsigned COUNT_CANDS = 4;  // nanosecond carry of a count, -1 to 2
  localparam int unsigned STEP_CANDS = 5;  // nanosecond carry of a step, -1 to 3

  // PHC REGISTERS
  logic [   SEC_W-1:0] sec_q;
  logic [    NS_W-1:0] ns_q;
  logic [  FRAC_W-1:0] frac_q;
  logic [ EPOCH_W-1:0] epoch_q;
  logic                step_q;

  logic [INC_NS_W-1:0] inc_ns;
  logic [  FRAC_W-1:0] inc_frac;
  logic                rate_negative;
  logic [  FRAC_W-1:0] rate_bits;

  assign {inc_ns, inc_frac} = cfg_i.inc_nominal;
  assign rate_negative = rate_i[RATE_W-1];
  assign rate_bits = FRAC_W'(rate_i);

  // COUNT
  // The rate enters the fraction as an unsigned word and takes one nanosecond
  // back when it is negative, so the nanosecond carry is known from the fraction
  // sum alone. Every carry and rollover outcome of the nanoseconds is computed
  // from the registers in parallel and the fraction's carry selects one.
  logic [FRAC_W+1:0] count_frac_sum;
  logic [       1:0] count_select;

  assign count_frac_sum = (FRAC_W + 2)'(frac_q) + (FRAC_W + 2)'(inc_frac) + (FRAC_W + 2)'(rate_bits);
  assign count_select = count_frac_sum[FRAC_W+:2] + {1'b0, ~rate_negative};

  logic signed [CAND_W-1:0] count_base[COUNT_CANDS];
  logic signed [CAND_W-1:0] count_wrap[COUNT_CANDS];
  logic        [  NS_W-1:0] count_ns  [COUNT_CANDS];
  logic                     count_roll[COUNT_CANDS];

  always_comb begin
    for (int j = 0; j < COUNT_CANDS; j++) begin
      count_base[j] = CAND_W'(ns_q) + CAND_W'(inc_ns) + CAND_W'(j - 1);
      count_wrap[j] = CAND_W'(ns_q) + CAND_W'(inc_ns) + CAND_W'(j - 1) - ONE_SEC;
      count_roll[j] = !count_wrap[j][CAND_W-1];
      count_ns[j]   = count_roll[j] ? NS_W'(count_wrap[j]) : NS_W'(count_base[j]);
    end
  end

  logic [SEC_W-1:0] sec_next_count;
  logic [ NS_W-1:0] ns_next_count;
  logic             roll_next_count;

  assign roll_next_count = count_roll[count_select];
  assign ns_next_count   = count_ns[count_select];
  assign sec_next_count  = roll_next_count ? sec_q + SEC_W'(1) : sec_q;

  // STEP
  // An adjustment adds four words into the fraction, so its nanosecond carry
  // runs from -1 to 3, and nanoseconds can pass two seconds when INC_NS is large.
  // The servo's step is checked here against the epoch and STEP_EN rather
  // than in the servo, so that no path between flops passes through both units.
  mfh_ts_step_t step;
  logic         servo_take;
  logic         step_taken;

  assign servo_take = servo_step_valid_i && (servo_step_epoch_i == epoch_q) &&
      (!servo_step_needs_en_i || cfg_i.step_en);
  assign step = sw_step_valid_i ? sw_step_i : servo_step_i;
  assign step_taken = sw_step_valid_i | servo_take;

  logic [FRAC_W+1:0] step_frac_sum;
  logic [       2:0] step_select;

  assign step_frac_sum = (FRAC_W + 2)'(frac_q) + (FRAC_W + 2)'(step.frac) +
                         (FRAC_W + 2)'(inc_frac) + (FRAC_W + 2)'(rate_bits);
  assign step_select = {1'b0, step_frac_sum[FRAC_W+:2]} + {2'b0, ~rate_negative};

  logic signed [CAND_W-1:0] step_base [STEP_CANDS];
  logic signed [CAND_W-1:0] step_wrap1[STEP_CANDS];
  logic signed [CAND_W-1:0] step_wrap2[STEP_CANDS];
  logic        [  NS_W-1:0] step_ns   [STEP_CANDS];
  logic        [       1:0] step_carry[STEP_CANDS];

  always_comb begin
    for (int j = 0; j < STEP_CANDS; j++) begin
      step_base[j] = CAND_W'(ns_q) + CAND_W'(step.ns) + CAND_W'(inc_ns) + CAND_W'(j - 1);
      step_wrap1[j] = CAND_W'(ns_q) + CAND_W'(step.ns) + CAND_W'(inc_ns) + CAND_W'(j - 1) - ONE_SEC;
      step_wrap2[j] = CAND_W'(ns_q) + CAND_W'(step.ns) + CAND_W'(inc_ns) + CAND_W'(j - 1) - TWO_SEC;
      if (!step_wrap2[j][CAND_W-1]) begin
        step_ns[j]    = NS_W'(step_wrap2[j]);
        step_carry[j] = 2'd2;
      end else if (!step_wrap1[j][CAND_W-1]) begin
        step_ns[j]    = NS_W'(step_wrap1[j]);
        step_carry[j] = 2'd1;
      end else begin
        step_ns[j]    = NS_W'(step_base[j]);
        step_carry[j] = 2'd0;
      end
    end
  end

  logic [SEC_W-1:0] step_sec[3];
  logic [SEC_W-1:0] sec_next_step;
  logic [NS_W-1:0] ns_next_step;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      step_sec[c] = sec_q + step.sec + SEC_W'(c);
    end
  end

  assign ns_next_step  = step_ns[step_select];
  assign sec_next_step = step_sec[step_carry[step_select]];

  // UPDATE
  logic [ SEC_W-1:0] sec_d;
  logic [  NS_W-1:0] ns_d;
  logic [FRAC_W-1:0] frac_d;

  always_comb begin
    if (!step_taken) begin
      sec_d  = sec_next_count;
      ns_d   = ns_next_count;
      frac_d = count_frac_sum[FRAC_W-1:0];
    end else if (step.set) begin
      sec_d  = step.sec;
      ns_d   = step.ns;
      frac_d = step.frac;
    end else begin
      sec_d  = sec_next_step;
      ns_d   = ns_next_step;
      frac_d = step_frac_sum[FRAC_W-1:0];
    end
  end

  // The first cycle after reset is a step cycle at time zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q   <= '0;
      ns_q    <= '0;
      frac_q  <= '0;
      epoch_q <= '0;
      step_q  <= 1'b1;
    end else begin
      sec_q   <= sec_d;
      ns_q    <= ns_d;
      frac_q  <= frac_d;
      epoch_q <= step_taken ? epoch_q + EPOCH_W'(1) : epoch_q;
      step_q  <= step_taken;
    end
  end

  assign bus_o = '{
          step: step_q,
          stamp: '{epoch: epoch_q, sec: sec_q, ns: ns_q, frac: frac_q[FRAC_W-1-:SFRAC_W]}
      };
  assign epoch_o = epoch_q;

  // STEP EVENTS
  // Registered, so the counters see them one cycle after the step
  logic servo_stepped_q;
  logic step_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      servo_stepped_q <= 1'b0;
      step_dropped_q  <= 1'b0;
    end else begin
      servo_stepped_q <= servo_take & ~sw_step_valid_i;
      step_dropped_q  <= servo_take & sw_step_valid_i;
    end
  end

  always_comb begin
    cnt_ev_o                   = '0;
    cnt_ev_o[CNT_SERVO_STEP]   = servo_stepped_q;
    cnt_ev_o[CNT_STEP_DROPPED] = step_dropped_q;
  end

  // SNAPSHOT
  mfh_ts_time_t               snapshot_q;
  logic         [EPOCH_W-1:0] snapshot_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q       <= '0;
      snapshot_epoch_q <= '0;
    end else if (snapshot_i) begin
      snapshot_q       <= '{sec: sec_q, ns: ns_q, frac: frac_q};
      snapshot_epoch_q <= epoch_q;
    end
  end

  assign snapshot_o       = snapshot_q;
  assign snapshot_epoch_o = snapshot_epoch_q;

  // PULSE PER SECOND
  logic [31:0] pps_count_q;
  logic        new_second;

  assign new_second = ~step_taken & roll_next_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_count_q <= '0;
    end else if (new_second) begin
      pps_count_q <= cfg_i.pps_width;
    end else if (pps_count_q != '0) begin
      pps_count_q <= pps_count_q - 32'd1;
    end
  end

  assign pps_o = pps_count_q != '0;

  // SCHEDULER TIME
  // Seconds times 10^9 as a sum of nine shifted copies of the seconds, from the
  // signed-digit form 2^30 - 2^26 - 2^23 + 2^21 - 2^18 - 2^16 - 2^14 + 2^11 + 2^9.
  // Three groups of three in the first stage, the low word in the second, the
  // high word with its carry in the third, and the output register last.
  localparam int unsigned HALF_W = TIME_NS_W / 2;

  logic [TIME_NS_W-1:0] seconds;
  logic [TIME_NS_W-1:0] group_d       [3];
  logic [     FRAC_W:0] lead_frac_sum;
  logic [       NS_W:0] lead_ns_d;

  assign seconds = TIME_NS_W'(sec_q);
  assign group_d[0] = (seconds << 30) - (seconds << 26) - (seconds << 23);
  assign group_d[1] = (seconds << 21) - (seconds << 18) - (seconds << 16);
  assign group_d[2] = (seconds << 11) + (seconds << 9) - (seconds << 14);
  assign lead_frac_sum = (FRAC_W + 1)'(frac_q) + (FRAC_W + 1)'(cfg_i.time_lead[FRAC_W-1:0]);
  assign lead_ns_d = (NS_W + 1)'(ns_q) + (NS_W + 1)'(cfg_i.time_lead[INC_W-1:FRAC_W]);

  logic [TIME_NS_W-1:0] group_q         [3];
  logic [       NS_W:0] lead_ns_q;
  logic                 lead_carry_q;
  logic [   HALF_W+1:0] low_sum;
  logic [   HALF_W-1:0] high_sum;
  logic [   HALF_W-1:0] low_q;
  logic [          1:0] low_carry_q;
  logic [   HALF_W-1:0] high_q;
  logic [   HALF_W-1:0] low_delay_q;
  logic [   HALF_W-1:0] high_delay_q;
  logic [          2:0] time_step_q;
  logic [TIME_NS_W-1:0] time_ns_q;
  logic                 time_step_out_q;

  assign low_sum = (HALF_W + 2)'(group_q[0][HALF_W-1:0]) + (HALF_W + 2)'(group_q[1][HALF_W-1:0]) +
                   (HALF_W + 2)'(group_q[2][HALF_W-1:0]) + (HALF_W + 2)'(lead_ns_q) +
                   (HALF_W + 2)'(lead_carry_q);
  assign high_sum = group_q[0][TIME_NS_W-1:HALF_W] + group_q[1][TIME_NS_W-1:HALF_W] +
                    group_q[2][TIME_NS_W-1:HALF_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q         <= '{default: '0};
      lead_ns_q       <= '0;
      lead_carry_q    <= 1'b0;
      low_q           <= '0;
      low_carry_q     <= '0;
      high_q          <= '0;
      low_delay_q     <= '0;
      high_delay_q    <= '0;
      time_step_q     <= '0;
      time_ns_q       <= '0;
      time_step_out_q <= 1'b0;
    end else begin
      group_q         <= group_d;
      lead_ns_q       <= lead_ns_d;
      lead_carry_q    <= lead_frac_sum[FRAC_W];
      low_q           <= low_sum[HALF_W-1:0];
      low_carry_q     <= low_sum[HALF_W+:2];
      high_q          <= high_sum;
      low_delay_q     <= low_q;
      high_delay_q    <= high_q + HALF_W'(low_carry_q);
      time_step_q     <= {time_step_q[1:0], step_q};
      time_ns_q       <= {high_delay_q, low_delay_q};
      time_step_out_q <= time_step_q[2];
    end
  end

  assign time_ns_o   = time_ns_q;
  assign time_step_o = time_step_out_q;

  // The rest of the configuration belongs to the other units
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned IN_SECOND_W = NS_W + FRAC_W + 2;  // time within a second, 2^-32 ns

  logic                           started_q;  // past the first cycle after reset
  logic         [      SEC_W-1:0] past_sec_q;
  logic         [IN_SECOND_W-1:0] past_in_second_q;
  logic signed  [      INC_W+1:0] past_increment_q;
  logic                           past_taken_q;
  logic                           past_in_limit_q;
  logic                           past_snapshot_q;
  mfh_ts_time_t                   past_time_q;
  logic         [    EPOCH_W-1:0] past_epoch_q;
  logic                           past_step_q;
  logic         [IN_SECOND_W-1:0] in_second;
  logic signed  [      INC_W+1:0] increment;
  logic                           rate_in_limit;

  assign in_second = IN_SECOND_W'({ns_q, frac_q});
  assign increment = $signed({2'b0, cfg_i.inc_nominal}) + (INC_W + 2)'(rate_i);
  assign rate_in_limit = rate_i <= $signed(
      RATE_LIMIT_MAX
  ) && rate_i >= -$signed(
      RATE_LIMIT_MAX
  ) && cfg_i.inc_nominal > INC_W'(RATE_LIMIT_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q        <= 1'b0;
      past_sec_q       <= '0;
      past_in_second_q <= '0;
      past_increment_q <= '0;
      past_taken_q     <= 1'b0;
      past_in_limit_q  <= 1'b0;
      past_snapshot_q  <= 1'b0;
      past_time_q      <= '0;
      past_epoch_q     <= '0;
      past_step_q      <= 1'b0;
    end else begin
      started_q        <= 1'b1;
      past_sec_q       <= sec_q;
      past_in_second_q <= in_second;
      past_increment_q <= increment;
      past_taken_q     <= step_taken;
      past_in_limit_q  <= rate_in_limit;
      past_snapshot_q  <= snapshot_i;
      past_time_q      <= '{sec: sec_q, ns: ns_q, frac: frac_q};
      past_epoch_q     <= epoch_q;
      past_step_q      <= step_q;
    end
  end

  logic [IN_SECOND_W-1:0] counted;
  logic                   same_second;
  logic                   next_second;
  logic                   count_exact;
  logic                   time_rose;

  assign counted = past_in_second_q + IN_SECOND_W'(past_increment_q);
  assign same_second = sec_q == past_sec_q;
  assign next_second = sec_q == past_sec_q + SEC_W'(1);
  assign count_exact = same_second ? in_second == counted :
      next_second && in_second + IN_SECOND_W'({NS_PER_SEC, 32'd0}) == counted;
  assign time_rose = next_second || (same_second && in_second > past_in_second_q);

  `MFH_ASSERT(NsBelowSecond, ns_q < NS_PER_SEC, clk_i, rst_ni)
  `MFH_ASSERT(StepBitFirstCycle, started_q || step_q, clk_i, rst_ni)
  `MFH_ASSERT(StepBitExactlyAfterStep, !started_q || step_q == past_taken_q, clk_i, rst_ni)
  `MFH_ASSERT(CountAddsIncrement, !started_q || step_q || count_exact, clk_i, rst_ni)
  `MFH_ASSERT(TimeRises, !started_q || step_q || !past_in_limit_q || time_rose, clk_i, rst_ni)
  `MFH_ASSERT(SnapshotHoldsTime, !started_q || !past_snapshot_q || snapshot_q == past_time_q,
              clk_i, rst_ni)
  `MFH_ASSERT(EpochMovesWithStep, !started_q || epoch_q == past_epoch_q + EPOCH_W'(step_q), clk_i,
              rst_ni)
  `MFH_ASSERT(TimeStepFollowsBus, !started_q || time_step_q[0] == past_step_q, clk_i, rst_ni)
  `MFH_ASSERT_KNOWN(BusKnown, bus_o, clk_i, rst_ni)
  `MFH_ASSERT_KNOWN(TimeKnown, {time_ns_o, time_step_o, pps_o}, clk_i, rst_ni)
`endif

endmodule
