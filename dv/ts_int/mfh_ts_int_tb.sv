// Time-sync core driving the fronthaul scheduler's time input, checked against both models.
`timescale 1ns / 1ps
module mfh_ts_int_tb;
  import mfh_pkg::*;
  import mfh_ts_pkg::*;
  import mfh_top_tb_cfg_pkg::*;
  import mfh_top_tb_model_pkg::*;
  import mfh_top_tb_frame_pkg::*;
  import mfh_top_tb_ul_model_pkg::*;
  import mfh_top_tb_env_pkg::*;
  import mfh_ts_tb_frame_pkg::*;
  import mfh_ts_tb_model_pkg::*;
  import mfh_ts_tb_env_pkg::*;

  localparam int MODEL_LAG = 16384;  // cycles the scheduler model runs behind the block
  localparam int LOOK_BITS = 6;
  localparam int LOOK_MASK = (1 << LOOK_BITS) - 1;
  localparam int RELATION_SPAN = 10;  // TIME_NS_LATENCY plus the scheduler's TIME_LATENCY
  localparam longint unsigned NS_PER_SECOND = 64'd1_000_000_000;
  localparam int S_RST_SYNC_MAX = 4;  // cycles the core takes to see s_axis_rst_ni change, at most
  localparam int CLOSE_MAX = S_RST_SYNC_MAX + 3;  // a cut frame's close with tready high, at most

  mfh_top_tb_if tb ();
  mfh_ts_tb_if tsif ();
  tb_env env;
  ts_env tenv;

  logic ts_s_tready;
  mfh_ts_bus_t time_bus;
  logic [TIME_NS_W-1:0] time_ns;
  logic time_step;
  logic [RATE_W-1:0] rate;
  bit reset_alone;  // the scheduler's reset leaves the core running
  bit ul_on;  // the scheduler sends uplink frames through the core

  // DESIGNS
  mfh_top sched (
      .clk_i          (tb.clk),
      .rst_ni         (tb.rst_ni),
      .time_ns_i      (time_ns),
      .time_step_i    (time_step),
      .s_axis_tdata_i (tb.s_axis_tdata_i),
      .s_axis_tkeep_i (tb.s_axis_tkeep_i),
      .s_axis_tlast_i (tb.s_axis_tlast_i),
      .s_axis_tvalid_i(tb.s_axis_tvalid_i),
      .s_axis_tready_o(tb.s_axis_tready_o),
      .m_axis_tdata_o (tb.m_axis_tdata_o),
      .m_axis_tkeep_o (tb.m_axis_tkeep_o),
      .m_axis_tlast_o (tb.m_axis_tlast_o),
      .m_axis_tuser_o (tb.m_axis_tuser_o),
      .m_axis_tvalid_o(tb.m_axis_tvalid_o),
      .m_axis_tready_i(ts_s_tready),
      .pre_data_o     (tb.pre_data_o),
      .pre_valid_o    (tb.pre_valid_o),
      .pre_first_o    (tb.pre_first_o),
      .pre_last_o     (tb.pre_last_o),
      .pre_abort_o    (tb.pre_abort_o),
      .pre_symbol_o   (tb.pre_symbol_o),
      .comb_data_i    (tb.comb_data_i),
      .comb_valid_i   (tb.comb_valid_i),
      .comb_first_i   (tb.comb_first_i),
      .comb_symbol_i  (tb.comb_symbol_i),
      .comb_ready_o   (tb.comb_ready_o),
      .psel_i         (tb.psel_i),
      .penable_i      (tb.penable_i),
      .pwrite_i       (tb.pwrite_i),
      .paddr_i        (tb.paddr_i),
      .pwdata_i       (tb.pwdata_i),
      .pstrb_i        (tb.pstrb_i),
      .pprot_i        (tb.pprot_i),
      .prdata_o       (tb.prdata_o),
      .pready_o       (tb.pready_o),
      .pslverr_o      (tb.pslverr_o),
      .irq_o          (tb.irq_o)
  );

  // The scheduler's uplink port feeds the core's egress merge
  mfh_ts_top ts (
      .clk_i          (tb.clk),
      .rst_ni         (tsif.rst_ni),
      .time_bus_o     (tsif.time_bus_o),
      .time_ns_o      (tsif.time_ns_o),
      .time_step_o    (tsif.time_step_o),
      .pps_o          (tsif.pps_o),
      .rate_o         (tsif.rate_o),
      .lock_o         (tsif.lock_o),
      .irq_o          (tsif.irq_o),
      .rx_tdata_i     (tsif.rx_tdata_i),
      .rx_tkeep_i     (tsif.rx_tkeep_i),
      .rx_tlast_i     (tsif.rx_tlast_i),
      .rx_tvalid_i    (tsif.rx_tvalid_i),
      .rx_tuser_i     (tsif.rx_tuser_i),
      .rx_ts_i        (tsif.rx_ts_i),
      .s_axis_tdata_i (tb.m_axis_tdata_o),
      .s_axis_tkeep_i (tb.m_axis_tkeep_o),
      .s_axis_tlast_i (tb.m_axis_tlast_o),
      .s_axis_tuser_i (tb.m_axis_tuser_o),
      .s_axis_tvalid_i(tb.m_axis_tvalid_o),
      .s_axis_tready_o(ts_s_tready),
      .s_axis_rst_ni  (tb.rst_ni),
      .m_axis_tdata_o (tsif.m_axis_tdata_o),
      .m_axis_tkeep_o (tsif.m_axis_tkeep_o),
      .m_axis_tlast_o (tsif.m_axis_tlast_o),
      .m_axis_tuser_o (tsif.m_axis_tuser_o),
      .m_axis_tvalid_o(tsif.m_axis_tvalid_o),
      .m_axis_tready_i(tsif.m_axis_tready_i),
      .tx_ts_valid_i  (tsif.tx_ts_valid_i),
      .tx_ts_i        (tsif.tx_ts_i),
      .psel_i         (tsif.psel_i),
      .penable_i      (tsif.penable_i),
      .pwrite_i       (tsif.pwrite_i),
      .paddr_i        (tsif.paddr_i),
      .pwdata_i       (tsif.pwdata_i),
      .pstrb_i        (tsif.pstrb_i),
      .pprot_i        (tsif.pprot_i),
      .prdata_o       (tsif.prdata_o),
      .pready_o       (tsif.pready_o),
      .pslverr_o      (tsif.pslverr_o)
  );

  assign time_ns = tsif.time_ns_o;
  assign time_step = tsif.time_step_o;
  assign time_bus = tsif.time_bus_o;
  assign rate = tsif.rate_o;
  assign tb.m_axis_tready_i = ts_s_tready;

  // CLOCK
  // Both benches see one clock and one cycle count. The scheduler's reset
  // drives the core's s_axis_rst_ni and, unless a test resets the scheduler
  // alone, the core's rst_ni too.
  initial begin
    tb.clk   = 0;
    tsif.clk = 0;
    forever begin
      #5;
      tb.clk   = ~tb.clk;
      tsif.clk = tb.clk;
    end
  end

  initial begin
    tb.cyc   = 0;
    tsif.cyc = 0;
    forever
    @(posedge tb.clk) begin
      tb.cyc   <= tb.cyc + 1;
      tsif.cyc <= tsif.cyc + 1;
    end
  end

  always @(tb.rst_ni) if (!reset_alone) tsif.rst_ni = tb.rst_ni;

  // TIME-SYNC BENCH
  // Master, link and MAC models with the core's reference model
  always @(negedge tb.clk) if (tenv != null) tenv.drive();

  always @(posedge tb.clk) if (tenv != null) tenv.sample(tb.cyc);

  // SCHEDULER TIME HISTORY
  // The scheduler model reads the time the core drove in each cycle. The
  // bench's own timeline, which only places frames and register writes, is
  // pinned to that time every 256 cycles and at every step.
  always @(negedge tb.clk) begin
    env.model.time_hist[tb.cyc&HIST_MASK] = time_ns;
    env.model.step_hist[tb.cyc&HIST_MASK] = time_step;
    if (tb.cyc > 16 && (tb.cyc % 256 == 0 || time_step === 1'b1)) begin
      env.seg_from.push_back(tb.cyc);
      env.seg_ns.push_back(time_ns);
      env.seg_frac.push_back(0);
      env.seg_step.push_back(0);
    end
  end

  function automatic longint unsigned block_time(int c);
    return env.model.time_hist[(c-int'(TIME_LATENCY))&HIST_MASK];
  endfunction

  // SCHEDULER MAC SOURCE
  always @(negedge tb.clk) begin
    if (env.ax_taken && env.tx_frame != null) begin
      env.tx_beat++;
      if (env.tx_beat == env.tx_frame.data.size()) begin
        env.tx_frame = null;
        env.tx_frames_sent++;
      end
    end
    if (!(tb.s_axis_tvalid_i && !env.ax_taken)) begin
      if (env.tx_frame == null && env.tx_queue.size() > 0 && env.tx_queue[0].start_cycle <= tb.cyc) begin
        env.tx_frame = env.tx_queue.pop_front();
        env.tx_beat  = 0;
      end
      if (env.tx_frame != null) begin
        tb.s_axis_tvalid_i = 1;
        tb.s_axis_tdata_i  = env.tx_frame.data[env.tx_beat];
        tb.s_axis_tlast_i  = (env.tx_beat == env.tx_frame.data.size() - 1);
        tb.s_axis_tkeep_i  = tb.s_axis_tlast_i ? env.tx_frame.keep_last : '1;
      end else begin
        tb.s_axis_tvalid_i = 0;
        tb.s_axis_tlast_i  = 0;
        tb.s_axis_tkeep_i  = '0;
        tb.s_axis_tdata_i  = '0;
      end
    end
    env.ax_taken = 0;
  end

  always @(negedge tb.clk) begin
    if (ul_on) env.drive_combiner();
    else begin
      tb.comb_valid_i = 0;
      tb.comb_first_i = 0;
    end
  end

  // SCHEDULER SAMPLER
  always @(posedge tb.clk) begin
    cyc_rec_t r;
    ul_rec_t u;
    bit rst_now;
    rst_now = env.in_reset(tb.cyc);
    r.in_reset = rst_now;
    r.ax_valid = tb.s_axis_tvalid_i && tb.s_axis_tready_o && !rst_now;
    r.ax_last = tb.s_axis_tlast_i;
    r.ax_keep = tb.s_axis_tkeep_i;
    r.ax_data = tb.s_axis_tdata_i;
    r.pre_valid = tb.pre_valid_o;
    r.pre_first = tb.pre_first_o;
    r.pre_last = tb.pre_last_o;
    r.pre_abort = tb.pre_abort_o;
    r.pre_symbol = tb.pre_symbol_o;
    r.pre_data = tb.pre_data_o;
    if (tb.cyc < 2) begin
      r.pre_valid  = 0;
      r.pre_first  = 0;
      r.pre_last   = 0;
      r.pre_abort  = 0;
      r.pre_symbol = '0;
      r.pre_data   = '0;
    end
    u.comb_valid = tb.comb_valid_i && !rst_now;
    u.comb_first = tb.comb_first_i;
    u.comb_symbol = tb.comb_symbol_i;
    u.comb_data = tb.comb_data_i;
    u.m_valid = (tb.m_axis_tvalid_o === 1'b1) && !rst_now && tb.cyc >= 2;
    u.m_ready = ts_s_tready;
    u.m_last = tb.m_axis_tlast_o;
    u.m_user = tb.m_axis_tuser_o;
    u.m_keep = tb.m_axis_tkeep_o;
    u.m_data = tb.m_axis_tdata_o;
    env.sample_tx(rst_now);
    env.ax_taken = r.ax_valid;
    env.apb_rdata_seen = tb.prdata_o;
    env.apb_err_seen = tb.pslverr_o;
    env.apb_ready_seen = tb.pready_o;
    if (env.checks_on && tb.cyc >= 2 && !rst_now) begin
      if (tb.s_axis_tready_o !== 1'b1) env.bench_error("s_axis_tready_o low outside reset");
      if (!ul_on && tb.m_axis_tvalid_o !== 1'b0)
        env.bench_error("the scheduler sent an uplink beat");
      if (tb.pre_valid_o && tb.pre_first_o) env.pre_in_symbol = 1;
      else if (env.pre_in_symbol && !tb.pre_valid_o) env.playout_gaps++;
      if (tb.pre_valid_o && tb.pre_last_o) env.pre_in_symbol = 0;
    end else env.pre_in_symbol = 0;
    env.log_q.push_back(r);
    env.ul_q.push_back(u);
    while (env.log_q.size() > MODEL_LAG) begin
      bit was_running;
      was_running = env.model.running;
      if (!env.model.process(env.log_cycle, env.log_q[0])) begin
        if (env.log_q.size() > 8 * MODEL_LAG && !env.model_blocked_reported) begin
          env.bench_error("scheduler model waits for an unresolved commit");
          env.model_blocked_reported = 1;
        end
        break;
      end
      env.ul.process(env.log_cycle, env.log_q[0], env.ul_q[0], was_running);
      void'(env.log_q.pop_front());
      void'(env.ul_q.pop_front());
      env.log_cycle++;
    end
  end

  // EXACT-CYCLE CHECK
  // Every first beat leaves in the first cycle whose block time, taken from
  // the core's time_ns_o, is at or past its play-out instant.
  int   first_checked;
  int   first_missed;
  logic first_on_instant;
  logic exact_on;

  always @(negedge tb.clk) begin
    longint unsigned p_ns;
    int verdict;
    first_on_instant = 1;
    exact_on = env.checks_on && tb.cyc >= 2 && !env.in_reset(tb.cyc);
    if (exact_on && tb.pre_valid_o && tb.pre_first_o) begin
      verdict = env.model.first_beat_on_instant(int'(tb.pre_symbol_o), block_time(tb.cyc),
                                                block_time(tb.cyc - 1), p_ns);
      first_on_instant = (verdict == 1);
      if (verdict == 1) first_checked++;
      else begin
        first_missed++;
        env.bench_error($sformatf(
                        "first beat of symbol %0d in cycle %0d, block time %0d, %s",
                        tb.pre_symbol_o,
                        tb.cyc,
                        block_time(
                            tb.cyc
                        ),
                        verdict == 0 ? $sformatf(
                            "play-out instant %0d", p_ns
                        ) : "no scheduled symbol has that number"
                        ));
      end
    end
  end

  FirstBeatOnInstant :
  assert property (@(posedge tb.clk) disable iff (!exact_on)
      (tb.pre_valid_o && tb.pre_first_o) |-> first_on_instant)
  else env.bench_error("FirstBeatOnInstant failed");

  // BLOCK TIME AGAINST THE TIME BUS
  // The scheduler's block time of cycle t is floor(T(t)) in ns, except for
  // ten cycles after a step and where the fraction lies within 10 x |RATE|
  // of a whole nanosecond.
  longint unsigned bus_ns_hist[1<<LOOK_BITS];
  longint rate_hist[1<<LOOK_BITS];
  int last_step_cycle;
  bit relation_on;
  int relation_checked;
  int relation_near_ns;
  int relation_errors;

  always @(posedge tb.clk) begin
    longint unsigned bus_ns, blk;
    longint rate_span;
    longint unsigned frac32_lo, frac32_hi;
    bit near;
    bus_ns = time_bus.stamp.sec * NS_PER_SECOND + longint'(time_bus.stamp.ns);
    bus_ns_hist[tb.cyc&LOOK_MASK] = bus_ns;
    rate_hist[tb.cyc&LOOK_MASK] = longint'($signed(rate));
    if (env.in_reset(tb.cyc) || time_bus.step) last_step_cycle = tb.cyc;
    if (relation_on && tb.cyc - last_step_cycle >= RELATION_SPAN) begin
      blk = block_time(tb.cyc);
      relation_checked++;
      if (blk != bus_ns) begin
        // largest rate over the ten increments between the two samples
        rate_span = 0;
        for (int k = 1; k <= RELATION_SPAN; k++) begin
          longint r;
          r = rate_hist[(tb.cyc-k)&LOOK_MASK];
          if (r < 0) r = -r;
          if (r > rate_span) rate_span = r;
        end
        rate_span = rate_span * RELATION_SPAN;
        frac32_lo = longint'(time_bus.stamp.frac) << 16;
        frac32_hi = frac32_lo + 65536;
        near = (blk == bus_ns + 1 && frac32_hi > (64'd1 << 32) - longint'(rate_span)) ||
            (blk + 1 == bus_ns && frac32_lo < longint'(rate_span));
        if (near) relation_near_ns++;
        else begin
          relation_errors++;
          env.bench_error($sformatf(
                          "block time %0d, time bus %0d ns + %0d x 2^-16 (rate over the span up to %0d)",
                          blk,
                          bus_ns,
                          time_bus.stamp.frac,
                          rate_span / RELATION_SPAN
                          ));
        end
      end
    end
  end

  // Steps as the core drives them to the scheduler
  int steps_seen;
  int last_time_step;
  always @(posedge tb.clk) begin
    if (!env.in_reset(tb.cyc) && time_step === 1'b1) begin
      steps_seen++;
      last_time_step = tb.cyc;
    end
  end

  // WATCHDOG
  always @(posedge tb.clk) begin
    if (tb.cyc > env.max_cycles) begin
      $display("FAIL %s watchdog at cycle %0d", env.test_name, tb.cyc);
      $finish;
    end
  end

  // TEST STEPS
  // Symbols of the active set from the first one the scheduler takes after
  // the step seen on time_step_o in cycle step_cycle.
  function automatic tb_sym first_after_step(int step_cycle);
    longint unsigned q, t_a;
    int unsigned i;
    t_a = time_ns_at(step_cycle);
    env.model.first_at_or_after(t_a + HOLDOFF_NS, env.cfg_active, q, i);
    return env.sym(q, i);
  endfunction

  function automatic longint unsigned time_ns_at(int c);
    return env.model.time_hist[c&HIST_MASK];
  endfunction

  task automatic report_figures();
    $display("INFO %s first beats on their instant %0d, missed %0d", env.test_name, first_checked,
             first_missed);
    $display(
        "INFO %s block time against the time bus: %0d cycles checked, %0d within 10 x |RATE| of a whole ns",
        env.test_name, relation_checked, relation_near_ns);
    $display("INFO %s steps on time_step_o %0d", env.test_name, steps_seen);
  endtask

  // Reset of both blocks, the core programmed for 4,096 cycles between Syncs
  // and locked to a master far from the PHC's time
  task automatic lock_core(longint ppb);
    int start;
    env.apply_reset();
    tenv.cfg_reset();
    tenv.model.reset();
    tenv.model.cfg = tenv.cfg;
    tenv.step_regs = '{default: '0};
    tenv.eg_load_pct = 0;
    tenv.rx_other_pct = 0;
    tenv.master.ppb = ppb;
    tenv.master.two_step = 1;
    tenv.master.noise_ticks = longint'(ps_ticks(250));
    tenv.master.start = wide_t'(1000) * TICKS_SEC + ns_ticks(987_654_321);
    tenv.link_ms = ns_ticks(1500) + ps_ticks(317);
    tenv.link_sm = tenv.link_ms;
    tenv.wait_cycles(8);
    tenv.program_core(4096);
    tenv.wr(mfh_ts_tb_env_pkg::A_CTRL, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN);
    tenv.start_master();
    start = tb.cyc;
    while (tsif.lock_o !== 1'b1 && tb.cyc - start < 400_000) @(negedge tb.clk);
    if (tsif.lock_o !== 1'b1) env.bench_error("the core did not reach LOCKED");
    $display("INFO %s LOCKED in cycle %0d, %0d Syncs sent, %0d steps", env.test_name, tb.cyc,
             tenv.master.syncs_sent, steps_seen);
    env.wait_ready();
    relation_on = 1;
  endtask

  // A downlink symbol holds a DL slot from its window open to its last beat.
  // True when one does at block time t and still margin_ns later.
  function automatic bit slot_held(longint unsigned t, longint unsigned margin_ns);
    tb_cfg c;
    longint unsigned q0;
    c  = env.cfg_active;
    q0 = (t + c.pa() + c.rx_early()) / c.period();
    for (longint unsigned q = (q0 > 0 ? q0 - 1 : 0); q <= q0 + 1; q++) begin
      for (int i = 0; i < 14; i++) begin
        tb_sym s;
        longint unsigned last_ns;
        s = env.sym(q, i);
        last_ns = s.p_ns + (25 * longint'(c.k_res())) / 8;
        if (s.w_ns <= t && t + margin_ns < last_ns) return 1;
      end
    end
    return 0;
  endfunction

  // Software ADJUST of the core, taken in the cycle after its access
  task automatic adjust_core(longint amount_ns);
    mfh_ts_step_t a;
    a = step_of_units(wide_t'(amount_ns) <<< 32);
    tenv.wr(A_STEP_SEC_LO, a.sec[31:0]);
    tenv.wr(A_STEP_SEC_HI, {16'h0, a.sec[47:32]});
    tenv.wr(A_STEP_NS, {2'b0, a.ns});
    tenv.wr(A_STEP_FRAC, a.frac);
    tenv.wr(A_CMD, CMD_ADJUST);
  endtask

  task automatic wait_steps(int count, int limit, string what);
    int start;
    start = tb.cyc;
    while (steps_seen < count && tb.cyc - start < limit) @(negedge tb.clk);
    if (steps_seen < count) env.bench_error($sformatf("no step on time_step_o for the %s", what));
    tenv.wait_cycles(2);
  endtask

  // After lock the schedule runs on the core's time, a software ADJUST
  // abandons its symbols, and the servo's own step back abandons them again.
  // Traffic follows the first symbol scheduled after each step.
  task automatic t_adjust_and_servo_step();
    tb_sym s;
    tb_cfg c;
    int steps_before;
    int first_before;
    lock_core(20_000);

    // schedule on the locked time
    c = env.small_cfg();
    env.commit_ok(c);
    env.enable_schedule();
    s = env.sym(env.enable_q, env.enable_i);
    env.run_symbols(s, 16);
    env.wait_cycle(env.cycle_at(s.w_ns) + 600);

    // software ADJUST while a symbol holds a slot, with the master held back
    // so the servo's step comes once the new schedule holds a slot too
    tenv.master.sending = 0;
    while (!slot_held(block_time(tb.cyc), 300)) @(negedge tb.clk);
    steps_before = steps_seen;
    adjust_core(20_000);
    wait_steps(steps_before + 1, 64, "ADJUST");
    if (!slot_held(time_ns_at(last_time_step - 1), 0))
      env.bench_error("no symbol held a slot when the ADJUST reached the scheduler");
    s = first_after_step(last_time_step);
    $display("INFO %s ADJUST seen in cycle %0d, first symbol after it %0d", env.test_name,
             last_time_step, s.label);
    // the servo's step is to reach the scheduler 1.5 us into that symbol's
    // window, about 600 cycles after the master's next Sync leaves
    env.send_symbol(s);
    tenv.wait_cycle(env.cycle_at(s.w_ns + 1500) - 600);
    tenv.start_master();

    // the servo steps back by the offset
    wait_steps(steps_before + 2, 20_000, "servo step");
    if (tenv.model.stat_steps == 0) env.bench_error("the model saw no servo step");
    if (!slot_held(time_ns_at(last_time_step - 1), 0))
      env.bench_error("no symbol held a slot when the servo step reached the scheduler");
    s = first_after_step(last_time_step);
    $display("INFO %s servo step seen in cycle %0d, first symbol after it %0d", env.test_name,
             last_time_step, s.label);
    first_before = first_checked;
    env.run_symbols(s, 14);
    env.wait_played(s);
    if (first_checked - first_before < 14)
      env.bench_error(
          $sformatf(
          "%0d first beats after the servo step, expected 14 or more", first_checked - first_before
          ));
    env.read_counters();
  endtask

  `include "mfh_ts_int_sched_reset.svh"

  // RESULT
  task automatic finish();
    tenv.master.sending = 0;
    tenv.check_counters();
    if (tenv.bench_errors + tenv.model.errors > 0)
      env.bench_error($sformatf(
                      "time-sync side: %0d bench errors, %0d model errors, first: %s",
                      tenv.bench_errors,
                      tenv.model.errors,
                      tenv.model.errors > 0 ? tenv.model.messages[0] : tenv.bench_messages[0]
                      ));
    if (first_checked == 0) env.bench_error("no first beat was checked");
    if (relation_checked == 0)
      env.bench_error("the block time was never compared with the time bus");
    report_figures();
    env.finish_test();
  endtask

  initial begin
    string name;
    env = new();
    env.vif = tb;
    env.init();
    env.tready_mode = TREADY_HIGH;
    tenv = new();
    tenv.vif = tsif;
    tenv.init();
    tb.rst_ni = 1;
    #1 tb.rst_ni = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "ts_int_adjust_and_servo_step";
    env.test_name  = name;
    tenv.test_name = name;
    env.max_cycles = 900_000;
    void'($value$plusargs("MAX_CYCLES=%d", env.max_cycles));
    tenv.max_cycles = env.max_cycles;
    case (name)
      "ts_int_adjust_and_servo_step": t_adjust_and_servo_step();
      "ts_int_sched_reset_midframe": t_sched_reset_midframe();
      "ts_int_sched_reset_idle": t_sched_reset_idle();
      "ts_int_sched_reset_stalled": t_sched_reset_stalled();
      default: env.bench_error($sformatf("unknown test %s", name));
    endcase
    finish();
  end

endmodule
