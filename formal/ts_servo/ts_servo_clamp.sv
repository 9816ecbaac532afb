// Servo clamp proof: the integral and the rate never leave the rate limit.
module ts_servo_clamp
  import mfh_ts_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input mfh_ts_cfg_t                  cfg_i,
    input logic                         sample_valid_i,
    input mfh_ts_sample_t               sample_i,
    input logic                         sync_timeout_i,
    input logic           [EPOCH_W-1:0] epoch_i,
    input logic                         rate_write_i,
    input logic           [ RATE_W-1:0] rate_wdata_i
);

  localparam int unsigned WIDE_W = RATE_W + 2;
  localparam logic signed [WIDE_W-1:0] RATE_MAX = WIDE_W'(RATE_LIMIT_MAX);

  // RESET
  // The trace starts in reset, and reset may come back at any cycle.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  InitInReset :
  assume property (@(posedge clk_i) (!init_q || !rst_ni));

  // RATE_LIMIT is held for the whole trace. The register has no reset and no
  // initial value, so the limit is free but fixed.
  logic [RATE_W-1:0] rate_limit_q;

  always_ff @(posedge clk_i) rate_limit_q <= cfg_i.rate_limit;

  LimitHeld :
  assume property (@(posedge clk_i) (cfg_i.rate_limit == rate_limit_q));

  // DUT
  logic signed   [     RATE_W-1:0] rate;
  mfh_ts_state_e                   state;
  logic                            step_valid;
  mfh_ts_step_t                    step;
  logic          [    EPOCH_W-1:0] step_epoch;
  logic                            step_needs_en;
  mfh_ts_last_t                    last;
  logic                            new_sample;
  logic                            pd_valid;
  logic          [TS_COUNTERS-1:0] cnt_ev;

  mfh_ts_servo dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .sample_valid_i       (sample_valid_i),
      .sample_i             (sample_i),
      .sync_timeout_i       (sync_timeout_i),
      .epoch_i              (epoch_i),
      .rate_write_i         (rate_write_i),
      .rate_wdata_i         (rate_wdata_i),
      .rate_o               (rate),
      .state_o              (state),
      .servo_step_valid_o   (step_valid),
      .servo_step_o         (step),
      .servo_step_epoch_o   (step_epoch),
      .servo_step_needs_en_o(step_needs_en),
      .last_o               (last),
      .new_sample_o         (new_sample),
      .pd_valid_o           (pd_valid),
      .cnt_ev_o             (cnt_ev)
  );

  // CLAMPS
  logic signed [WIDE_W-1:0] limit;

  assign limit = (cfg_i.rate_limit > RATE_LIMIT_MAX) ? RATE_MAX : WIDE_W'(cfg_i.rate_limit);

  function automatic logic in_limit(input logic signed [RATE_W-1:0] value,
                                    input logic signed [WIDE_W-1:0] bound);
    return (WIDE_W'(value) <= bound) && (WIDE_W'(value) >= -bound);
  endfunction

  // The rate that the PHC adds is rate_q, so these hold in every cycle
  always_comb begin
    if (rst_ni) begin
      IntegralWithinLimit : assert (in_limit(dut.integral_q, limit));
      RateWithinLimit : assert (in_limit(dut.rate_q, limit));
      RateOutWithinMax : assert (in_limit(rate, RATE_MAX));
    end
  end

  // INDUCTION STRENGTHENING
  // The clamped results wait one or more cycles before they are committed
  always_comb begin
    if (rst_ni) begin
      NewIntegralWithinLimit : assert (in_limit(dut.integral_new_q, limit));
      NewRateWithinLimit : assert (in_limit(dut.rate_new_q, limit));
    end
  end

  // The clamps are reached by the PI, both ways
  CoverRateClampHigh :
  cover property (@(posedge clk_i) (rst_ni && dut.commit && dut.do_pi && dut.rate_hit_q &&
                                    (WIDE_W'(dut.rate_new_q) == limit) && (limit != '0)));
  CoverRateClampLow :
  cover property (@(posedge clk_i) (rst_ni && dut.commit && dut.do_pi && dut.integral_hit_q &&
                                    (WIDE_W'(dut.integral_new_q) == -limit) && (limit != '0)));

  logic unused_outputs;
  assign unused_outputs = ^{
      state, step_valid, step, step_epoch, step_needs_en, last, new_sample, pd_valid, cnt_ev
  };

endmodule
