// PHC proof of the nanosecond range, rising time and the step bit.
module ts_phc_props
  import mfh_ts_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input mfh_ts_cfg_t                cfg_i,
    input logic signed  [ RATE_W-1:0] rate_i,
    input logic                       sw_step_valid_i,
    input mfh_ts_step_t               sw_step_i,
    input logic                       servo_step_valid_i,
    input mfh_ts_step_t               servo_step_i,
    input logic         [EPOCH_W-1:0] servo_step_epoch_i,
    input logic                       servo_step_needs_en_i,
    input logic                       snapshot_i
);

  // RESET
  // The trace starts in reset, and reset may come back at any cycle.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  InitInReset :
  assume property (@(posedge clk_i) (!init_q || !rst_ni));

  // INPUTS
  // The rate stays inside the specification's clamp, the nominal increment
  // above it, and every step value is in floor form
  RateInLimit :
  assume property (@(posedge clk_i) ((rate_i <= $signed(
      RATE_LIMIT_MAX
  )) && (rate_i >= -$signed(
      RATE_LIMIT_MAX
  ))));
  IncAboveLimit :
  assume property (@(posedge clk_i) (cfg_i.inc_nominal > INC_W'(RATE_LIMIT_MAX)));
  SwStepFloor :
  assume property (@(posedge clk_i) (sw_step_i.ns < NS_PER_SEC));
  ServoStepFloor :
  assume property (@(posedge clk_i) (servo_step_i.ns < NS_PER_SEC));

  // DUT
  mfh_ts_time_t                   snapshot;
  logic         [    EPOCH_W-1:0] snapshot_epoch;
  mfh_ts_bus_t                    bus;
  logic         [    EPOCH_W-1:0] epoch;
  logic         [  TIME_NS_W-1:0] time_ns;
  logic                           time_step;
  logic                           pps;
  logic         [TS_COUNTERS-1:0] cnt_ev;

  mfh_ts_phc dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .rate_i               (rate_i),
      .sw_step_valid_i      (sw_step_valid_i),
      .sw_step_i            (sw_step_i),
      .servo_step_valid_i   (servo_step_valid_i),
      .servo_step_i         (servo_step_i),
      .servo_step_epoch_i   (servo_step_epoch_i),
      .servo_step_needs_en_i(servo_step_needs_en_i),
      .snapshot_i           (snapshot_i),
      .snapshot_o           (snapshot),
      .snapshot_epoch_o     (snapshot_epoch),
      .bus_o                (bus),
      .epoch_o              (epoch),
      .time_ns_o            (time_ns),
      .time_step_o          (time_step),
      .pps_o                (pps),
      .cnt_ev_o             (cnt_ev)
  );

  // OBSERVER
  // The time and step request of the cycle before, from the DUT's own registers
  localparam int unsigned IN_SECOND_W = NS_W + FRAC_W;

  logic                   started_q;
  logic [      SEC_W-1:0] prev_sec_q;
  logic [IN_SECOND_W-1:0] prev_in_second_q;
  logic                   prev_taken_q;
  logic [    EPOCH_W-1:0] prev_epoch_q;
  logic [IN_SECOND_W-1:0] in_second;
  logic                   servo_taken;

  // The servo's step counts only with the sample's epoch still current, and
  // a later step only with STEP_EN
  assign in_second = {dut.ns_q, dut.frac_q};
  assign servo_taken = servo_step_valid_i && (servo_step_epoch_i == epoch) &&
      (!servo_step_needs_en_i || cfg_i.step_en);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q        <= 1'b0;
      prev_sec_q       <= '0;
      prev_in_second_q <= '0;
      prev_taken_q     <= 1'b0;
      prev_epoch_q     <= '0;
    end else begin
      started_q        <= 1'b1;
      prev_sec_q       <= dut.sec_q;
      prev_in_second_q <= in_second;
      prev_taken_q     <= sw_step_valid_i || servo_taken;
      prev_epoch_q     <= dut.epoch_q;
    end
  end

  logic rose;

  assign rose = (bus.stamp.sec == prev_sec_q + SEC_W'(1)) ||
      ((bus.stamp.sec == prev_sec_q) && (in_second > prev_in_second_q));

  // PROPERTIES
  // Seconds count modulo 2^48, so the step from the last second to zero counts as rising
  always_comb begin
    if (rst_ni) begin
      NsBelowSecond : assert (bus.stamp.ns < NS_PER_SEC);
      StepBitFirstCycle : assert (started_q || bus.step);
      StepBitExact : assert (!started_q || (bus.step == prev_taken_q));
      EpochCountsSteps : assert (!started_q || (epoch == prev_epoch_q + EPOCH_W'(bus.step)));
      TimeRises : assert (!started_q || bus.step || rose);
    end
  end

  // The properties are reached: a second reached by counting, and a step
  CoverSecondByCount :
  cover property (@(posedge clk_i) (rst_ni && started_q && !bus.step
      && (bus.stamp.sec == prev_sec_q + SEC_W'(1))));
  CoverAdjust :
  cover property (@(posedge clk_i) (rst_ni && started_q && bus.step && (epoch == 2'd2)));

  logic unused_outputs;
  assign unused_outputs = ^{snapshot, snapshot_epoch, time_ns, time_step, pps, cnt_ev};

endmodule
