// COMMON STEPS

// One closed-loop set-up
typedef struct {
  longint ppb;
  longint link_ms_ns;
  longint link_sm_ns;
  bit two_step;
  bit vlan;
  longint offset_ns;  // PHC minus master after the SET, 0 for no SET
  longint start_rate;  // slave rate before the servo starts
  longint noise_ps;
  longint residence_ns;
  int dreq_interval;
  longint master_start_sec;
  longint master_start_ns;
  bit servo_en;
} loop_opts_t;

function loop_opts_t loop_defaults();
  loop_opts_t o;
  o.ppb = 0;
  o.link_ms_ns = 500;
  o.link_sm_ns = 500;
  o.two_step = 0;
  o.vlan = 0;
  o.offset_ns = 2000;
  o.start_rate = 0;
  o.noise_ps = 250;
  o.residence_ns = 0;
  o.dreq_interval = 4096;
  o.master_start_sec = 10;
  o.master_start_ns = 123_456_789;
  o.servo_en = 1;
  return o;
endfunction

// Reset, programming, the PHC near the master and the servo started
task loop_start(loop_opts_t o);
  longint asym;
  master.ppb = o.ppb;
  master.two_step = o.two_step;
  master.vlan = o.vlan;
  master.noise_ticks = longint'(ps_ticks(o.noise_ps));
  master.residence_max = o.residence_ns * 65536;
  master.start = wide_t'(o.master_start_sec) * TICKS_SEC + ns_ticks(o.master_start_ns);
  link_ms = ns_ticks(o.link_ms_ns) + ps_ticks(317);
  link_sm = ns_ticks(o.link_sm_ns) + ps_ticks(317);
  asym = (o.link_ms_ns - o.link_sm_ns) * 65536 / 2;
  apply_reset();
  program_core(o.dreq_interval, asym);
  if (o.start_rate != 0) wr(A_RATE, 32'(o.start_rate));
  if (o.offset_ns != 0) set_phc_near_master(ns_ticks(o.offset_ns));
  wr(A_CTRL,
     (o.servo_en ? CTRL_SERVO_EN | CTRL_STEP_EN : 0) | CTRL_DREQ_EN | (o.vlan ? CTRL_VLAN_EN : 0));
  start_master();
  dreq_timing_check = 1;
  $display(
      "INFO %s master %0d ppb, link %0d/%0d ns, %s, %s, PHC offset %0d ns, start rate %0d, noise %0d ps",
      test_name, o.ppb, o.link_ms_ns, o.link_sm_ns, o.two_step ? "two-step" : "one-step",
      o.vlan ? "tagged" : "untagged", o.offset_ns, o.start_rate, o.noise_ps);
endtask

// Path delay of the link in 2^-16 ns as the master's clock measures it
function longint link_pd(loop_opts_t o);
  wide_t d;
  d = ((link_ms + link_sm) >>> 1);
  d = d + floor_div(d * wide_t'(o.ppb), wide_t'(PPB));
  return longint'(d >>> 16);
endfunction

// Every filtered path delay formed from cycle from on must be near the link's
function void check_pd_from(loop_opts_t o, int from, string what);
  longint want;
  int n;
  want = link_pd(o);
  n = 0;
  foreach (model.samples[i]) begin
    ts_sample s;
    s = model.samples[i];
    if (s.cycle < from || s.kind != SAMPLE_SM || !s.used) continue;
    n++;
    if (abs_l(s.pd_after - want) > 65536)
      bench_error($sformatf(
                  "%s: path delay %0d/65536 ns in cycle %0d, link %0d/65536 ns",
                  what,
                  s.pd_after,
                  s.cycle,
                  want
                  ));
  end
  if (n == 0) bench_error($sformatf("%s: no path delay formed after cycle %0d", what, from));
  $display("INFO %s %s: %0d path delays checked against %0d/65536 ns", test_name, what, n, want);
endfunction

function void check_lock_within(int syncs);
  int limit;
  if (sync_cycles.size() < syncs) begin
    bench_error($sformatf("only %0d Syncs reached the core", sync_cycles.size()));
    return;
  end
  limit = sync_cycles[syncs-1] + SETTLE;
  if (lock_cycle < 0 || lock_cycle > limit)
    bench_error($sformatf(
                "LOCKED in cycle %0d, Sync %0d arrived in cycle %0d",
                lock_cycle,
                syncs,
                sync_cycles[syncs-1]
                ));
  else
    $display(
        "INFO %s LOCKED in cycle %0d, %0d cycles after the first Sync",
        test_name,
        lock_cycle,
        lock_cycle - sync_cycles[0]
    );
endfunction

// Time error target: LOCKED within 64 Syncs, under 1 ns from the 128th on
task closed_loop(loop_opts_t o, int syncs = 150);
  loop_start(o);
  sync_index_from = 128;
  run_syncs(syncs);
  check_lock_within(64);
  if (te_checked == 0) bench_error("time error never measured");
  if (o.offset_ns != 0 && model.stat_steps == 0) bench_error("no first step");
endtask

// TESTS

// RX and TX timestamps at rates 0 and the clamp, tagged and untagged
task t_timestamps();
  loop_opts_t o;
  o = loop_defaults();
  o.noise_ps = 0;
  o.dreq_interval = 2048;
  o.servo_en = 0;
  master.sync_interval = 2048;
  master.resp_delay = 100;
  other_before_sync_pct = 60;
  other_drop_pct = 50;
  other_bad_pct = 40;
  loop_start(o);
  for (int k = 0; k < 4; k++) begin
    logic [31:0] r;
    r = k == 0 ? 32'd0 : k == 1 ? 32'(RATE_LIMIT_MAX) : k == 2 ? -32'(RATE_LIMIT_MAX) : 32'd671089;
    master.vlan = (k % 2 == 1);
    wr(A_CTRL, CTRL_DREQ_EN | (master.vlan ? CTRL_VLAN_EN : 0));
    wr(A_RATE, r);
    run_syncs(master.syncs_sent + 40);
  end
  if (other_dropped == 0 || other_bad == 0)
    bench_error("no frame dropped or marked bad before a Sync");
  if (ts_rx_checked < 120 || ts_tx_checked < 100)
    bench_error($sformatf("only %0d RX and %0d TX timestamps checked", ts_rx_checked, ts_tx_checked
                ));
endtask

task t_lock_p50_short_ahead();
  loop_opts_t o;
  o = loop_defaults();
  o.ppb = 50_000;
  o.offset_ns = 2000;
  closed_loop(o);
endtask

task t_lock_m50_short_behind();
  loop_opts_t o;
  o = loop_defaults();
  o.ppb = -50_000;
  o.offset_ns = -2000;
  o.two_step = 1;
  o.vlan = 1;
  closed_loop(o);
endtask

task t_lock_p50_long_behind();
  loop_opts_t o;
  o = loop_defaults();
  o.ppb = 50_000;
  o.link_ms_ns = 50_000;
  o.link_sm_ns = 50_000;
  o.offset_ns = -3000;
  o.two_step = 1;
  o.residence_ns = 100;
  o.dreq_interval = 33_000;
  closed_loop(o);
endtask

task t_lock_m50_long_ahead();
  loop_opts_t o;
  o = loop_defaults();
  o.ppb = -50_000;
  o.link_ms_ns = 50_000;
  o.link_sm_ns = 50_000;
  o.offset_ns = 3000;
  o.vlan = 1;
  o.dreq_interval = 33_000;
  closed_loop(o);
endtask

// Asymmetric link with its asymmetry programmed, the slave's own frequency off
task t_lock_asym_ahead();
  loop_opts_t o;
  o = loop_defaults();
  o.link_ms_ns = 12_000;
  o.link_sm_ns = 8_000;
  o.offset_ns = 1500;
  o.start_rate = 402_653;  // +30 ppm
  o.dreq_interval = 9000;
  closed_loop(o);
endtask

task t_lock_asym_behind();
  loop_opts_t o;
  o = loop_defaults();
  o.link_ms_ns = 12_000;
  o.link_sm_ns = 8_000;
  o.offset_ns = -1500;
  o.start_rate = -402_653;
  o.two_step = 1;
  o.dreq_interval = 9000;
  closed_loop(o);
endtask

// PHC at 0 after reset, master at a TAI time, no SET
task t_power_up_far();
  loop_opts_t o;
  o = loop_defaults();
  o.ppb = -50_000;
  o.link_ms_ns = 2000;
  o.link_sm_ns = 2000;
  o.offset_ns = 0;
  o.master_start_sec = 1_700_000_000;
  closed_loop(o);
  if (model.counters[CNT_FAR_SAMPLE] == 0) bench_error("no far sample seen");
endtask

// First step with a 10 us link, path delay checked after it
// Delay_Reqs trail each Sync by lag cycles from the second Sync on. On a 3 us
// link the Delay_Resp then comes back before the next Sync, so a step between
// a Sync and its Delay_Req leaves the next sm with only a stale ms to pair with.
task trail_syncs(int lag);
  while (master.syncs_sent < 1) @(negedge vif.clk);
  master.next_sync = master.next_sync + CYC_TICKS * (master.sync_interval - lag);
endtask

function loop_opts_t step_link_opts();
  loop_opts_t o;
  o = loop_defaults();
  o.link_ms_ns = 3000;
  o.link_sm_ns = 3000;
  return o;
endfunction

// First step between a Sync and its Delay_Req, path delay checked after it
task t_first_step_pd();
  loop_opts_t o;
  int step_cycle;
  longint unpaired;
  o = step_link_opts();
  o.offset_ns = -4000;
  loop_start(o);
  trail_syncs(1000);
  unpaired = model.counters[CNT_PD_UNPAIRED];
  while (model.stat_steps == 0 && master.syncs_sent < 40) run_syncs(master.syncs_sent + 1);
  step_cycle = vif.cyc;
  run_syncs(master.syncs_sent + 40);
  if (model.counters[CNT_PD_UNPAIRED] == unpaired)
    bench_error("no sm came after the first step without a fresh ms");
  check_pd_from(o, step_cycle, "after the first step");
endtask

// Software ADJUST of the locked PHC between a Sync and its Delay_Req, path
// delay checked after each
task t_adjust_locked();
  loop_opts_t o;
  longint amounts[3] = '{4000, -4000, 250_000};
  o = step_link_opts();
  o.ppb = 20_000;
  o.offset_ns = 1000;
  loop_start(o);
  trail_syncs(1000);
  run_syncs(60);
  if (model.state != SERVO_LOCKED) bench_error("not LOCKED before the first ADJUST");
  foreach (amounts[k]) begin
    mfh_ts_step_t a;
    int from;
    int syncs;
    longint unpaired;
    a = step_of_units(wide_t'(amounts[k]) <<< 32);
    wr(A_STEP_SEC_LO, a.sec[31:0]);
    wr(A_STEP_SEC_HI, {16'h0, a.sec[47:32]});
    wr(A_STEP_NS, {2'b0, a.ns});
    wr(A_STEP_FRAC, a.frac);
    unpaired = model.counters[CNT_PD_UNPAIRED];
    syncs = model.syncs_taken;
    while (model.syncs_taken == syncs) @(negedge vif.clk);
    wait_cycles(150);
    wr(A_CMD, CMD_ADJUST);
    from = vif.cyc;
    run_syncs(master.syncs_sent + 35);
    if (model.counters[CNT_PD_UNPAIRED] == unpaired)
      bench_error($sformatf("no sm came after ADJUST %0d ns without a fresh ms", amounts[k]));
    check_pd_from(o, from, $sformatf("after ADJUST %0d ns", amounts[k]));
    if (model.state != SERVO_LOCKED)
      bench_error($sformatf("not LOCKED again after ADJUST %0d ns", amounts[k]));
  end
endtask

// Holdover on lost Syncs and return from it
task t_holdover();
  loop_opts_t o;
  o = loop_defaults();
  o.ppb = 50_000;
  loop_start(o);
  run_syncs(60);
  if (model.state != SERVO_LOCKED) bench_error("not LOCKED before the Syncs stop");
  master.sending = 0;
  wait_cycles(5 * master.sync_interval);
  readback();
  if (model.state != SERVO_HOLDOVER) bench_error("no HOLDOVER after the Syncs stopped");
  if (vif.rate_o !== RATE_W'(model.integral) || model.integral == 0)
    bench_error($sformatf(
                "rate_o %0d in HOLDOVER, integral %0d", $signed(vif.rate_o), model.integral));
  if (vif.lock_o !== 1'b0) bench_error("lock_o high in HOLDOVER");
  start_master();
  run_syncs(master.syncs_sent + 30);
  if (model.state != SERVO_LOCKED) bench_error("not LOCKED again after HOLDOVER");
  if (model.counters[CNT_SYNC_TIMEOUT] != 1)
    bench_error($sformatf("%0d Sync timeouts, expected 1", model.counters[CNT_SYNC_TIMEOUT]));
endtask

// Software mode: software reads offsets and steers RATE, then hands back
task t_software_mode();
  loop_opts_t o;
  longint integral;
  int steps_before;
  o = loop_defaults();
  o.ppb = 50_000;
  o.offset_ns = 40;
  o.servo_en = 0;
  loop_start(o);
  integral = 0;
  while (master.syncs_sent < 80) begin
    logic [31:0] lo, hi, flags;
    longint off;
    bit hit;
    int seen;
    seen = model.stat_offsets;
    while (model.stat_offsets == seen) @(negedge vif.clk);
    readback();
    rd(A_SAMPLE_FLAGS, flags);
    rd(A_OFFSET, lo);
    rd(A_OFFSET + 4, hi);
    if (!flags[2]) continue;
    off = longint'($signed({hi[15:0], lo}));
    // software's own loop with the recommended gains
    integral = model.clamp(integral - 2 * off, hit);
    wr(A_RATE, 32'(integral - 8 * off));
  end
  if (abs_l(longint'(model.last.offset)) > 65536)
    bench_error($sformatf(
                "software loop left an offset of %0d/65536 ns", longint'($signed(model.last.offset))
                ));

  // RATE is refused while the servo runs, and clamped in software mode
  wait_quiet(400);
  wr(A_CTRL, CTRL_SERVO_EN | CTRL_DREQ_EN);
  wr(A_RATE, 32'd1000, 1);
  wr(A_CTRL, CTRL_DREQ_EN);
  wr(A_RATE, 32'h7FFF_FFFF);
  wait_cycles(SETTLE + 10);
  if (vif.rate_o !== RATE_W'(model.lim())) bench_error("RATE above the limit not clamped");
  wr(A_RATE, 32'(integral));
  wr(A_CTRL, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN);
  steps_before = model.stat_steps;
  run_syncs(master.syncs_sent + 40);
  if (model.stat_steps == steps_before) bench_error("no step after the servo was enabled again");
  if (model.state != SERVO_LOCKED) bench_error("not LOCKED after the servo was enabled again");
endtask

task run_test(string name);
  case (name)
    "ts_timestamps": begin
      max_cycles = 500_000;
      t_timestamps();
    end
    "ts_lock_p50_short_ahead": begin
      max_cycles = 800_000;
      t_lock_p50_short_ahead();
    end
    "ts_lock_m50_short_behind": begin
      max_cycles = 800_000;
      t_lock_m50_short_behind();
    end
    "ts_lock_p50_long_behind": begin
      max_cycles = 800_000;
      t_lock_p50_long_behind();
    end
    "ts_lock_m50_long_ahead", "ts_lock_m50_long_ahead_seed13": begin
      max_cycles = 800_000;
      t_lock_m50_long_ahead();
    end
    "ts_lock_asym_ahead": begin
      max_cycles = 800_000;
      t_lock_asym_ahead();
    end
    "ts_lock_asym_behind": begin
      max_cycles = 800_000;
      t_lock_asym_behind();
    end
    "ts_power_up_far": begin
      max_cycles = 800_000;
      t_power_up_far();
    end
    "ts_first_step_pd": begin
      max_cycles = 600_000;
      t_first_step_pd();
    end
    "ts_adjust_locked": begin
      max_cycles = 1_000_000;
      t_adjust_locked();
    end
    "ts_holdover": begin
      max_cycles = 700_000;
      t_holdover();
    end
    "ts_software_mode": begin
      max_cycles = 800_000;
      t_software_mode();
    end
    default: begin
`ifdef TS_ERR_DISPATCH
      `TS_ERR_DISPATCH(name)
`else
      bench_error($sformatf("no test named %s", name));
`endif
    end
  endcase
endtask
