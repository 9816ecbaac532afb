// Unit testbench of mfh_ts_phc against a cycle model of the PHC arithmetic.
`timescale 1ns / 1ps

module tb_ts_phc;
  import mfh_ts_pkg::*;
  import mfh_unit_result_pkg::*;

  parameter int unsigned SEED = 1;

  localparam longint unsigned NS_SEC = 64'd1_000_000_000;
  localparam longint unsigned SEC_FRAC = NS_SEC << 32;  // one second in 2^-32 ns
  localparam longint unsigned SEC_MASK = (64'd1 << SEC_W) - 1;
  localparam longint unsigned INC_DEFAULT = 64'h3_2000_0000;  // 3.125 ns
  localparam longint unsigned LEAD_DEFAULT = 64'h1F_4000_0000;  // 31.25 ns
  localparam int LIMIT = 13_421_773;
  localparam int MAX_REPORTS = 5;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  // DUT PORTS
  mfh_ts_cfg_t                    cfg;
  logic signed  [     RATE_W-1:0] rate;
  logic                           sw_valid;
  mfh_ts_step_t                   sw_step;
  logic                           servo_valid;
  mfh_ts_step_t                   servo_step;
  logic         [    EPOCH_W-1:0] servo_epoch;
  logic                           servo_needs_en;
  logic                           snapshot;
  mfh_ts_time_t                   snapshot_time;
  logic         [    EPOCH_W-1:0] snapshot_epoch;
  mfh_ts_bus_t                    bus;
  logic         [    EPOCH_W-1:0] epoch;
  logic         [  TIME_NS_W-1:0] time_ns;
  logic                           time_step;
  logic                           pps;
  logic         [TS_COUNTERS-1:0] cnt_ev;

  mfh_ts_phc dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .rate_i               (rate),
      .sw_step_valid_i      (sw_valid),
      .sw_step_i            (sw_step),
      .servo_step_valid_i   (servo_valid),
      .servo_step_i         (servo_step),
      .servo_step_epoch_i   (servo_epoch),
      .servo_step_needs_en_i(servo_needs_en),
      .snapshot_i           (snapshot),
      .snapshot_o           (snapshot_time),
      .snapshot_epoch_o     (snapshot_epoch),
      .bus_o                (bus),
      .epoch_o              (epoch),
      .time_ns_o            (time_ns),
      .time_step_o          (time_step),
      .pps_o                (pps),
      .cnt_ev_o             (cnt_ev)
  );

  // MODEL STATE
  // Time of the current cycle, its epoch and step bit
  longint unsigned m_sec;
  longint unsigned m_ns;
  longint unsigned m_frac;
  int unsigned m_epoch;
  bit m_step;
  longint unsigned m_pps_count;
  longint unsigned m_snap_sec;
  longint unsigned m_snap_ns;
  longint unsigned m_snap_frac;
  int unsigned m_snap_epoch;
  longint unsigned time_history[$];  // expected time_ns_o of each cycle since reset
  bit step_history[$];
  longint cycles_since_reset;
  logic [TS_COUNTERS-1:0] events_due;  // from the inputs of the cycle before

  // Error counts of the running test, by output
  int unsigned bus_errors;
  int unsigned time_errors;
  int unsigned pps_errors;
  int unsigned snap_errors;
  int unsigned event_errors;
  int unsigned reports;
  longint unsigned checked_cycles;
  longint unsigned steps_seen;
  longint unsigned rollovers_seen;
  longint unsigned pps_cycles_seen;
  longint unsigned dropped_seen;
  longint unsigned refused_seen;  // servo steps of an older epoch or without STEP_EN

  function automatic void report(string what);
    if (reports < MAX_REPORTS) $display("  mismatch at %0t: %s", $time, what);
    reports++;
  endfunction

  function automatic void model_reset();
    m_sec = 0;
    m_ns = 0;
    m_frac = 0;
    m_epoch = 0;
    m_step = 1;
    m_pps_count = 0;
    m_snap_sec = 0;
    m_snap_ns = 0;
    m_snap_frac = 0;
    m_snap_epoch = 0;
    time_history.delete();
    step_history.delete();
    cycles_since_reset = 0;
    events_due = '0;
  endfunction

  // The PHC takes the servo's step only while the sample's epoch is current,
  // and a step that needs STEP_EN only with STEP_EN set
  function automatic bit servo_taken();
    return servo_valid && (servo_epoch == m_epoch[EPOCH_W-1:0]) && (!servo_needs_en || cfg.step_en);
  endfunction

  // floor(sec x 10^9 + ns + (frac + lead) x 2^-32) mod 2^64
  function automatic longint unsigned scheduler_time(longint unsigned sec, longint unsigned ns,
                                                     longint unsigned frac, longint unsigned lead);
    return sec * NS_SEC + ns + ((frac + lead) >> 32);
  endfunction

  // One cycle of the specification's count or step, from the inputs of this cycle
  function automatic void model_advance();
    longint unsigned inc;
    longint unsigned in_second;
    longint unsigned carry;
    longint unsigned old_sec;
    mfh_ts_step_t step;
    bit taken;

    inc = longint'(cfg.inc_nominal) + longint'(rate);
    taken = sw_valid || servo_taken();
    step = sw_valid ? sw_step : servo_step;
    old_sec = m_sec;

    if (snapshot) begin
      m_snap_sec = m_sec;
      m_snap_ns = m_ns;
      m_snap_frac = m_frac;
      m_snap_epoch = m_epoch;
    end

    if (!taken) begin
      in_second = (m_ns << 32) + m_frac + inc;
      if (in_second >= SEC_FRAC) begin
        in_second -= SEC_FRAC;
        m_sec = (m_sec + 1) & SEC_MASK;
      end
    end else if (step.set) begin
      m_sec = longint'(step.sec);
      in_second = (longint'(step.ns) << 32) + longint'(step.frac);
    end else begin
      in_second = (m_ns << 32) + m_frac + inc + (longint'(step.ns) << 32) + longint'(step.frac);
      carry = in_second / SEC_FRAC;
      in_second = in_second % SEC_FRAC;
      m_sec = (m_sec + longint'(step.sec) + carry) & SEC_MASK;
    end
    m_ns   = in_second >> 32;
    m_frac = in_second & 64'hFFFF_FFFF;
    if (taken) begin
      m_epoch = (m_epoch + 1) % 4;
      steps_seen++;
    end
    m_step = taken;

    if (!taken && m_sec != old_sec) begin
      m_pps_count = cfg.pps_width;
      rollovers_seen++;
    end else if (m_pps_count != 0) begin
      m_pps_count--;
    end
  endfunction

  // CHECKER
  // Compares the outputs of every cycle outside reset with the model, then steps the model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      longint unsigned expected_time;
      bit expected_step;
      logic [TS_COUNTERS-1:0] expected_events;

      checked_cycles++;
      if (bus.step !== m_step || bus.stamp.epoch !== m_epoch[EPOCH_W-1:0] ||
          bus.stamp.sec !== m_sec[SEC_W-1:0] || bus.stamp.ns !== m_ns[NS_W-1:0] ||
          bus.stamp.frac !== m_frac[31:16] || epoch !== m_epoch[EPOCH_W-1:0]) begin
        bus_errors++;
        report($sformatf(
               "bus step %0b epoch %0d %0d.%09d frac %h, model %0b %0d %0d.%09d %h",
               bus.step,
               bus.stamp.epoch,
               bus.stamp.sec,
               bus.stamp.ns,
               bus.stamp.frac,
               m_step,
               m_epoch,
               m_sec,
               m_ns,
               m_frac[31:16]
               ));
      end

      // The model's value and step bit of this cycle, delivered four cycles later
      time_history.push_back(scheduler_time(m_sec, m_ns, m_frac, longint'(cfg.time_lead)));
      step_history.push_back(m_step);
      if (cycles_since_reset >= TIME_NS_LATENCY) begin
        expected_time = time_history.pop_front();
        expected_step = step_history.pop_front();
      end else begin
        expected_time = 0;
        expected_step = 0;
      end
      if (time_ns !== expected_time || time_step !== expected_step) begin
        time_errors++;
        report($sformatf(
               "time_ns %0d step %0b, model %0d step %0b",
               time_ns,
               time_step,
               expected_time,
               expected_step
               ));
      end

      if (pps !== (m_pps_count != 0)) begin
        pps_errors++;
        report($sformatf("pps %0b, model count %0d", pps, m_pps_count));
      end
      if (pps) pps_cycles_seen++;

      if (snapshot_time.sec !== m_snap_sec[SEC_W-1:0] || snapshot_time.ns !== m_snap_ns[NS_W-1:0] ||
          snapshot_time.frac !== m_snap_frac[FRAC_W-1:0] ||
          snapshot_epoch !== m_snap_epoch[EPOCH_W-1:0]) begin
        snap_errors++;
        report("snapshot differs");
      end

      // The step events reach the counters one cycle after the step
      if (cnt_ev !== events_due) begin
        event_errors++;
        report($sformatf("events %h, model %h", cnt_ev, events_due));
      end
      expected_events = '0;
      expected_events[CNT_SERVO_STEP] = servo_taken() && !sw_valid;
      expected_events[CNT_STEP_DROPPED] = servo_taken() && sw_valid;
      events_due = expected_events;
      if (servo_taken() && sw_valid) dropped_seen++;
      if (servo_valid && !servo_taken()) refused_seen++;

      model_advance();
      cycles_since_reset++;
    end
  end

  // STIMULUS
  function automatic void clear_errors();
    bus_errors = 0;
    time_errors = 0;
    pps_errors = 0;
    snap_errors = 0;
    event_errors = 0;
    reports = 0;
    checked_cycles = 0;
    steps_seen = 0;
    rollovers_seen = 0;
    pps_cycles_seen = 0;
    dropped_seen = 0;
    refused_seen = 0;
  endfunction

  function automatic int unsigned all_errors();
    return bus_errors + time_errors + pps_errors + snap_errors + event_errors;
  endfunction

  // A test fails on any mismatch, and also when it never reached what it is about
  task automatic finish(string name, longint unsigned need_steps = 0,
                        longint unsigned need_rollovers = 0, longint unsigned need_pps = 0,
                        longint unsigned need_dropped = 0, longint unsigned need_refused = 0);
    string failure;
    failure = "";
    if (all_errors() != 0) begin
      failure = $sformatf(
          "bus %0d, time_ns %0d, pps %0d, snapshot %0d, events %0d mismatches",
          bus_errors,
          time_errors,
          pps_errors,
          snap_errors,
          event_errors
      );
    end else if (checked_cycles == 0) begin
      failure = "no cycle checked";
    end else if (steps_seen < need_steps || rollovers_seen < need_rollovers ||
                 pps_cycles_seen < need_pps || dropped_seen < need_dropped ||
                 refused_seen < need_refused) begin
      failure = $sformatf(
          "too little reached: %0d steps, %0d rollovers, %0d pps cycles, %0d drops, %0d refused",
          steps_seen,
          rollovers_seen,
          pps_cycles_seen,
          dropped_seen,
          refused_seen
      );
    end
    test_result(name, failure, $sformatf(
                " %0d cycles, %0d steps, %0d rollovers", checked_cycles, steps_seen, rollovers_seen
                ));
    clear_errors();
  endtask

  function automatic void cfg_defaults();
    cfg = '0;
    cfg.inc_nominal = INC_W'(INC_DEFAULT);
    cfg.rate_limit = RATE_W'(LIMIT);
    cfg.time_lead = INC_W'(LEAD_DEFAULT);
    cfg.pps_width = 0;
  endfunction

  function automatic logic signed [RATE_W-1:0] random_rate();
    case ($urandom_range(
        9
    ))
      0: return RATE_W'(LIMIT);
      1: return -RATE_W'(LIMIT);
      2: return 0;
      3: return RATE_W'($urandom_range(100)) - 50;
      default: return RATE_W'($urandom_range(2 * LIMIT)) - RATE_W'(LIMIT);
    endcase
  endfunction

  function automatic logic [INC_W-1:0] random_inc();
    case ($urandom_range(
        5
    ))
      0: return INC_W'({8'd255, 32'hFFFF_FFFF});
      1: return INC_W'(LIMIT + 1);
      2: return INC_W'({8'($urandom_range(255)), 32'($urandom())});
      default: return INC_W'(INC_DEFAULT);
    endcase
  endfunction

  function automatic logic [SEC_W-1:0] random_sec();
    case ($urandom_range(
        7
    ))
      0: return '0;
      1: return '1;
      2: return SEC_W'(-2);
      3: return SEC_W'(1);
      4: return SEC_W'($urandom_range(3)) - SEC_W'(2);
      default: return {16'($urandom()), 32'($urandom())};
    endcase
  endfunction

  function automatic logic [NS_W-1:0] random_ns();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return NS_W'(NS_SEC - 1);
      2: return NS_W'(NS_SEC - 1 - $urandom_range(300));
      3: return NS_W'($urandom_range(300));
      default: return NS_W'($urandom_range(int'(NS_SEC) - 1));
    endcase
  endfunction

  function automatic logic [FRAC_W-1:0] random_frac();
    case ($urandom_range(
        4
    ))
      0: return '0;
      1: return '1;
      2: return FRAC_W'(-$urandom_range(1000));
      default: return FRAC_W'($urandom());
    endcase
  endfunction

  function automatic mfh_ts_step_t random_step(bit allow_set);
    mfh_ts_step_t step;
    step.set  = allow_set && ($urandom_range(2) == 0);
    step.sec  = random_sec();
    step.ns   = random_ns();
    step.frac = random_frac();
    return step;
  endfunction

  task automatic idle_inputs();
    rate           = 0;
    sw_valid       = 1'b0;
    sw_step        = '0;
    servo_valid    = 1'b0;
    servo_step     = '0;
    servo_epoch    = '0;
    servo_needs_en = 1'b0;
    snapshot       = 1'b0;
  endtask

  task automatic reset_dut(int cycles = 3);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Sets the PHC from software in the next cycle and waits for it
  task automatic set_time(logic [SEC_W-1:0] sec, logic [NS_W-1:0] ns, logic [FRAC_W-1:0] frac);
    sw_valid = 1'b1;
    sw_step  = '{set: 1'b1, sec: sec, ns: ns, frac: frac};
    @(negedge clk);
    sw_valid = 1'b0;
  endtask

  // Servo steps of an older epoch and steps that need STEP_EN, in percent of
  // the servo's steps, and STEP_EN changed at random in every cycle
  int stale_percent = 0;
  int needs_en_percent = 0;
  bit random_step_en = 1'b0;

  // Random cycles: rate held for a random run or changed every cycle, steps of
  // either source at random, snapshots at random
  task automatic run_random(int cycles, int step_percent, int both_percent, bit change_inc,
                            bit near_boundary);
    int rate_hold;
    rate_hold = 0;
    for (int i = 0; i < cycles; i++) begin
      if (rate_hold == 0) begin
        rate = random_rate();
        rate_hold = $urandom_range(3) == 0 ? $urandom_range(40) : 0;
      end else begin
        rate_hold--;
      end
      if (change_inc && $urandom_range(50) == 0) cfg.inc_nominal = random_inc();
      sw_valid = 1'b0;
      servo_valid = 1'b0;
      if ($urandom_range(99) < step_percent) begin
        if ($urandom_range(99) < both_percent) begin
          sw_valid = 1'b1;
          servo_valid = 1'b1;
        end else if ($urandom_range(1) == 0) begin
          sw_valid = 1'b1;
        end else begin
          servo_valid = 1'b1;
        end
      end
      sw_step = random_step(1'b1);
      servo_step = random_step(1'b0);
      servo_epoch = m_epoch[EPOCH_W-1:0];
      if ($urandom_range(99) < stale_percent)
        servo_epoch = servo_epoch + EPOCH_W'($urandom_range(3, 1));
      servo_needs_en = $urandom_range(99) < needs_en_percent;
      if (random_step_en) cfg.step_en = $urandom_range(1);
      // Keep the time near a second boundary, so that counting rolls over often
      if (near_boundary && !sw_valid && $urandom_range(30) == 0) begin
        sw_valid = 1'b1;
        sw_step = '{
            set: 1'b1,
            sec: random_sec(),
            ns: NS_W'(NS_SEC - 1 - $urandom_range(200)),
            frac: random_frac()
        };
      end
      snapshot = $urandom_range(7) == 0;
      @(negedge clk);
    end
    idle_inputs();
  endtask

  // TESTS
  // Reset state, the first cycle's step bit and the pipeline's first outputs
  // are checked by the model from the first cycle on
  task automatic test_reset_state();
    cfg_defaults();
    idle_inputs();
    reset_dut();
    repeat (20) @(negedge clk);
    finish("ts_phc_reset_state", 0);
  endtask

  task automatic test_count_rates();
    cfg_defaults();
    reset_dut();
    set_time(SEC_W'(12345), NS_W'(NS_SEC - 400), '0);
    run_random(20000, 0, 0, 0, 0);
    set_time(SEC_W'(7), NS_W'(NS_SEC - 1), FRAC_W'(-5));
    run_random(200, 0, 0, 0, 0);
    finish("ts_phc_count_random_rates", 0, 1);
  endtask

  task automatic test_count_increments();
    cfg_defaults();
    reset_dut();
    run_random(20000, 0, 0, 1, 1);
    finish("ts_phc_count_increments", 0, 100);
  endtask

  task automatic test_steps_random();
    cfg_defaults();
    reset_dut();
    run_random(20000, 20, 0, 1, 1);
    finish("ts_phc_steps_random", 1000, 50);
  endtask

  // A negative adjustment that takes the time below zero seconds, and a
  // positive one from the last second, wrap modulo 2^48
  task automatic test_seconds_wrap();
    cfg_defaults();
    reset_dut();
    set_time('1, NS_W'(NS_SEC - 100), '0);
    repeat (100) @(negedge clk);
    servo_valid = 1'b1;
    servo_step  = '{set: 1'b0, sec: '1, ns: NS_W'(NS_SEC - 1), frac: '1};  // -2^-32 ns
    servo_epoch = m_epoch[EPOCH_W-1:0];
    @(negedge clk);
    servo_valid = 1'b0;
    sw_valid = 1'b1;
    sw_step = '{set: 1'b0, sec: '1, ns: '0, frac: '0};  // -1 s
    @(negedge clk);
    sw_valid = 1'b0;
    sw_step  = '{set: 1'b0, sec: SEC_W'(2), ns: NS_W'(NS_SEC - 1), frac: '1};
    sw_valid = 1'b1;
    @(negedge clk);
    sw_valid = 1'b0;
    set_time('1, NS_W'(NS_SEC - 1), '1);
    repeat (10) @(negedge clk);
    finish("ts_phc_seconds_wrap", 4, 2);
  endtask

  // Both sources in one cycle: software acts, the servo's step is dropped
  task automatic test_same_cycle();
    cfg_defaults();
    reset_dut();
    run_random(5000, 30, 60, 0, 1);
    finish("ts_phc_sw_and_servo_same_cycle", 200, 0, 0, 200);
  endtask

  // Servo steps of an older epoch are never taken, and a step that needs
  // STEP_EN only with it set, also when software's step meets them
  task automatic test_servo_step_checks();
    cfg_defaults();
    reset_dut();
    stale_percent = 30;
    needs_en_percent = 50;
    random_step_en = 1'b1;
    run_random(10000, 30, 30, 0, 1);
    stale_percent = 0;
    needs_en_percent = 0;
    random_step_en = 1'b0;
    finish("ts_phc_servo_step_checks", 1000, 0, 0, 100, 500);
  endtask

  // Pulse width, a new second during a pulse, steps during a pulse, width 0
  task automatic test_pps();
    cfg_defaults();
    reset_dut();
    cfg.pps_width = 40;
    set_time(SEC_W'(3), NS_W'(NS_SEC - 30), '0);
    repeat (60) @(negedge clk);
    // New second while the pulse runs restarts the count
    set_time(SEC_W'(9), NS_W'(NS_SEC - 20), '0);
    repeat (10) @(negedge clk);
    set_time(SEC_W'(10), NS_W'(NS_SEC - 10), '0);
    repeat (60) @(negedge clk);
    // A step across a second does not start a pulse, and one during it does not end it
    set_time(SEC_W'(20), NS_W'(NS_SEC - 30), '0);
    repeat (15) @(negedge clk);
    sw_valid = 1'b1;
    sw_step  = '{set: 1'b0, sec: SEC_W'(1), ns: '0, frac: '0};
    @(negedge clk);
    sw_valid = 1'b0;
    repeat (60) @(negedge clk);
    cfg.pps_width = 0;
    set_time(SEC_W'(30), NS_W'(NS_SEC - 30), '0);
    repeat (30) @(negedge clk);
    cfg.pps_width = 1;
    set_time(SEC_W'(40), NS_W'(NS_SEC - 30), '0);
    repeat (30) @(negedge clk);
    for (int i = 0; i < 200; i++) begin
      cfg.pps_width = $urandom_range(20);
      run_random(40, 5, 10, 0, 1);
    end
    finish("ts_phc_pps", 0, 50, 100);
  endtask

  // The scheduler time with random leads and every seconds value range
  task automatic test_time_ns();
    cfg_defaults();
    reset_dut();
    for (int i = 0; i < 2000; i++) begin
      cfg.time_lead = {8'($urandom_range(255)), 32'($urandom())};
      if ($urandom_range(3) == 0) cfg.time_lead = INC_W'(LEAD_DEFAULT);
      run_random(10, 20, 5, 0, 1);
    end
    finish("ts_phc_time_ns_pipeline", 1000, 10);
  endtask

  // Reset asserted between edges in mid-run, with steps in flight
  task automatic test_reset_mid_run();
    cfg_defaults();
    reset_dut();
    for (int i = 0; i < 20; i++) begin
      fork
        run_random(200 + $urandom_range(200), 20, 20, 1, 1);
        begin
          repeat ($urandom_range(150, 20)) @(posedge clk);
          #0.7 rst_n = 1'b0;
        end
      join_any
      disable fork;
      idle_inputs();
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n = 1'b1;
      repeat (10) @(negedge clk);
    end
    finish("ts_phc_reset_mid_run", 100, 10);
  endtask

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    cfg_defaults();
    idle_inputs();
    clear_errors();
    model_reset();
    test_reset_state();
    test_count_rates();
    test_count_increments();
    test_steps_random();
    test_seconds_wrap();
    test_same_cycle();
    test_servo_step_checks();
    test_pps();
    test_time_ns();
    test_reset_mid_run();
    print_totals();
    $finish;
  end

endmodule
