package mfh_ts_tb_model_pkg;
  import mfh_ts_pkg::*;
  import mfh_ts_tb_frame_pkg::*;

  typedef logic signed [127:0] wide_t;

  localparam longint NS_SEC = 64'd1_000_000_000;
  localparam longint SFRAC_SEC = NS_SEC * 65536;  // one second in 2^-16 ns
  localparam wide_t SEC_MOD = wide_t'(1) <<< SEC_W;
  localparam longint DIFF_MIN = -(64'sd1 <<< (DIFF_W - 1));
  localparam longint DIFF_MAX = (64'sd1 <<< (DIFF_W - 1)) - 1;
  localparam int PAIR_GAP = 6;  // an ms pairs with a report this many cycles after its message

  // Outcome of a received frame at the tap
  typedef enum int {
    RX_IGNORED,
    RX_OUT_BAD,
    RX_OUT_MALFORMED,
    RX_OUT_FOREIGN,
    RX_OUT_NO_TS,
    RX_TAKEN
  } rx_outcome_e;

  // A counter or IRQ_STATUS event and the cycles in which the core may count it
  typedef struct {
    int kmin;
    int kmax;
  } count_window_t;

  // Count cycles after the port cycle of an event that the bench assumes for
  // the tap's checks, the exchange, the servo's queue and the Sync timeout.
  // The windows of DELAY_REQ_TX, SERVO_STEP and STEP_DROPPED are exact.
  localparam int TAP_LAT = 8;
  localparam int EXCHANGE_LAT = 12;
  localparam int SERVO_LAT = 240;
  localparam int DREQ_DUE_LAT = 400;  // a due Delay_Req leaves after the latency and one egress frame

  // ARITHMETIC HELPERS
  function automatic wide_t floor_div(wide_t a, wide_t b);
    wide_t q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic wide_t floor_mod(wide_t a, wide_t b);
    return a - floor_div(a, b) * b;
  endfunction

  function automatic longint sat_diff(wide_t v);
    if (v > wide_t'(DIFF_MAX)) return DIFF_MAX;
    if (v < wide_t'(DIFF_MIN)) return DIFF_MIN;
    return longint'(v);
  endfunction

  function automatic longint abs_l(longint v);
    return v < 0 ? -v : v;
  endfunction

  function automatic longint sext48(logic [DIFF_W-1:0] v);
    return longint'($signed(v));
  endfunction

  // Floor-form step from a signed amount in 2^-32 ns
  function automatic mfh_ts_step_t step_of_units(wide_t amount);
    mfh_ts_step_t s;
    wide_t per_sec, sec, rest;
    per_sec = wide_t'(NS_SEC) <<< 32;
    sec = floor_div(amount, per_sec);
    rest = amount - sec * per_sec;
    s.set = 1'b0;
    s.sec = SEC_W'(sec);
    s.ns = NS_W'(rest >>> 32);
    s.frac = FRAC_W'(rest);
    return s;
  endfunction

  function automatic string stamp_str(mfh_ts_stamp_t s);
    return $sformatf("%0d.%09d+%0d/65536 e%0d", s.sec, s.ns, s.frac, s.epoch);
  endfunction

  // Local timestamp from a latched stamp, a phase and a signed correction in 2^-16 ns
  function automatic mfh_ts_stamp_t local_stamp(mfh_ts_stamp_t latched, logic [PHASE_W-1:0] phase,
                                                longint correction, logic [INC_W-1:0] inc_nominal);
    longint v;
    longint interp;
    mfh_ts_stamp_t s;
    logic [SEC_W-1:0] sec;
    interp = longint'((64'(phase) * 64'(inc_nominal)) >> 24);
    v = longint'(latched.ns) * 65536 + longint'(latched.frac) + interp + correction;
    sec = latched.sec;
    if (v < 0) begin
      v   = v + SFRAC_SEC;
      sec = sec - 1;
    end else if (v >= SFRAC_SEC) begin
      v   = v - SFRAC_SEC;
      sec = sec + 1;
    end
    s.epoch = latched.epoch;
    s.sec = sec;
    s.ns = NS_W'(v >>> 16);
    s.frac = SFRAC_W'(v);
    return s;
  endfunction

  // SAMPLE
  class ts_sample;
    mfh_ts_sample_e kind;
    bit far;
    longint value;
    wide_t ds;
    longint dns;
    logic [EPOCH_W-1:0] epoch;
    mfh_ts_stamp_t local_ts;
    mfh_ts_master_t master_ts;
    int cycle;
    bit pair_valid;  // sm only: the ms its exchange took when its report came
    longint pair;
    // servo results, for the tests
    bit used;
    bit epoch_dropped;
    bit offset_valid;
    longint offset;
    longint pd_after;
    bit pd_valid_after;
    bit stepped;
    mfh_ts_state_e state_after;
    longint rate_after;
  endclass

  function automatic ts_sample form_sample(mfh_ts_sample_e kind, mfh_ts_stamp_t a,
                                           mfh_ts_master_t b, wide_t correction);
    ts_sample s;
    wide_t full;
    s = new();
    s.kind = kind;
    s.local_ts = a;
    s.master_ts = b;
    s.epoch = a.epoch;
    s.ds = wide_t'({1'b0, a.sec}) - wide_t'({1'b0, b.sec});
    s.dns = longint'(a.ns) - longint'(b.ns);
    full = s.ds * wide_t'(SFRAC_SEC) + wide_t'(s.dns) * 65536 + wide_t'(a.frac);
    // ms is local minus master, sm master minus local, each less its correction
    full = (kind == SAMPLE_MS ? full : -full) - correction;
    s.far = !(s.ds >= -1 && s.ds <= 1) || full < -(wide_t'(1) <<< 47) || full >= (wide_t'(1) <<< 47);
    s.value = s.far ? 0 : longint'(full);
    return s;
  endfunction

  // REFERENCE MODEL
  class ts_model;
    mfh_ts_cfg_t cfg;
    logic [EPOCH_W-1:0] epoch;
    longint unsigned counters[TS_COUNTERS];
    int errors;
    string messages[$];
    int last_event_cycle;
    logic [3:0] irq_events;  // IRQ_STATUS bits raised since the test last cleared them

    // event log for reads in busy traffic
    count_window_t cnt_log[TS_COUNTERS][$];
    count_window_t irq_log[4][$];
    int now;
    int last_counted;  // the counter of the latest event
    int lat_lo;
    int lat_hi;

    // exchange
    bit await_fu;
    mfh_ts_stamp_t held_t2;
    logic [SEQ_W-1:0] held_seq;
    wide_t held_corr;
    bit dreq_out;
    logic [SEQ_W-1:0] dreq_seq;
    bit dreq_has_t3;
    mfh_ts_stamp_t dreq_t3;
    bit dreq_pair_valid;
    longint dreq_pair;
    longint ex_ms[$];  // near ms of the current epoch, with the tap cycle of their message
    int ex_ms_cycle[$];
    int unsigned dreq_next_seq;
    bit dreq_skip_ok;  // the test lets due Delay_Reqs be replaced before they leave
    int dreq_skipped;
    int dreq_count;
    int dreq_last_cycle;
    int first_sync_cycle;
    bit sync_seen;
    int last_sync_cycle;
    bit timeout_armed;
    int syncs_taken;

    // servo
    mfh_ts_state_e state;
    int lock_run;
    longint integral;
    longint rate;
    bit pd_valid;
    longint pd;
    int pd_run;
    mfh_ts_last_t last;
    mfh_ts_step_t steps[$];  // servo steps the PHC has still to take
    int step_cycles[$];
    ts_sample samples[$];
    int sample_count;

    // t2 and t3 as the model formed them, with their sources
    mfh_ts_stamp_t t2_log[$];
    mfh_ts_stamp_t t3_log[$];
    int stat_ms;
    int stat_sm;
    int stat_offsets;
    int stat_steps;

    function new();
      reset();
    endfunction

    function void error(int cycle, string text);
      errors++;
      if (messages.size() < 30) messages.push_back($sformatf("cycle %0d: %s", cycle, text));
      if (errors <= 30) $display("MODEL ERROR cycle %0d: %s", cycle, text);
    endfunction

    function void reset();
      epoch = '0;
      foreach (counters[c]) counters[c] = 0;
      await_fu = 0;
      dreq_out = 0;
      dreq_has_t3 = 0;
      dreq_next_seq = 0;
      dreq_count = 0;
      dreq_last_cycle = -1;
      first_sync_cycle = -1;
      sync_seen = 0;
      timeout_armed = 0;
      syncs_taken = 0;
      state = SERVO_FREE_RUN;
      lock_run = 0;
      integral = 0;
      rate = 0;
      pd_valid = 0;
      pd = 0;
      pd_run = 0;
      ex_ms.delete();
      ex_ms_cycle.delete();
      dreq_pair_valid = 0;
      last = '0;
      steps.delete();
      step_cycles.delete();
      last_event_cycle = -1000000;
      irq_events = 4'b0100;  // the first cycle after reset is a step cycle
      foreach (cnt_log[c]) cnt_log[c].delete();
      foreach (irq_log[b]) irq_log[b].delete();
      at(0, 0, 0);
    endfunction

    // Port cycle of the events that follow and their count window
    function void at(int cycle, int lo, int hi);
      now = cycle;
      lat_lo = lo;
      lat_hi = hi;
    endfunction

    function void irq_event(int index, int kmin, int kmax);
      irq_log[index].push_back('{kmin, kmax});
      irq_events[index] = 1;
    endfunction

    function void count(mfh_ts_cnt_e c);
      if (counters[c] != 64'hFFFF_FFFF) counters[c]++;
      last_counted = c;
      cnt_log[c].push_back('{now + lat_lo, now + lat_hi});
      if (CNT_ERROR_MASK[c]) irq_event(3, now + lat_lo, now + lat_hi);
    endfunction

    // Events of counter c that a read in access cycle r after a clear in
    // access cycle w must show (definite) and may show (possible)
    function void count_range(int c, int w, int r, output int definite, output int possible);
      definite = 0;
      possible = 0;
      foreach (cnt_log[c][i]) begin
        if (cnt_log[c][i].kmin >= w && cnt_log[c][i].kmax < r) definite++;
        if (cnt_log[c][i].kmax >= w && cnt_log[c][i].kmin < r) possible++;
      end
    endfunction

    function void irq_range(int index, int w, int r, output int definite, output int possible);
      definite = 0;
      possible = 0;
      foreach (irq_log[index][i]) begin
        if (irq_log[index][i].kmin >= w && irq_log[index][i].kmax < r) definite++;
        if (irq_log[index][i].kmax >= w && irq_log[index][i].kmin < r) possible++;
      end
    endfunction

    function longint lim();
      return cfg.rate_limit < RATE_LIMIT_MAX ? longint'(cfg.rate_limit) : longint'(RATE_LIMIT_MAX);
    endfunction

    function longint clamp(longint v, output bit hit);
      hit = 0;
      if (v > lim()) begin
        hit = 1;
        return lim();
      end
      if (v < -lim()) begin
        hit = 1;
        return -lim();
      end
      return v;
    endfunction

    // A step of the PHC by software or the servo changes the epoch and drops the latest ms
    function void phc_stepped();
      epoch = epoch + 1;
      ex_ms.delete();
      ex_ms_cycle.delete();
      irq_events[2] = 1;
    endfunction

    // RECEIVE TAP
    function rx_outcome_e rx_frame(int cycle, ts_frame f, mfh_ts_rx_ts_t rx_ts, bit bad);
      int h;
      int n;
      logic [3:0] msg_type;
      logic [15:0] length;
      logic [15:0] need;
      logic [15:0] et;
      logic [31:0] body_ns;
      logic [79:0] source_port;
      logic [79:0] req_port;
      mfh_ts_master_t body;
      logic [SEQ_W-1:0] seq;
      wide_t corr;
      bit two_step;
      logic [7:0] b[$];

      // only the first two beats are parsed
      n = f.bytes();
      for (int i = 0; i < 2 * TS_KEEP_W; i++)
      b.push_back(i < TS_KEEP_W * f.data.size() ? f.data[i/TS_KEEP_W][8*(i%TS_KEEP_W)+:8] : 8'h00);

      et = 16'(get_field(b, 12, 2));
      if (et == ETYPE_PTP) h = 14;
      else if (et == ETYPE_VLAN && 16'(get_field(b, 16, 2)) == ETYPE_PTP) h = 18;
      else return RX_IGNORED;
      if (n < h + 1) return RX_IGNORED;
      msg_type = b[h][3:0];
      if (!(msg_type inside {MSG_SYNC, MSG_FOLLOW_UP, MSG_DELAY_RESP})) return RX_IGNORED;
      last_event_cycle = cycle;
      tick(cycle);
      at(cycle, 0, TAP_LAT);

      if (bad) begin
        count(CNT_RX_BAD);
        return RX_OUT_BAD;
      end

      length = 16'(get_field(b, h + 2, 2));
      need = (msg_type == MSG_DELAY_RESP) ? 16'd54 : 16'd44;
      body_ns = 32'(get_field(b, h + 40, 4));
      if (b[h+1][3:0] != 4'd2 || length != need || n < h + int'(need) || body_ns >= 32'(NS_SEC)) begin
        count(CNT_RX_MALFORMED);
        return RX_OUT_MALFORMED;
      end

      source_port = 80'(get_field(b, h + 20, 10));
      req_port = 80'(get_field(b, h + 44, 10));
      if (b[h+4] != cfg.domain || source_port != cfg.parent_port ||
          (msg_type == MSG_DELAY_RESP && req_port != cfg.own_port)) begin
        count(CNT_RX_FOREIGN);
        return RX_OUT_FOREIGN;
      end

      if (msg_type == MSG_SYNC && !rx_ts.valid) begin
        count(CNT_RX_NO_TS);
        return RX_OUT_NO_TS;
      end

      body.sec = SEC_W'(get_field(b, h + 34, 6));
      body.ns = NS_W'(body_ns);
      seq = SEQ_W'(get_field(b, h + 30, 2));
      corr = wide_t'($signed(64'(get_field(b, h + 8, 8))));
      two_step = b[h+6][1];
      at(cycle, 1, EXCHANGE_LAT);
      case (msg_type)
        MSG_SYNC:
        sync_msg_in(cycle, two_step, seq, corr, body, local_stamp(
                    rx_ts.stamp, rx_ts.phase, -longint'(cfg.rx_latency), cfg.inc_nominal));
        MSG_FOLLOW_UP: follow_up_in(cycle, seq, corr, body);
        default: delay_resp_in(cycle, seq, corr, body);
      endcase
      return RX_TAKEN;
    endfunction

    // EXCHANGE
    function void sync_msg_in(int cycle, bit two_step, logic [SEQ_W-1:0] seq, wide_t corr,
                              mfh_ts_master_t body, mfh_ts_stamp_t t2);
      tick(cycle);
      if (t2.epoch != epoch) begin
        count(CNT_EPOCH_DISCARD);
        return;
      end
      count(CNT_SYNC_RX);
      syncs_taken++;
      if (!sync_seen) first_sync_cycle = cycle;
      sync_seen = 1;
      last_sync_cycle = cycle;
      timeout_armed = 1;
      if (await_fu) begin
        count(CNT_SYNC_DISCARDED);
        await_fu = 0;
      end
      t2_log.push_back(t2);
      if (!two_step) begin
        ms_in(cycle, form_sample(SAMPLE_MS, t2, body, corr));
      end else begin
        await_fu  = 1;
        held_t2   = t2;
        held_seq  = seq;
        held_corr = corr;
      end
    endfunction

    function void follow_up_in(int cycle, logic [SEQ_W-1:0] seq, wide_t corr, mfh_ts_master_t body);
      tick(cycle);
      if (!await_fu) begin
        count(CNT_FOLLOW_UP_UNMATCHED);
        return;
      end
      if (seq != held_seq) begin
        count(CNT_FOLLOW_UP_UNMATCHED);
        count(CNT_SYNC_DISCARDED);
        await_fu = 0;
        return;
      end
      await_fu = 0;
      if (held_t2.epoch != epoch) begin
        count(CNT_EPOCH_DISCARD);
        return;
      end
      count(CNT_FOLLOW_UP_RX);
      ms_in(cycle, form_sample(SAMPLE_MS, held_t2, body, held_corr + corr));
    endfunction

    function void ms_in(int cycle, ts_sample s);
      exchange_ms(cycle, s);
      servo_in(cycle, s);
    endfunction

    // A Delay_Req seen leaving on the MAC port
    function void dreq_sent(int cycle, logic [SEQ_W-1:0] seq);
      tick(cycle);
      last_event_cycle = cycle;
      at(cycle, -DREQ_DUE_LAT, 0);
      // Delay_Reqs replaced before they left keep their numbers off the wire,
      // and each was the outstanding exchange from its due cycle
      if (dreq_skip_ok && SEQ_W'(seq - SEQ_W'(dreq_next_seq)) < SEQ_W'(8)) begin
        while (SEQ_W'(dreq_next_seq) != seq) begin
          if (dreq_out) count(CNT_DELAY_RESP_TIMEOUT);
          dreq_out = 1;
          dreq_has_t3 = 0;
          dreq_next_seq++;
          dreq_skipped++;
        end
      end
      if (seq != SEQ_W'(dreq_next_seq))
        error(cycle, $sformatf("Delay_Req sequenceId %0d, expected %0d", seq, dreq_next_seq));
      dreq_next_seq = int'(seq) + 1;
      if (dreq_out) count(CNT_DELAY_RESP_TIMEOUT);
      at(cycle, 0, 0);
      dreq_out = 1;
      dreq_seq = seq;
      dreq_has_t3 = 0;
      dreq_count++;
      count(CNT_DELAY_REQ_TX);
      dreq_last_cycle = cycle;
    endfunction

    function void tx_report(int cycle, mfh_ts_tx_report_t report);
      mfh_ts_stamp_t t3;
      tick(cycle);
      last_event_cycle = cycle;
      at(cycle, 1, EXCHANGE_LAT);
      if (dreq_out && report.tag == dreq_seq && !dreq_has_t3) begin
        t3 = local_stamp(report.stamp, report.phase, longint'(cfg.tx_latency), cfg.inc_nominal);
        dreq_has_t3 = 1;
        dreq_t3 = t3;
        dreq_pair_valid = 0;
        for (int i = ex_ms.size() - 1; i >= 0; i--) begin
          if (ex_ms_cycle[i] <= cycle - PAIR_GAP) begin
            dreq_pair_valid = 1;
            dreq_pair = ex_ms[i];
            break;
          end
        end
        t3_log.push_back(t3);
      end else begin
        count(CNT_TX_REPORT_STALE);
      end
    endfunction

    function void delay_resp_in(int cycle, logic [SEQ_W-1:0] seq, wide_t corr,
                                mfh_ts_master_t body);
      tick(cycle);
      if (!dreq_out || seq != dreq_seq) begin
        count(CNT_DELAY_RESP_UNMATCHED);
        return;
      end
      dreq_out = 0;
      if (!dreq_has_t3) begin
        count(CNT_TX_REPORT_MISSING);
        return;
      end
      if (dreq_t3.epoch != epoch) begin
        count(CNT_EPOCH_DISCARD);
        return;
      end
      count(CNT_DELAY_RESP_RX);
      begin
        ts_sample s;
        s = form_sample(SAMPLE_SM, dreq_t3, body, corr);
        s.pair_valid = dreq_pair_valid;
        s.pair = dreq_pair;
        servo_in(cycle, s);
      end
    endfunction

    // Sync timeout at the tap cycles of the Syncs. Called every cycle and
    // before every event.
    function void tick(int cycle);
      if (timeout_armed && cfg.sync_timeout != 0 &&
          longint'(cycle) >= longint'(last_sync_cycle) + longint'(cfg.sync_timeout)) begin
        int save_now, save_lo, save_hi;
        save_now = now;
        save_lo = lat_lo;
        save_hi = lat_hi;
        at(cycle, 0, EXCHANGE_LAT);
        timeout_armed = 0;
        count(CNT_SYNC_TIMEOUT);
        last_event_cycle = cycle;
        if (await_fu) begin
          await_fu = 0;
          count(CNT_SYNC_DISCARDED);
        end
        if (cfg.servo_en && (state == SERVO_ACQUIRE || state == SERVO_LOCKED)) begin
          state = SERVO_HOLDOVER;
          rate = integral;
          irq_event(1, now + lat_lo, now + lat_hi);
        end
        at(save_now, save_lo, save_hi);
      end
    endfunction

    // SERVO
    // The exchange keeps every near ms of the current epoch for the pairing
    function void exchange_ms(int cycle, ts_sample s);
      if (s.far || s.epoch != epoch) return;
      ex_ms.push_back(s.value);
      ex_ms_cycle.push_back(cycle);
      if (ex_ms.size() > 8) begin
        void'(ex_ms.pop_front());
        void'(ex_ms_cycle.pop_front());
      end
    endfunction

    function bit ex_ms_valid();
      return ex_ms.size() > 0;
    endfunction

    function void servo_in(int cycle, ts_sample s);
      mfh_ts_state_e was;
      was = state;
      at(cycle, 1, SERVO_LAT);
      s.cycle = cycle;
      last_event_cycle = cycle;
      samples.push_back(s);
      sample_count++;
      if (s.epoch != epoch) begin
        count(CNT_EPOCH_DISCARD);
        s.epoch_dropped = 1;
        record(s);
        return;
      end
      if (s.kind == SAMPLE_SM) servo_sm(cycle, s);
      else servo_ms(cycle, s);
      last.rate = RATE_W'(rate);
      irq_event(0, now + lat_lo, now + lat_hi);
      if (state != was) irq_event(1, now + lat_lo, now + lat_hi);
      if ($test$plusargs("TRACE"))
        $display(
            "TRACE %0d local %s master %0d.%09d",
            cycle,
            stamp_str(
                s.local_ts
            ),
            s.master_ts.sec,
            s.master_ts.ns
        );
      if ($test$plusargs("TRACE"))
        $display(
            "TRACE %0d %s far %0b value %0d offset %0d pd %0d rate %0d I %0d state %s",
            cycle,
            s.kind.name(),
            s.far,
            s.value,
            s.offset,
            pd,
            rate,
            integral,
            state.name()
        );
      record(s);
    endfunction

    function void record(ts_sample s);
      s.pd_after = pd;
      s.pd_valid_after = pd_valid;
      s.state_after = state;
      s.rate_after = rate;
    endfunction

    function void servo_sm(int cycle, ts_sample s);
      longint raw;
      longint e;
      stat_sm++;
      last.t3 = s.local_ts;
      last.t4 = '{epoch: '0, sec: s.master_ts.sec, ns: s.master_ts.ns, frac: '0};
      last.sm = DIFF_W'(s.value);
      last.sm_far = s.far;
      if (s.far) begin
        count(CNT_FAR_SAMPLE);
        last.path_delay = DIFF_W'(pd);
        return;
      end
      if (!s.pair_valid) begin
        count(CNT_PD_UNPAIRED);
        last.path_delay = DIFF_W'(pd);
        return;
      end
      s.used = 1;
      raw = (s.pair + s.value) >>> 1;
      if (!pd_valid) begin
        pd = raw;
        pd_valid = 1;
        pd_run = 0;
      end else begin
        e = raw - pd;
        if (cfg.pd_outlier != 0 && abs_l(e) > longint'(cfg.pd_outlier)) begin
          count(CNT_PD_OUTLIER);
          if (pd_run < 255) pd_run++;
          if (cfg.pd_restart != 0 && pd_run >= int'(cfg.pd_restart)) begin
            pd = raw;
            pd_run = 0;
            count(CNT_PD_RESTART);
          end
        end else begin
          // the filter takes every sample whole until the servo locks
          pd = pd + (e >>> ((state == SERVO_LOCKED || state == SERVO_HOLDOVER) ? cfg.pd_shift : 0));
          pd_run = 0;
        end
      end
      last.path_delay = DIFF_W'(pd);
    endfunction

    function void servo_ms(int cycle, ts_sample s);
      longint o;
      stat_ms++;
      last.t1 = '{epoch: '0, sec: s.master_ts.sec, ns: s.master_ts.ns, frac: '0};
      last.t2 = s.local_ts;
      last.ms = DIFF_W'(s.value);
      last.ms_far = s.far;
      last.offset_valid = 1'b0;
      if (s.far) begin
        count(CNT_FAR_SAMPLE);
        if (cfg.servo_en) begin
          servo_step(cycle, step_of_units(-(s.ds * wide_t'(NS_SEC) + wide_t'(s.dns)) <<< 32));
          s.stepped = 1;
          integral = 0;
          rate = 0;
          state = SERVO_FREE_RUN;
          lock_run = 0;
        end
        return;
      end
      if (!pd_valid) return;
      o = sat_diff(wide_t'(s.value) - wide_t'(pd) - wide_t'(cfg.asymmetry));
      stat_offsets++;
      s.offset_valid = 1;
      s.offset = o;
      last.offset = DIFF_W'(o);
      last.offset_valid = 1'b1;
      if (cfg.servo_en) act(cycle, s, o);
    endfunction

    function void servo_step(int cycle, mfh_ts_step_t step);
      steps.push_back(step);
      step_cycles.push_back(cycle);
      stat_steps++;
      phc_stepped();
    endfunction

    function void act(int cycle, ts_sample s, longint o);
      longint oc;
      wide_t p;
      wide_t q;
      bit hit_i;
      bit hit_r;
      if (state == SERVO_FREE_RUN || (abs_l(o) > longint'(cfg.step_thresh) && cfg.step_en)) begin
        servo_step(cycle, step_of_units(-(wide_t'(o) <<< 16)));
        s.stepped = 1;
        integral = 0;
        rate = 0;
        state = SERVO_ACQUIRE;
        lock_run = 0;
        return;
      end
      oc = o;
      if (abs_l(o) > longint'(cfg.step_thresh)) begin
        oc = o < 0 ? -longint'(cfg.step_thresh) : longint'(cfg.step_thresh);
        count(CNT_OFFSET_CLAMP);
      end

      // PI
      p = (wide_t'({1'b0, cfg.kp}) * wide_t'(oc)) >>> cfg.kp_shift;
      q = (wide_t'({1'b0, cfg.ki}) * wide_t'(oc)) >>> cfg.ki_shift;
      integral = clamp_wide(wide_t'(integral) - q, hit_i);
      rate = clamp_wide(wide_t'(integral) - p, hit_r);
      if (hit_i || hit_r) count(CNT_RATE_CLAMP);

      // lock
      if (state == SERVO_HOLDOVER) begin
        state = SERVO_ACQUIRE;
        lock_run = 0;
      end
      if (state == SERVO_ACQUIRE) begin
        if (abs_l(o) < longint'(cfg.lock_thresh)) begin
          if (lock_run < 255) lock_run++;
        end else lock_run = 0;
        if (lock_run >= (cfg.lock_count == 0 ? 1 : int'(cfg.lock_count))) state = SERVO_LOCKED;
      end else if (state == SERVO_LOCKED) begin
        if (abs_l(o) > longint'(cfg.unlock_thresh)) begin
          state = SERVO_ACQUIRE;
          lock_run = 0;
        end
      end
    endfunction

    function longint clamp_wide(wide_t v, output bit hit);
      hit = 0;
      if (v > wide_t'(lim())) begin
        hit = 1;
        return lim();
      end
      if (v < -wide_t'(lim())) begin
        hit = 1;
        return -lim();
      end
      return longint'(v);
    endfunction

    // SOFTWARE
    // CTRL written in access cycle w, seen from w + 1
    function void ctrl_write(int cycle, logic [31:0] value);
      bit was_en;
      was_en = cfg.servo_en;
      tick(cycle);
      cfg.servo_en = value[0];
      cfg.step_en = value[1];
      cfg.dreq_en = value[2];
      cfg.vlan_en = value[3];
      last_event_cycle = cycle;
      if (state != SERVO_FREE_RUN && was_en != cfg.servo_en) irq_event(1, cycle, cycle + 3);
      if (was_en && !cfg.servo_en) begin
        state = SERVO_FREE_RUN;
        lock_run = 0;
      end
      if (!was_en && cfg.servo_en) begin
        integral = rate;
        state = SERVO_FREE_RUN;
        lock_run = 0;
      end
    endfunction

    function void rate_write(int cycle, logic [31:0] value);
      bit hit;
      tick(cycle);
      last_event_cycle = cycle;
      rate = clamp(longint'($signed(value)), hit);
    endfunction

    // SET or ADJUST taken by the PHC
    function void sw_step(int cycle);
      tick(cycle);
      last_event_cycle = cycle;
      phc_stepped();
    endfunction

    // The PHC took a servo step. A step the PHC dropped for a software
    // command in the same cycle is counted by the caller.
    function bit step_taken(int cycle, output mfh_ts_step_t step);
      if (steps.size() == 0) return 0;
      step = steps.pop_front();
      void'(step_cycles.pop_front());
      at(cycle, 1, 1);
      count(CNT_SERVO_STEP);
      return 1;
    endfunction

    // The software command's step stands for both, so the epoch rises once.
    // The cycle is the one in which the PHC took software's command.
    function void step_dropped(int cycle);
      if (steps.size() == 0) return;
      void'(steps.pop_front());
      void'(step_cycles.pop_front());
      at(cycle, 1, 1);
      count(CNT_STEP_DROPPED);
      epoch = epoch - 1;
    endfunction

  endclass

endpackage
