// Directed and random tests of tb_ts_servo. Every test runs under the cycle monitor's model.

// DRIVERS
// Tests stand at a falling edge between actions and drive inputs there.
function automatic longint random_long();
  return {$urandom(), $urandom()};
endfunction

function automatic longint random_range(longint low, longint high);
  return low + longint'(64'(random_long()) % 64'(high - low + 1));
endfunction

function automatic mfh_ts_stamp_t random_stamp();
  mfh_ts_stamp_t s;
  s.epoch = epoch;
  s.sec   = SEC_W'(random_long());
  s.ns    = NS_W'(random_range(0, GIGA - 1));
  s.frac  = SFRAC_W'($urandom());
  return s;
endfunction

function automatic mfh_ts_sample_t make_sample(mfh_ts_sample_e kind, longint value);
  mfh_ts_sample_t s;
  mfh_ts_stamp_t  master = random_stamp();
  s.kind             = kind;
  s.far              = 1'b0;
  s.value            = DIFF_W'(value);
  s.far_sec          = '0;
  s.far_ns           = '0;
  s.epoch            = epoch;
  s.local_stamp      = random_stamp();
  s.master_stamp.sec = master.sec;
  s.master_stamp.ns  = master.ns;
  s.pair_valid       = (kind == SAMPLE_SM) && exchange_ms_valid;
  s.pair             = s.pair_valid ? exchange_ms : '0;
  return s;
endfunction

function automatic mfh_ts_sample_t make_far(mfh_ts_sample_e kind, longint far_sec, int far_ns);
  mfh_ts_sample_t s = make_sample(kind, 0);
  s.far     = 1'b1;
  s.far_sec = SEC_W'(far_sec);
  s.far_ns  = (NS_W + 1)'(far_ns);
  return s;
endfunction

task automatic tick(int cycles = 1);
  repeat (cycles) @(negedge clk);
endtask

task automatic put(mfh_ts_sample_t s);
  if ((s.kind == SAMPLE_MS) && !s.far && (s.epoch == epoch)) begin
    exchange_ms_valid = 1'b1;
    exchange_ms = s.value;
  end
  sample_valid = 1'b1;
  sample = s;
  tick();
  sample_valid = 1'b0;
endtask

task automatic wait_idle();
  while (busy || need_start || (waiting.size() != 0)) tick();
  tick(2);
endtask

task automatic send(mfh_ts_sample_e kind, longint value);
  put(make_sample(kind, value));
  wait_idle();
endtask

task automatic pulse_timeout();
  sync_timeout = 1'b1;
  tick();
  sync_timeout = 1'b0;
  tick();
endtask

task automatic write_rate(longint value);
  rate_write = 1'b1;
  rate_wdata = RATE_W'(value);
  tick();
  rate_write = 1'b0;
  tick();
endtask

task automatic software_step();
  sw_step_request = 1'b1;
  tick();
  sw_step_request = 1'b0;
endtask

task automatic set_enable(bit enable);
  cfg.servo_en = enable;
  tick(2);
endtask

// Recommended settings for 4,096 cycles between Syncs
function automatic mfh_ts_cfg_t base_cfg(bit enable);
  mfh_ts_cfg_t c = '0;
  c.servo_en      = enable;
  c.rate_limit    = RATE_W'(LIMIT_MAX);
  c.pd_shift      = 4'd4;
  c.kp            = 32'd2_147_483_648;
  c.kp_shift      = 6'd28;
  c.ki            = 32'd536_870_912;
  c.ki_shift      = 6'd28;
  c.step_thresh   = 32'd65_536_000;
  c.lock_thresh   = 32'd65_536;
  c.unlock_thresh = 32'd262_144;
  c.lock_count    = 8'd8;
  return c;
endfunction

task automatic reset_dut(mfh_ts_cfg_t c);
  @(negedge clk);
  rst_n = 1'b0;
  sample_valid = 1'b0;
  sync_timeout = 1'b0;
  rate_write = 1'b0;
  sw_step_request = 1'b0;
  epoch = '0;
  exchange_ms_valid = 1'b0;
  cfg = c;
  tick(3);
  model_reset();
  rst_n = 1'b1;
endtask

// TEST BOOKKEEPING
function automatic string counter_name(int index);
  mfh_ts_cnt_e name = mfh_ts_cnt_e'(index);
  return name.name();
endfunction

int unsigned test_errors;

// Counter expectations restart from the counts seen, so that a miss in one
// test is reported by that test alone
task automatic begin_test(mfh_ts_cfg_t c);
  test_errors = errors;
  reports = 0;
  reset_dut(c);
  expect_count = seen_count;
endtask

function automatic void check(bit condition, string what);
  if (!condition) error(what);
endfunction

task automatic end_test(string name);
  wait_idle();
  for (int c = 0; c < TS_COUNTERS; c++) begin
    if (seen_count[c] != expect_count[c]) begin
      error($sformatf(
            "counter %s: %0d events, expected %0d", counter_name(c), seen_count[c], expect_count[c]
            ));
    end
  end
  test_result(name, count_failure(errors - test_errors));
endtask

// Filter valid at pd, latest ms of pd + offset
task automatic settle_pd(longint pd, longint offset);
  send(SAMPLE_MS, pd + offset);
  send(SAMPLE_SM, pd - offset);
endtask

// First offset step, then the servo is in ACQUIRE with integral and rate 0
task automatic acquire(longint pd);
  settle_pd(pd, 0);
  if (cfg.servo_en) send(SAMPLE_MS, pd + 100 * NS);
endtask

// TESTS
task automatic test_reset_values();
  begin_test(base_cfg(1));
  check(state == SERVO_FREE_RUN && rate == 0 && !pd_valid, "outputs after reset");
  check(!new_sample && !step_valid && cnt_ev == '0 && last == '0, "no report after reset");
  tick(20);
  check(state == SERVO_FREE_RUN && rate == 0, "idle servo changed state or rate");
  end_test("servo_reset_values");
endtask

task automatic test_first_path_delay();
  int unsigned unpaired = seen_count[CNT_PD_UNPAIRED];
  begin_test(base_cfg(0));
  send(SAMPLE_SM, 5000 * NS);
  check(seen_count[CNT_PD_UNPAIRED] == unpaired + 1 && !pd_valid, "sm without ms not unpaired");
  send(SAMPLE_MS, 5100 * NS);
  check(!last.offset_valid, "ms without path delay");
  send(SAMPLE_SM, 4900 * NS);
  check(pd_valid && last.path_delay == 48'(5000 * NS), "first path delay not (ms + sm) / 2");
  send(SAMPLE_MS, 5100 * NS);
  check(last.offset_valid && last.offset == 48'(100 * NS), "offset not ms - pd");
  cfg.asymmetry = 32'(3 * NS);
  send(SAMPLE_MS, 5100 * NS);
  check(last.offset == 48'(97 * NS), "offset not ms - pd - asymmetry");
  cfg.asymmetry = -32'(3 * NS);
  send(SAMPLE_MS, 5100 * NS);
  check(last.offset == 48'(103 * NS), "negative asymmetry");
  // raw rounds towards minus infinity
  reset_dut(base_cfg(0));
  send(SAMPLE_MS, -3);
  send(SAMPLE_SM, 0);
  check(last.path_delay == -48'sd2, "(-3 + 0) >>> 1 is not -2");
  end_test("servo_first_path_delay");
endtask

// The filter takes samples whole until lock, and smooths them in LOCKED and
// HOLDOVER
// The path delay comes from the sm's own pair, whatever ms the servo saw last
task automatic test_pair_from_sample();
  mfh_ts_sample_t s;
  int unsigned    unpaired = seen_count[CNT_PD_UNPAIRED];
  begin_test(base_cfg(0));
  send(SAMPLE_MS, 9000 * NS);
  s = make_sample(SAMPLE_SM, 4000 * NS);
  s.pair_valid = 1'b1;
  s.pair = 48'(6000 * NS);
  put(s);
  wait_idle();
  check(pd_valid && last.path_delay == 48'(5000 * NS), "path delay not (pair + sm) / 2");

  // An sm without a pair after an ms
  send(SAMPLE_MS, 5000 * NS);
  s = make_sample(SAMPLE_SM, 2000 * NS);
  s.pair_valid = 1'b0;
  s.pair = 48'(6000 * NS);
  put(s);
  wait_idle();
  check(seen_count[CNT_PD_UNPAIRED] == unpaired + 1 && last.path_delay == 48'(5000 * NS),
        "sm without a pair used");

  // A negative pair, rounded towards minus infinity
  s = make_sample(SAMPLE_SM, 0);
  s.pair_valid = 1'b1;
  s.pair = -48'sd5;
  put(s);
  wait_idle();
  check(last.path_delay == -48'sd3, "(-5 + 0) >>> 1 is not -3");
  end_test("servo_pair_from_sample");
endtask

task automatic test_pd_filter();
  mfh_ts_cfg_t c = base_cfg(1);
  longint pd_true = 10_000 * NS;
  c.lock_count = 8'd2;
  c.unlock_thresh = '1;
  begin_test(c);
  acquire(pd_true);
  send(SAMPLE_MS, pd_true);
  send(SAMPLE_SM, pd_true + 30 * NS);
  check(last.path_delay == 48'(pd_true + 15 * NS), "sm in ACQUIRE not taken whole");
  send(SAMPLE_MS, pd_true + 15 * NS);
  check(state == SERVO_LOCKED, "not locked");
  send(SAMPLE_SM, pd_true + 47 * NS);
  check(last.path_delay == 48'(pd_true + 16 * NS), "sm in LOCKED not filtered by 2^-4");
  for (int block = 0; block < 6; block++) begin
    cfg.pd_shift = 4'(block * 3);
    for (int i = 0; i < 40; i++) begin
      longint offset = random_range(-50 * NS, 50 * NS);
      send(SAMPLE_MS, pd_true + offset + random_range(-NS, NS));
      send(SAMPLE_SM, pd_true - offset + random_range(-NS, NS));
    end
    pulse_timeout();
    check(state == SERVO_HOLDOVER, "no HOLDOVER");
    for (int i = 0; i < 10; i++) send(SAMPLE_SM, pd_true + random_range(-20 * NS, 20 * NS));
  end

  // Software mode is FREE_RUN, so samples are taken whole again
  set_enable(0);
  for (int i = 0; i < 20; i++) send(SAMPLE_SM, pd_true + random_range(-20 * NS, 20 * NS));
  end_test("servo_pd_filter");
endtask

task automatic test_outliers();
  mfh_ts_cfg_t c = base_cfg(0);
  int unsigned outliers = seen_count[CNT_PD_OUTLIER];
  int unsigned restarts = seen_count[CNT_PD_RESTART];
  c.pd_outlier = 32'(10 * NS);
  c.pd_restart = 8'd3;
  begin_test(c);
  settle_pd(5000 * NS, 0);
  send(SAMPLE_SM, 5000 * NS + 100 * NS);
  send(SAMPLE_SM, 5000 * NS + 100 * NS);
  check(last.path_delay == 48'(5000 * NS), "outlier changed the path delay");
  send(SAMPLE_SM, 5000 * NS + 4 * NS);
  check(last.path_delay == 48'(5000 * NS + 2 * NS), "accepted sample after outliers");
  send(SAMPLE_SM, 5000 * NS + 100 * NS);
  send(SAMPLE_SM, 5000 * NS + 100 * NS);
  check(seen_count[CNT_PD_RESTART] == restarts, "accepted sample did not clear the run");
  send(SAMPLE_SM, 5000 * NS + 100 * NS);
  check(seen_count[CNT_PD_OUTLIER] == outliers + 5, "outliers not counted");
  check(seen_count[CNT_PD_RESTART] == restarts + 1, "no restart at the third rejection");
  check(last.path_delay == 48'(5000 * NS + 50 * NS), "restart not at the raw sample");

  // The run starts again from 0 after a restart
  send(SAMPLE_SM, 5000 * NS + 300 * NS);
  send(SAMPLE_SM, 5000 * NS + 300 * NS);
  check(seen_count[CNT_PD_RESTART] == restarts + 1, "restart before three more rejections");
  send(SAMPLE_SM, 5000 * NS + 300 * NS);
  check(seen_count[CNT_PD_RESTART] == restarts + 2, "no restart at the third rejection after one");

  // Rejection off, then restart off and the run saturating at 255
  cfg.pd_outlier = 0;
  send(SAMPLE_SM, 5000 * NS + 2000 * NS);
  cfg.pd_outlier = 32'(10 * NS);
  cfg.pd_restart = 0;
  restarts = seen_count[CNT_PD_RESTART];
  for (int i = 0; i < 258; i++) send(SAMPLE_SM, 5000 * NS + 40_000 * NS);
  check(seen_count[CNT_PD_RESTART] == restarts, "restart with PD_RESTART 0");
  cfg.pd_restart = 8'd200;
  send(SAMPLE_SM, 5000 * NS + 40_000 * NS);
  check(seen_count[CNT_PD_RESTART] == restarts + 1, "saturated run past PD_RESTART");
  end_test("servo_outliers_restart");
endtask

task automatic test_first_step();
  longint offsets[$] = '{
      98304,
      -98304,
      0,
      1,
      -1,
      65536 * 64'd999_999_999 + 5,
      -65536 * 64'd1_200_000_000,
      65536 * 64'd2_100_000_000,
      -65536 * 64'd2_147_000_000,
      65536 * 64'd1_000_000_000,
      -65536 * 64'd1_000_000_000,
      65536 * 64'd2_000_000_000,
      -65536 * 64'd2_000_000_000,
      65536 * 64'd2_000_000_000 + 1,
      -65536 * 64'd1_000_000_000 - 1
  };
  int unsigned steps;
  begin_test(base_cfg(1));
  foreach (offsets[i]) begin
    reset_dut(base_cfg(1));
    settle_pd(5000 * NS, 0);
    steps = steps_seen;
    check(state == SERVO_FREE_RUN, "left FREE_RUN without an offset");
    send(SAMPLE_MS, 5000 * NS + offsets[i]);
    check(steps_seen == steps + 1 && state == SERVO_ACQUIRE && rate == 0,
          "first offset did not step");
    if (i == 0) begin
      check(
          step_last.sec == '1 && step_last.ns == 30'd999_999_998 &&
            step_last.frac == 32'h8000_0000 && !step_last.set,
          "-1.5 ns in floor form");
    end
  end

  // Offsets saturated to 48 bits both ways
  reset_dut(base_cfg(1));
  settle_pd(-(64'sd1 <<< 46), 0);
  send(SAMPLE_MS, (64'sd1 <<< 47) - 1);
  check(last.offset == 48'h7FFF_FFFF_FFFF, "offset not saturated high");
  reset_dut(base_cfg(1));
  settle_pd(64'sd1 <<< 46, 0);
  send(SAMPLE_MS, -(64'sd1 <<< 47));
  check(last.offset == 48'h8000_0000_0000, "offset not saturated low");
  end_test("servo_first_offset_step");
endtask

task automatic test_step_policy();
  mfh_ts_cfg_t c = base_cfg(1);
  int unsigned steps;
  int unsigned clamps = seen_count[CNT_OFFSET_CLAMP];
  c.step_en = 1'b1;
  begin_test(c);
  acquire(5000 * NS);
  steps = steps_seen;
  send(SAMPLE_MS, 5000 * NS + 2000 * NS);
  check(steps_seen == steps + 1, "offset over STEP_THRESH with STEP_EN did not step");
  send(SAMPLE_MS, 5000 * NS + 500 * NS);
  send(SAMPLE_MS, 5000 * NS + 65_536_000);
  check(steps_seen == steps + 1, "offset at or under STEP_THRESH stepped");
  cfg.step_en = 1'b0;
  send(SAMPLE_MS, 5000 * NS + 2000 * NS);
  send(SAMPLE_MS, 5000 * NS - 3000 * NS);
  send(SAMPLE_MS, 5000 * NS + 65_536_001);
  check(steps_seen == steps + 1, "offset over STEP_THRESH without STEP_EN stepped");
  check(seen_count[CNT_OFFSET_CLAMP] == clamps + 3, "clamped offsets not counted");
  end_test("servo_step_policy");
endtask

task automatic test_clamps();
  mfh_ts_cfg_t c = base_cfg(1);
  int unsigned hits = seen_count[CNT_RATE_CLAMP];
  c.rate_limit = 32'd1000;
  begin_test(c);
  acquire(5000 * NS);
  for (int i = 0; i < 20; i++) send(SAMPLE_MS, 5000 * NS + random_range(-100 * NS, 100 * NS));
  check(seen_count[CNT_RATE_CLAMP] > hits, "small limit never hit");
  check(rate <= 1000 && rate >= -1000, "rate over RATE_LIMIT");

  // Limit above the maximum, integral run into its clamp
  cfg.rate_limit = 32'h00FF_FFFF;
  for (int i = 0; i < 12; i++) send(SAMPLE_MS, 5000 * NS + 900 * NS);
  check(rate == -32'sd13_421_773, "rate not at -13,421,773");
  for (int i = 0; i < 12; i++) send(SAMPLE_MS, 5000 * NS - 900 * NS);
  check(rate == 32'sd13_421_773, "rate not at 13,421,773");

  // Limit 0, then the widest gains and shifts
  cfg.rate_limit = 0;
  send(SAMPLE_MS, 5000 * NS + 1);
  check(rate == 0, "rate not 0 with limit 0");
  cfg.rate_limit = RATE_W'(LIMIT_MAX);
  cfg.kp = '1;
  cfg.kp_shift = 6'd0;
  cfg.ki = '1;
  cfg.ki_shift = 6'd63;
  for (int i = 0; i < 10; i++) send(SAMPLE_MS, 5000 * NS + random_range(-1000 * NS, 1000 * NS));
  cfg.kp_shift = 6'd40;
  cfg.ki = '1;
  cfg.ki_shift = 6'd50;
  for (int i = 0; i < 10; i++) send(SAMPLE_MS, 5000 * NS + random_range(-1000 * NS, 1000 * NS));
  cfg.kp = 32'd1;
  cfg.kp_shift = 6'd0;
  cfg.ki = 32'd3;
  cfg.ki_shift = 6'd1;
  for (int i = 0; i < 10; i++) send(SAMPLE_MS, 5000 * NS + random_range(-5, 5));
  end_test("servo_rate_and_integral_clamps");
endtask

task automatic test_lock();
  begin_test(base_cfg(1));
  acquire(5000 * NS);
  for (int i = 0; i < 7; i++) begin
    send(SAMPLE_MS, 5000 * NS + NS / 2);
    tick(i);
  end
  check(state == SERVO_ACQUIRE, "locked before LOCK_COUNT offsets");
  send(SAMPLE_MS, 5000 * NS - NS / 2);
  check(state == SERVO_LOCKED, "not locked after LOCK_COUNT offsets");
  send(SAMPLE_MS, 5000 * NS + 262_144);
  check(state == SERVO_LOCKED, "unlocked at UNLOCK_THRESH");
  send(SAMPLE_MS, 5000 * NS - 262_145);
  check(state == SERVO_ACQUIRE, "still locked over UNLOCK_THRESH");
  for (int i = 0; i < 5; i++) send(SAMPLE_MS, 5000 * NS + NS / 4);
  send(SAMPLE_MS, 5000 * NS + 65_536);
  for (int i = 0; i < 7; i++) send(SAMPLE_MS, 5000 * NS + NS / 4);
  check(state == SERVO_ACQUIRE, "offset at LOCK_THRESH did not clear the run");
  send(SAMPLE_MS, 5000 * NS);
  check(state == SERVO_LOCKED, "not locked after a new run");
  send(SAMPLE_MS, 5000 * NS + 10 * NS);
  cfg.lock_count = 0;
  send(SAMPLE_MS, 5000 * NS);
  check(state == SERVO_LOCKED, "LOCK_COUNT 0 does not lock on one offset");
  end_test("servo_lock_unlock");
endtask

task automatic test_holdover();
  mfh_ts_cfg_t c = base_cfg(1);
  c.lock_count = 8'd1;
  begin_test(c);
  pulse_timeout();
  check(state == SERVO_FREE_RUN, "timeout in FREE_RUN changed the state");
  acquire(5000 * NS);
  send(SAMPLE_MS, 5000 * NS + NS / 2);
  send(SAMPLE_MS, 5000 * NS + NS / 4);
  check(state == SERVO_LOCKED, "not locked");
  pulse_timeout();
  check(state == SERVO_HOLDOVER && rate == RATE_W'(m_integral), "timeout in LOCKED");
  pulse_timeout();
  check(state == SERVO_HOLDOVER, "second timeout");
  send(SAMPLE_MS, 5000 * NS + NS / 4);
  check(state == SERVO_LOCKED, "HOLDOVER did not return through ACQUIRE");
  cfg.lock_count = 8'd8;
  send(SAMPLE_MS, 5000 * NS + 20 * NS);
  check(state == SERVO_ACQUIRE, "not back in ACQUIRE");
  pulse_timeout();
  check(state == SERVO_HOLDOVER, "timeout in ACQUIRE");
  set_enable(0);
  pulse_timeout();
  check(state == SERVO_FREE_RUN, "timeout in software mode");
  end_test("servo_holdover");
endtask

task automatic test_software_mode();
  mfh_ts_cfg_t c = base_cfg(1);
  logic signed [RATE_W-1:0] held;
  int unsigned steps;
  c.lock_count = 8'd1;
  begin_test(c);
  acquire(5000 * NS);
  send(SAMPLE_MS, 5000 * NS + 3 * NS);
  send(SAMPLE_MS, 5000 * NS + NS / 2);
  held = rate;
  check(held != 0 && state == SERVO_LOCKED, "servo not running before software mode");
  set_enable(0);
  check(state == SERVO_FREE_RUN && rate == held, "disable changed the rate or kept the state");
  steps = steps_seen;
  send(SAMPLE_MS, 5000 * NS + 3000 * NS);
  check(last.offset_valid && last.offset == 48'(3000 * NS), "offset not reported in software mode");
  send(SAMPLE_SM, 5000 * NS - 2000 * NS);
  send(SAMPLE_MS, 5000 * NS - 50 * NS);
  put(make_far(SAMPLE_MS, -64'sd1_700_000_000, 5));
  wait_idle();
  check(steps_seen == steps && rate == held, "software mode stepped or changed the rate");
  write_rate(20_000_000);
  check(rate == 32'sd13_421_773, "RATE write not clamped");
  write_rate(-20_000_000);
  check(rate == -32'sd13_421_773, "negative RATE write not clamped");
  write_rate(-5);
  check(rate == -32'sd5, "RATE write");

  // Re-enable starts from the rate, in FREE_RUN, and steps on the next offset
  set_enable(1);
  check(state == SERVO_FREE_RUN && m_integral == -5, "re-enable");
  send(SAMPLE_MS, 5000 * NS + 7 * NS);
  check(steps_seen == steps + 1 && state == SERVO_ACQUIRE, "no step after re-enable");
  send(SAMPLE_MS, 5000 * NS + 7 * NS);

  // SERVO_EN cleared while a sample is processed: the sample acts enabled
  put(make_sample(SAMPLE_MS, 5000 * NS + 2 * NS));
  tick(4);
  cfg.servo_en = 1'b0;
  wait_idle();
  check(state == SERVO_FREE_RUN, "state not FREE_RUN with SERVO_EN clear");
  end_test("servo_software_mode");
endtask

// SERVO_EN cleared at points through a sample's processing. The sample acts
// as an enabled servo in the state it found, and FREE_RUN follows it.
task automatic test_enable_mid_sample();
  mfh_ts_cfg_t c = base_cfg(1);
  c.step_en = 1'b1;
  begin_test(c);
  for (int delay = 1; delay < 48; delay += 3) begin
    int unsigned steps;
    logic signed [RATE_W-1:0] rate_before;
    cfg.servo_en = 1'b1;
    tick(2);
    acquire(5000 * NS);
    send(SAMPLE_MS, 5000 * NS + 2 * NS);
    check(state == SERVO_ACQUIRE, "not in ACQUIRE before the clear");
    steps  = steps_seen;
    rate_before = rate;
    put(make_sample(SAMPLE_MS, 5000 * NS - 19_661));
    tick(delay);
    cfg.servo_en = 1'b0;
    wait_idle();
    check(steps_seen == steps, $sformatf("PHC stepped, SERVO_EN cleared %0d cycles in", delay));
    check(rate != rate_before, $sformatf("no PI update, SERVO_EN cleared %0d cycles in", delay));
    check(state == SERVO_FREE_RUN, "not FREE_RUN after the sample");
  end

  // Cleared and set again within one sample: the sample acts, then the
  // servo starts again from its rate
  for (int delay = 2; delay < 40; delay += 7) begin
    int unsigned steps;
    cfg.servo_en = 1'b1;
    tick(2);
    acquire(5000 * NS);
    send(SAMPLE_MS, 5000 * NS + 2 * NS);
    steps = steps_seen;
    put(make_sample(SAMPLE_MS, 5000 * NS + 3 * NS));
    tick(delay);
    cfg.servo_en = 1'b0;
    tick(3);
    cfg.servo_en = 1'b1;
    wait_idle();
    check(steps_seen == steps, "PHC stepped with SERVO_EN cleared and set within the sample");
    check(state == SERVO_FREE_RUN && m_integral == m_rate && rate != 0, "no restart after the sample");
    send(SAMPLE_MS, 5000 * NS + 3 * NS);
    check(steps_seen == steps + 1, "no step after the restart");
  end
  end_test("servo_enable_mid_sample");
endtask

task automatic test_far_start();
  mfh_ts_cfg_t c = base_cfg(1);
  int unsigned far = seen_count[CNT_FAR_SAMPLE];
  int unsigned steps;
  c.lock_count = 8'd1;
  begin_test(c);
  steps = steps_seen;
  put(make_far(SAMPLE_MS, -64'sd1_700_000_000, 123));
  wait_idle();
  check(
      steps_seen == steps + 1 && step_last.sec == 48'd1_699_999_999 &&
        step_last.ns == 30'd999_999_877 && step_last.frac == 0,
      "far start, positive ns");
  put(make_far(SAMPLE_MS, -64'sd1_700_000_000, -123));
  wait_idle();
  check(step_last.sec == 48'd1_700_000_000 && step_last.ns == 30'd123, "far start, negative ns");
  put(make_far(SAMPLE_MS, 5, 0));
  wait_idle();
  check(step_last.sec == -48'sd5 && step_last.ns == 0, "far start, PHC ahead");
  put(make_far(SAMPLE_MS, 5, 500));
  wait_idle();
  check(step_last.sec == -48'sd6 && step_last.ns == 30'd999_999_500, "far start, ahead with ns");
  check(state == SERVO_FREE_RUN && rate == 0 && !last.offset_valid && last.ms_far,
        "after far start");

  // From LOCKED, and a far sm
  acquire(5000 * NS);
  send(SAMPLE_MS, 5000 * NS + NS / 2);
  check(state == SERVO_LOCKED && rate != 0, "not locked");
  put(make_far(SAMPLE_MS, 1, -999_999_999));
  wait_idle();
  check(state == SERVO_FREE_RUN && rate == 0 && m_integral == 0, "far start from LOCKED");
  put(make_far(SAMPLE_SM, 2, 7));
  wait_idle();
  check(last.sm_far && last.path_delay == 48'(5000 * NS), "far sm changed the path delay");
  check(seen_count[CNT_FAR_SAMPLE] == far + 6, "far samples not counted");
  end_test("servo_far_start");
endtask

task automatic test_epoch();
  mfh_ts_sample_t s;
  int unsigned gone = discarded;
  int unsigned unpaired;
  int unsigned steps;
  begin_test(base_cfg(1));
  s = make_sample(SAMPLE_MS, 5000 * NS);
  s.epoch = epoch + EPOCH_W'(1);
  put(s);
  wait_idle();
  check(discarded == gone + 1, "sample of another epoch used");

  // The first step makes the two samples queued behind it stale
  settle_pd(5000 * NS, 0);
  put(make_sample(SAMPLE_MS, 5000 * NS + 30 * NS));
  put(make_sample(SAMPLE_MS, 5000 * NS + 40 * NS));
  put(make_sample(SAMPLE_SM, 5000 * NS - 40 * NS));
  wait_idle();
  check(discarded == gone + 3, "queued samples from before the step used");

  // The exchange drops the latest ms at a step, so the next sm has no pair
  set_enable(0);
  send(SAMPLE_MS, 5000 * NS);
  software_step();
  unpaired = seen_count[CNT_PD_UNPAIRED];
  send(SAMPLE_SM, 5000 * NS);
  check(seen_count[CNT_PD_UNPAIRED] == unpaired + 1 && last.path_delay == 48'(5000 * NS),
        "sm without a pair used");

  // A step during a sample's processing drops it when it ends, also one
  // that would step the PHC
  gone = discarded;
  put(make_sample(SAMPLE_MS, 5000 * NS));
  tick(3);
  software_step();
  wait_idle();
  check(discarded == gone + 1, "ms from before a step used");
  set_enable(1);
  steps = steps_seen;
  put(make_sample(SAMPLE_MS, 5000 * NS + 10 * NS));
  tick(3);
  software_step();
  wait_idle();
  check(discarded == gone + 2 && steps_seen == steps && state == SERVO_FREE_RUN,
        "offset from before a step used");
  send(SAMPLE_MS, 5000 * NS + 10 * NS);
  check(steps_seen == steps + 1 && state == SERVO_ACQUIRE, "no step after the dropped sample");
  end_test("servo_epoch_discard");
endtask

task automatic test_overrun();
  int unsigned drops = seen_count[CNT_SAMPLE_OVERRUN];
  begin_test(base_cfg(0));
  settle_pd(5000 * NS, 0);
  for (int i = 0; i < 5; i++)
    put(make_sample((i % 2 == 1) ? SAMPLE_SM : SAMPLE_MS, 5000 * NS + longint'(i)));
  wait_idle();
  check(seen_count[CNT_SAMPLE_OVERRUN] == drops + 2, "five samples in a row, two not dropped");
  for (int i = 0; i < 3; i++) put(make_sample(SAMPLE_MS, 5000 * NS + longint'(i)));
  wait_idle();
  check(seen_count[CNT_SAMPLE_OVERRUN] == drops + 2, "three samples in a row, one dropped");
  for (int i = 0; i < 4; i++) put(make_sample(SAMPLE_SM, 5000 * NS + longint'(i)));
  tick(1);
  for (int i = 0; i < 3; i++) put(make_sample(SAMPLE_MS, 5000 * NS + longint'(i)));
  wait_idle();
  check(seen_count[CNT_SAMPLE_OVERRUN] >= drops + 3, "burst of four not dropped");
  end_test("servo_queue_overrun");
endtask

// Inputs held high through a sample's processing meet its last cycle: a
// Sync timeout acts after the sample, and a RATE write wins over its rate
task automatic test_same_cycle();
  mfh_ts_cfg_t c = base_cfg(1);
  c.lock_count = 8'd1;
  begin_test(c);
  acquire(5000 * NS);
  send(SAMPLE_MS, 5000 * NS + NS / 2);
  check(state == SERVO_LOCKED, "not locked");
  sync_timeout = 1'b1;
  put(make_sample(SAMPLE_MS, 5000 * NS + NS / 4));
  tick(40);
  sync_timeout = 1'b0;
  tick(2);
  check(state == SERVO_HOLDOVER && rate == RATE_W'(m_integral) && m_integral != 0,
        "timeout in the sample's last cycle did not act after it");
  put(make_sample(SAMPLE_MS, 5000 * NS + NS / 4));
  tick(12);
  cfg.servo_en = 1'b0;
  rate_write   = 1'b1;
  rate_wdata   = 32'd777;
  tick(40);
  rate_write = 1'b0;
  tick(2);
  check(rate == 32'sd777, "sample's rate won over a RATE write");
  end_test("servo_same_cycle_order");
endtask

task automatic test_reset_mid_traffic();
  int unsigned done;
  begin_test(base_cfg(1));
  acquire(5000 * NS);
  send(SAMPLE_MS, 5000 * NS + 2 * NS);
  for (int i = 0; i < 3; i++) put(make_sample(SAMPLE_MS, 5000 * NS + longint'(i)));
  tick(4);
  reset_dut(base_cfg(1));
  check(state == SERVO_FREE_RUN && rate == 0 && !pd_valid, "state after reset");
  done = finished;
  put(make_sample(SAMPLE_MS, 5000 * NS));
  wait_idle();
  check(finished == done + 1, "sample in the first cycle after reset");
  tick(100);
  check(finished == done + 1, "samples from before the reset came out");
  end_test("servo_reset_mid_traffic");
endtask

// Random samples, gaps and configuration, with the idle-time inputs
task automatic test_random(int samples);
  longint pd_true = 0;
  longint offset_true = 0;
  int unsigned locks = 0;
  begin_test(base_cfg(1));
  for (int n = 0; n < samples; n++) begin
    int pick = $urandom_range(0, 99);
    longint offset;
    mfh_ts_sample_t s;
    if ($urandom_range(0, 99) < 8) begin
      // Idle-time inputs and configuration
      wait_idle();
      unique case ($urandom_range(
          0, 6
      ))
        0: pulse_timeout();
        1: software_step();
        2: set_enable(!cfg.servo_en);
        3: if (!cfg.servo_en) write_rate(random_range(-20_000_000, 20_000_000));
        4: begin
          cfg.kp = $urandom();
          cfg.kp_shift = 6'($urandom_range(20, 63));
          cfg.ki = $urandom();
          cfg.ki_shift = 6'($urandom_range(24, 63));
          cfg.rate_limit = ($urandom_range(0, 3) == 0) ? 32'($urandom_range(0, 5000)) :
              32'($urandom_range(0, 32'h00FF_FFFF));
        end
        5: begin
          cfg.step_en = 1'($urandom_range(0, 1));
          cfg.step_thresh = ($urandom_range(0, 3) != 0) ? 32'd65_536_000 : $urandom();
          cfg.lock_thresh = 32'($urandom_range(0, 4 * 65536));
          cfg.unlock_thresh = cfg.lock_thresh + 32'($urandom_range(0, 16 * 65536));
          cfg.lock_count = 8'($urandom_range(0, 10));
          cfg.asymmetry = 32'(random_range(-20 * NS, 20 * NS));
        end
        default: begin
          cfg.pd_shift = 4'($urandom_range(0, 15));
          cfg.pd_outlier = ($urandom_range(0, 1) == 1) ? 0 : $urandom_range(0, 100 * 65536);
          cfg.pd_restart = 8'($urandom_range(0, 5));
          pd_true = random_range(0, 50_000 * NS);
        end
      endcase
    end

    // The true offset halves from sample to sample with under a ns of noise,
    // as a loop that converges would, so that the servo locks, and jumps now
    // and then, some way off or to the 48-bit ends. The asymmetry is split
    // between the two directions.
    if (pick < 97) offset_true = (offset_true >>> 1) + random_range(-NS / 4, NS / 4);
    else if (pick < 98) offset_true = random_range(-5000 * NS, 5000 * NS);
    else if (pick < 99) offset_true = random_range(-64'sd1 <<< 46, 64'sd1 <<< 46);
    else offset_true = random_range(-(64'sd1 <<< 47), (64'sd1 <<< 47) - 1);
    offset = offset_true + longint'($signed(cfg.asymmetry));
    if ($urandom_range(0, 1) == 1) s = make_sample(SAMPLE_MS, pd_true + offset);
    else s = make_sample(SAMPLE_SM, pd_true - offset);
    if ($urandom_range(0, 99) < 3)
      s = make_far(s.kind, random_long(), $urandom_range(0, 1_999_999_998) - 999_999_999);
    if ($urandom_range(0, 99) < 3) s.epoch = s.epoch + EPOCH_W'($urandom_range(1, 3));
    put(s);
    if ($urandom_range(0, 9) == 0) tick($urandom_range(0, 3));
    else tick($urandom_range(20, 70));
    if (state == SERVO_LOCKED) locks++;
  end
  check(locks > samples / 50, $sformatf("locked after only %0d of %0d samples", locks, samples));
  end_test("servo_random");
endtask

// Every counter of the servo counted at least once over the run, and no other
task automatic test_counters();
  string missing = "";
  test_errors = errors;
  for (int c = 0; c < TS_COUNTERS; c++) begin
    if (OWNED[c] && seen_count[c] == 0) missing = {missing, " ", counter_name(c)};
    if (!OWNED[c] && seen_count[c] != 0) error($sformatf("%s counted", counter_name(c)));
  end
  if (missing != "") error({"never counted:", missing});
  test_result("servo_counters", count_failure(errors - test_errors));
endtask

// RUN
initial begin
  void'($urandom(SEED));
  cfg = base_cfg(0);
  sample = '0;
  model_reset();
  test_reset_values();
  test_first_path_delay();
  test_pair_from_sample();
  test_pd_filter();
  test_outliers();
  test_first_step();
  test_step_policy();
  test_clamps();
  test_lock();
  test_holdover();
  test_software_mode();
  test_enable_mid_sample();
  test_far_start();
  test_epoch();
  test_overrun();
  test_same_cycle();
  test_reset_mid_traffic();
  test_random(4000);
  test_counters();
  print_totals();
  $finish;
end

initial begin
  repeat (int'(WATCHDOG_CYCLES)) @(posedge clk);
  $display("FAIL servo_watchdog cycle limit reached");
  print_totals(1);
  $fatal(1, "watchdog");
end
