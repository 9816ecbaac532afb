// Unit testbench of mfh_ts_servo against an expected-value model of the servo arithmetic.
module tb_ts_servo;
  import mfh_ts_pkg::*;
  import mfh_unit_result_pkg::*;

  parameter int unsigned SEED = 1;

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam longint FINISH_CYCLES = 64;  // start of processing to its last cycle
  localparam int MAX_REPORTS = 12;
  localparam longint NS = 65536;  // one nanosecond in 2^-16 ns
  localparam longint GIGA = 1_000_000_000;
  localparam longint LIMIT_MAX = 13_421_773;

  typedef logic signed [127:0] wide_t;

  // Counters the servo owns
  localparam logic [TS_COUNTERS-1:0] OWNED = TS_COUNTERS'(
      (1 << CNT_EPOCH_DISCARD) | (1 << CNT_PD_OUTLIER) | (1 << CNT_PD_RESTART) |
      (1 << CNT_PD_UNPAIRED) | (1 << CNT_FAR_SAMPLE) | (1 << CNT_OFFSET_CLAMP) |
      (1 << CNT_RATE_CLAMP) | (1 << CNT_SAMPLE_OVERRUN));
  // Counters that a sample's processing raises, one cycle after it ends
  localparam logic [TS_COUNTERS-1:0] SAMPLE_EVENTS = OWNED & ~TS_COUNTERS'(1 << CNT_SAMPLE_OVERRUN);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5625 clk = ~clk;

  // DUT
  mfh_ts_cfg_t                      cfg;
  logic                             sample_valid = 1'b0;
  mfh_ts_sample_t                   sample;
  logic                             sync_timeout = 1'b0;
  logic           [    EPOCH_W-1:0] epoch = '0;
  logic                             rate_write = 1'b0;
  logic           [     RATE_W-1:0] rate_wdata = '0;
  logic signed    [     RATE_W-1:0] rate;
  mfh_ts_state_e                    state;
  logic                             step_request;
  mfh_ts_step_t                     step;
  logic           [    EPOCH_W-1:0] step_epoch;
  logic                             step_needs_en;
  logic                             step_valid;  // the request the PHC takes
  mfh_ts_last_t                     last;
  logic                             new_sample;
  logic                             pd_valid;
  logic           [TS_COUNTERS-1:0] cnt_ev;

  mfh_ts_servo dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .sample_valid_i       (sample_valid),
      .sample_i             (sample),
      .sync_timeout_i       (sync_timeout),
      .epoch_i              (epoch),
      .rate_write_i         (rate_write),
      .rate_wdata_i         (rate_wdata),
      .rate_o               (rate),
      .state_o              (state),
      .servo_step_valid_o   (step_request),
      .servo_step_o         (step),
      .servo_step_epoch_o   (step_epoch),
      .servo_step_needs_en_o(step_needs_en),
      .last_o               (last),
      .new_sample_o         (new_sample),
      .pd_valid_o           (pd_valid),
      .cnt_ev_o             (cnt_ev)
  );

  // The PHC drops a request of an older epoch, and one that needs STEP_EN
  // while it is clear
  assign step_valid = step_request && (step_epoch == epoch) && (!step_needs_en || cfg.step_en);

  // ARITHMETIC
  function automatic wide_t floor_div(wide_t a, wide_t b);
    wide_t q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic wide_t wabs(wide_t a);
    return (a < 0) ? -a : a;
  endfunction

  function automatic wide_t clamp(wide_t value, wide_t limit, ref bit hit);
    if (value > limit) begin
      hit = 1'b1;
      return limit;
    end
    if (value < -limit) begin
      hit = 1'b1;
      return -limit;
    end
    return value;
  endfunction

  function automatic wide_t limit_of(mfh_ts_cfg_t c);
    return (wide_t'(c.rate_limit) > wide_t'(LIMIT_MAX)) ? wide_t'(LIMIT_MAX) : wide_t'(c.rate_limit);
  endfunction

  // Adjustment of v ns x 2^-16 in floor form
  function automatic mfh_ts_step_t floor_form(wide_t v);
    mfh_ts_step_t s;
    wide_t ns_total = floor_div(v, wide_t'(NS));
    wide_t sec = floor_div(ns_total, wide_t'(GIGA));
    s.set  = 1'b0;
    s.sec  = SEC_W'(sec);
    s.ns   = NS_W'(ns_total - sec * GIGA);
    s.frac = FRAC_W'((v - ns_total * NS) * NS);
    return s;
  endfunction

  // MODEL STATE
  mfh_ts_state_e m_state;
  int            m_run;
  wide_t         m_integral;
  wide_t         m_rate;
  wide_t         m_pd;
  bit            m_pd_valid;
  int            m_pd_run;
  mfh_ts_last_t  m_last;

  typedef struct {
    mfh_ts_sample_t s;
    longint         arrival;
    longint         popped;
    bit             enable;   // SERVO_EN when it left the queue
    bit             stale;
  } pending_t;

  pending_t waiting[$];
  pending_t current;
  bit busy;
  bit need_start;
  bit expect_overrun;

  // Cycle t-1 and t-2 inputs, acted on after a sample that ends in t-1
  mfh_ts_cfg_t cfg_prev;
  logic [EPOCH_W-1:0] epoch_prev;
  bit timeout_prev;
  bit write_prev;
  logic [RATE_W-1:0] wdata_prev;
  bit enable_prev2;
  bit enable_gap;  // SERVO_EN read 0 while an enabled sample was processed

  // OBSERVATIONS
  longint cycle = 0;
  int unsigned errors = 0;
  int unsigned reports = 0;
  int unsigned seen_count[TS_COUNTERS];
  int unsigned expect_count[TS_COUNTERS];
  int unsigned finished = 0;  // samples finished by the DUT
  int unsigned discarded = 0;
  int unsigned steps_seen = 0;
  int unsigned sample_steps = 0;  // step requests of the current sample
  mfh_ts_step_t step_seen;
  mfh_ts_step_t step_last;  // last step the DUT asked for
  bit sw_step_request = 1'b0;  // software step, taken by the PHC in this cycle

  // EXCHANGE
  // The latest near ms of the current epoch, which the tests give each sm as
  // its pair the way the exchange would
  bit exchange_ms_valid = 1'b0;
  logic signed [DIFF_W-1:0] exchange_ms = '0;

  function automatic void error(string what);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("  cycle %0d: %s", cycle, what);
    end
  endfunction

  // MODEL
  task automatic model_reset();
    m_state    = SERVO_FREE_RUN;
    m_run      = 0;
    m_integral = 0;
    m_rate     = 0;
    m_pd       = 0;
    m_pd_valid = 0;
    m_pd_run   = 0;
    m_last     = '0;
    waiting.delete();
    busy              = 0;
    need_start        = 0;
    expect_overrun    = 0;
    cfg_prev          = cfg;
    cfg_prev.servo_en = 1'b0;
    epoch_prev        = '0;
    timeout_prev      = 0;
    write_prev        = 0;
    wdata_prev        = '0;
    enable_prev2      = 0;
    enable_gap        = 0;
    sample_steps      = 0;
  endtask

  function automatic mfh_ts_stamp_t master_stamp(mfh_ts_master_t m);
    mfh_ts_stamp_t s;
    s.epoch = '0;
    s.sec   = m.sec;
    s.ns    = m.ns;
    s.frac  = '0;
    return s;
  endfunction

  // A finished sample, as the specification's Servo section computes it.
  // c is the configuration of the cycle the sample ended in.
  task automatic model_finish(pending_t p, mfh_ts_cfg_t c, output logic [TS_COUNTERS-1:0] events,
                              output bit step_due, output mfh_ts_step_t step_value);
    mfh_ts_sample_t s = p.s;
    wide_t lim = limit_of(c);
    wide_t value = wide_t'($signed(s.value));
    events = '0;
    step_due = 0;
    step_value = '0;
    if (s.kind == SAMPLE_MS) begin
      m_last.t1 = master_stamp(s.master_stamp);
      m_last.t2 = s.local_stamp;
      m_last.ms = s.value;
      m_last.ms_far = s.far;
      m_last.offset_valid = 1'b0;
      if (s.far) begin
        events[CNT_FAR_SAMPLE] = 1'b1;
        if (p.enable) begin
          wide_t ds = wide_t'($signed(s.far_sec));
          wide_t dns = wide_t'($signed(s.far_ns));
          wide_t adjust = -(ds * GIGA + dns);
          wide_t sec = floor_div(adjust, wide_t'(GIGA));
          step_due = 1;
          step_value.set = 1'b0;
          step_value.sec = SEC_W'(sec);
          step_value.ns = NS_W'(adjust - sec * GIGA);
          step_value.frac = '0;
          m_integral = 0;
          m_rate = 0;
          m_run = 0;
          m_state = SERVO_FREE_RUN;
        end
      end else begin
        if (m_pd_valid) begin
          wide_t offset = value - m_pd - wide_t'($signed(c.asymmetry));
          wide_t magnitude;
          if (offset > (wide_t'(1) <<< 47) - 1) offset = (wide_t'(1) <<< 47) - 1;
          if (offset < -(wide_t'(1) <<< 47)) offset = -(wide_t'(1) <<< 47);
          magnitude = wabs(offset);
          m_last.offset = DIFF_W'(offset);
          m_last.offset_valid = 1'b1;
          if (p.enable) begin
            if ((m_state == SERVO_FREE_RUN) || ((magnitude > wide_t'(c.step_thresh)) && c.step_en))
            begin
              step_due = 1;
              step_value = floor_form(-offset);
              m_integral = 0;
              m_rate = 0;
              m_run = 0;
              m_state = SERVO_ACQUIRE;
            end else begin
              wide_t clamped = offset;
              wide_t p_term;
              wide_t i_term;
              bit hit = 0;
              if (magnitude > wide_t'(c.step_thresh)) begin
                clamped = (offset < 0) ? -wide_t'(c.step_thresh) : wide_t'(c.step_thresh);
                events[CNT_OFFSET_CLAMP] = 1'b1;
              end
              p_term = (wide_t'(c.kp) * clamped) >>> c.kp_shift;
              i_term = (wide_t'(c.ki) * clamped) >>> c.ki_shift;
              m_integral = clamp(m_integral - i_term, lim, hit);
              m_rate = clamp(m_integral - p_term, lim, hit);
              events[CNT_RATE_CLAMP] = hit;
              if (m_state == SERVO_HOLDOVER) begin
                m_state = SERVO_ACQUIRE;
                m_run   = 0;
              end
              if (m_state == SERVO_ACQUIRE) begin
                m_run = (magnitude < wide_t'(c.lock_thresh)) ? ((m_run == 255) ? 255 : m_run + 1) : 0;
                if (m_run >= ((c.lock_count == 0) ? 1 : int'(c.lock_count))) m_state = SERVO_LOCKED;
              end else if ((m_state == SERVO_LOCKED) && (magnitude > wide_t'(c.unlock_thresh))) begin
                m_state = SERVO_ACQUIRE;
                m_run   = 0;
              end
            end
          end
        end
      end
    end else begin
      m_last.t3 = s.local_stamp;
      m_last.t4 = master_stamp(s.master_stamp);
      m_last.sm = s.value;
      m_last.sm_far = s.far;
      if (s.far) begin
        events[CNT_FAR_SAMPLE] = 1'b1;
      end else if (!s.pair_valid) begin
        events[CNT_PD_UNPAIRED] = 1'b1;
      end else begin
        wide_t raw = (wide_t'($signed(s.pair)) + value) >>> 1;
        if (!m_pd_valid) begin
          m_pd = raw;
          m_pd_valid = 1;
          m_pd_run = 0;
        end else begin
          wide_t err = raw - m_pd;
          if ((c.pd_outlier != 0) && (wabs(err) > wide_t'(c.pd_outlier))) begin
            events[CNT_PD_OUTLIER] = 1'b1;
            m_pd_run = (m_pd_run == 255) ? 255 : m_pd_run + 1;
            if ((c.pd_restart != 0) && (m_pd_run >= int'(c.pd_restart))) begin
              events[CNT_PD_RESTART] = 1'b1;
              m_pd = raw;
              m_pd_run = 0;
            end
          end else begin
            bit filtered = (m_state == SERVO_LOCKED) || (m_state == SERVO_HOLDOVER);
            m_pd = m_pd + (err >>> (filtered ? c.pd_shift : 4'd0));
            m_pd_run = 0;
          end
        end
      end
      m_last.path_delay = DIFF_W'(m_pd);
    end
    m_last.rate = RATE_W'(m_rate);
  endtask

  // CYCLE MONITOR
  // Runs at the edge that ends cycle t, before the DUT's registers change.
  // A sample ends in the cycle before its report (new_sample_o or its
  // EPOCH_DISCARD event), and the inputs of that cycle act after it, as in
  // the specification's order of commit, Sync timeout, enable and RATE write.
  task automatic monitor_cycle();
    logic [TS_COUNTERS-1:0] sample_events = '0;
    bit step_due = 0;
    mfh_ts_step_t step_value;
    bit discard = cnt_ev[CNT_EPOCH_DISCARD];

    // Counter events
    for (int c = 0; c < TS_COUNTERS; c++) begin
      if (cnt_ev[c]) seen_count[c]++;
    end
    if ((cnt_ev & ~OWNED) != '0) error($sformatf("counter event outside the servo: %h", cnt_ev));
    if (cnt_ev[CNT_SAMPLE_OVERRUN] != expect_overrun) begin
      error($sformatf(
            "SAMPLE_OVERRUN event %0b, expected %0b", cnt_ev[CNT_SAMPLE_OVERRUN], expect_overrun));
    end

    // Step requests
    if (step_valid) begin
      steps_seen++;
      sample_steps++;
      step_seen = step;
      step_last = step;
      if (!busy) error("step request with no sample in processing");
    end
    if (step_request && busy && (step_epoch !== current.s.epoch)) begin
      error($sformatf(
            "step request with epoch %0d, its sample's is %0d", step_epoch, current.s.epoch));
    end

    // Sample reports. A sample is dropped when its epoch has gone at its
    // start or in its last cycle.
    if (new_sample || discard) begin
      bit drop = current.stale || (current.s.epoch != epoch_prev);
      if (!busy) begin
        error("report with no sample in processing");
      end else if (new_sample && discard) begin
        error("sample both finished and discarded");
      end else if (discard) begin
        discarded++;
        if (!drop) error("sample discarded for its epoch, expected to be used");
        sample_events[CNT_EPOCH_DISCARD] = 1'b1;
      end else begin
        finished++;
        if (drop) error("sample used, expected an EPOCH_DISCARD");
        model_finish(current, cfg_prev, sample_events, step_due, step_value);
        if (last !== m_last) begin
          error($sformatf("last sample %p, expected %p", last, m_last));
        end
      end
      if (sample_steps != int'(step_due)) begin
        error($sformatf("%0d step requests, expected %0d", sample_steps, step_due));
      end else if (step_due && (step_seen !== step_value)) begin
        error($sformatf("step %p, expected %p", step_seen, step_value));
      end
      if (cycle - current.popped > FINISH_CYCLES + 1) begin
        error($sformatf("sample took %0d cycles", cycle - current.popped - 1));
      end
      for (int c = 0; c < TS_COUNTERS; c++) begin
        if (sample_events[c]) expect_count[c]++;
      end
      busy = 0;
      sample_steps = 0;
    end else if (busy && (cycle - current.popped > FINISH_CYCLES + 1)) begin
      error("sample not finished within 64 cycles");
      busy = 0;
    end
    if ((cnt_ev & SAMPLE_EVENTS) != sample_events) begin
      error($sformatf("sample counter events %h, expected %h", cnt_ev & SAMPLE_EVENTS, sample_events
            ));
    end

    // Inputs of the cycle before
    if (timeout_prev && ((m_state == SERVO_ACQUIRE) || (m_state == SERVO_LOCKED))) begin
      m_state = SERVO_HOLDOVER;
      m_rate  = m_integral;
    end
    // A sample that read SERVO_EN set acts as an enabled servo until its
    // last cycle, and the enable acts after it there.
    if (busy && current.enable && (current.popped < cycle - 1)) begin
      if (!cfg_prev.servo_en) enable_gap = 1;
    end else begin
      if (!cfg_prev.servo_en) begin
        m_state = SERVO_FREE_RUN;
        m_run   = 0;
      end else if (!enable_prev2 || enable_gap) begin
        m_integral = m_rate;
        m_state    = SERVO_FREE_RUN;
        m_run      = 0;
      end
      enable_gap = 0;
    end
    if (write_prev) begin
      bit hit = 0;
      m_rate = clamp(wide_t'($signed(wdata_prev)), limit_of(cfg_prev), hit);
    end

    // A sample that left the queue in the cycle before reads its epoch now
    if (need_start) begin
      current.stale = (current.s.epoch != epoch);
      need_start = 0;
    end

    // Outputs of this cycle
    if (state !== m_state) error($sformatf("state %s, expected %s", state.name(), m_state.name()));
    if (rate !== RATE_W'(m_rate)) error($sformatf("rate %0d, expected %0d", rate, m_rate));
    if (pd_valid !== m_pd_valid)
      error($sformatf("pd_valid %0b, expected %0b", pd_valid, m_pd_valid));

    // Queue of two: a sample formed while two wait is dropped. Processing
    // starts in the cycle after a sample is queued or the last one reported.
    expect_overrun = sample_valid && (waiting.size() == SAMPLE_QUEUE);
    if (!busy && (waiting.size() != 0)) begin
      current = waiting.pop_front();
      current.popped = cycle;
      current.enable = cfg.servo_en;
      busy = 1;
      need_start = 1;
    end
    if (sample_valid && !expect_overrun) begin
      pending_t entry;
      entry.s = sample;
      entry.arrival = cycle;
      entry.popped = 0;
      entry.enable = 0;
      entry.stale = 0;
      waiting.push_back(entry);
    end
    if (expect_overrun) expect_count[CNT_SAMPLE_OVERRUN]++;

    enable_prev2 = cfg_prev.servo_en;
    cfg_prev     = cfg;
    epoch_prev   = epoch;
    timeout_prev = sync_timeout;
    write_prev   = rate_write;
    wdata_prev   = rate_wdata;
  endtask

  // The PHC takes a servo step or a software step in the cycle it is given,
  // and the epoch is one higher from the next cycle
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      monitor_cycle();
      if (step_valid || sw_step_request) begin
        epoch <= epoch + EPOCH_W'(1);
        exchange_ms_valid <= 1'b0;
      end
    end
  end

  `include "tests_ts_servo.svh"

endmodule
