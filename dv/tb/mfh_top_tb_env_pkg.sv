package mfh_top_tb_env_pkg;
  import mfh_pkg::*;
  import mfh_top_tb_cfg_pkg::*;
  import mfh_top_tb_model_pkg::*;
  import mfh_top_tb_frame_pkg::*;
  import mfh_top_tb_ul_model_pkg::*;

  localparam int HIST_MASK = (1 << HIST_BITS) - 1;
  localparam int PACER_WINDOW = 320;  // 1 us
  localparam int STALL_REACH = 600;  // a stall this close relaxes the pacer window
  localparam int STALL_BEATS = 16;  // beats a stalled port may hold behind its output

  typedef enum int {
    TREADY_HIGH,
    TREADY_RANDOM,
    TREADY_BURSTY
  } tready_mode_e;

  // One combiner symbol, beats K or as a test asks
  class comb_job;
    int unsigned label;
    int start_cycle;
    bit exact;
    int beats;
    bit first;
  endclass

  // One frame seen on the MAC transmit port
  class tx_rec;
    mfh_hdr_t hdr;
    int bytes;
    int o_first;
    int last_take;
    bit killed;
  endclass

  // Test environment: port drivers' state, register access, schedule and tests
  class tb_env;
    virtual mfh_top_tb_if vif;

    // MAC source state
    tb_frame tx_queue[$];
    tb_frame tx_frame;
    int tx_beat;
    bit ax_taken;  // beat of the cycle just ended was accepted
    int tx_frames_sent;

    // combiner state
    comb_job comb_q[$];
    comb_job comb_cur;
    int comb_k;

    // MAC transmit state
    tready_mode_e tready_mode;
    int tready_pct;
    bit tready_hold;  // test holds tready low
    int hold_until;  // tready_hold ends in this cycle when set
    int stall_on;  // 1 holds tready on a first beat, 2 on a last beat
    int stall_len;
    int stall_times;
    int stall_left;
    int stall_seen_cycle;  // cycle the last triggered stall began
    int burst_left;
    bit burst_level;
    tx_rec tx_log[$];
    tx_rec tx_cur;
    bit tx_prev_stalled;
    logic [BEAT_W+KEEP_W+1:0] tx_prev_beat;
    int tx_stall_last;
    int tx_stalls;
    int pw_cycle[$];
    int pw_bytes[$];
    int pw_worst_permille;
    int pw_windows;

    // sampler state
    cyc_rec_t log_q[$];
    ul_rec_t ul_q[$];
    int log_cycle;
    logic [31:0] apb_rdata_seen;
    logic apb_err_seen;
    logic apb_ready_seen;
    bit model_blocked_reported;
    bit pre_in_symbol;
    // BENCH STATE
    tb_model model;
    tb_ul_model ul;
    string test_name;
    int max_cycles;
    int bench_errors;
    string bench_messages[$];
    int rst_low_from;
    int rst_release;
    bit checks_on;

    // measured figures
    int stall_cycles;
    int playout_gaps;
    int first_exact_pass;
    int first_exact_fail;
    int first_exact_unknown;

    function void bench_error(string text);
      bench_errors++;
      if (bench_messages.size() < 30)
        bench_messages.push_back($sformatf("cycle %0d: %s", vif.cyc, text));
      if (bench_errors <= 30) $display("BENCH ERROR cycle %0d: %s", vif.cyc, text);
    endfunction

    function bit in_reset(int c);
      return c >= rst_low_from && c < rst_release;
    endfunction

    // TIME SOURCE
    // Piecewise timeline, 3.125 ns per cycle as a fractional accumulator in
    // eighths of a ns. A new piece starts with a time step. A piece may run
    // fast or slow against clk_i by a whole number of ppm, which a step keeps.
    int seg_from[$];
    longint unsigned seg_ns[$];
    int seg_frac[$];
    bit seg_step[$];
    int seg_ppm[$];

    function void timeline_start(int c, longint unsigned t_ns, int ppm = 0);
      seg_from.delete();
      seg_ns.delete();
      seg_frac.delete();
      seg_step.delete();
      seg_ppm.delete();
      seg_from.push_back(c);
      seg_ns.push_back(t_ns);
      seg_frac.push_back(0);
      seg_step.push_back(0);
      seg_ppm.push_back(ppm);
    endfunction

    function void timeline_step(int c, longint unsigned t_ns);
      model.hit(t_ns > time_in(c) ? "step_forward" : "step_backward");
      seg_from.push_back(c);
      seg_ns.push_back(t_ns);
      seg_frac.push_back(0);
      seg_step.push_back(1);
      seg_ppm.push_back(seg_ppm[$]);
    endfunction

    function int seg_of(int c);
      for (int n = seg_from.size() - 1; n >= 0; n--) if (seg_from[n] <= c) return n;
      return 0;
    endfunction

    // One cycle of piece n in units of 10^-9 ns
    function longint unsigned cycle_units(int n);
      return 64'd3125 * longint'(1_000_000 + seg_ppm[n]);
    endfunction

    // time_ns_i held during cycle c
    function longint unsigned time_in(int c);
      int n;
      longint unsigned eighths, units;
      n = seg_of(c);
      if (seg_ppm[n] == 0) begin
        eighths = longint'(seg_frac[n]) + 25 * longint'(c - seg_from[n]);
        return seg_ns[n] + eighths / 8;
      end
      units = longint'(seg_frac[n]) * 125_000_000 + longint'(c - seg_from[n]) * cycle_units(n);
      return seg_ns[n] + units / 1_000_000_000;
    endfunction

    function longint unsigned block_time(int c);
      return time_in(c - int'(TIME_LATENCY));
    endfunction

    // First cycle whose block time is at or past t_ns, on the last piece
    function int cycle_at(longint unsigned t_ns);
      int n;
      longint unsigned need;
      n = seg_from.size() - 1;
      if (t_ns <= seg_ns[n]) return seg_from[n] + int'(TIME_LATENCY);
      if (seg_ppm[n] == 0) begin
        need = 8 * (t_ns - seg_ns[n]) - longint'(seg_frac[n]);
        return seg_from[n] + int'(TIME_LATENCY) + int'((need + 24) / 25);
      end
      need = (t_ns - seg_ns[n]) * 1_000_000_000 - longint'(seg_frac[n]) * 125_000_000;
      return seg_from[n] + int'(TIME_LATENCY) + int'((need + cycle_units(n) - 1) / cycle_units(n));
    endfunction

    // Slots of each offset table in which a first beat was checked
    longint unsigned table_slots[string][longint unsigned];
    function int table_id(longint unsigned p_ns);
      tb_cfg cfg;
      string key;
      longint unsigned q;
      for (int e = model.epoch_cfg_q.size() - 1; e >= 0; e--) begin
        cfg = model.epoch_cfg_q[e];
        q   = (p_ns + cfg.pa()) / cfg.period();
        if (q >= model.epoch_slot_q[e]) begin
          key = offset_table_key(cfg);
          table_slots[key][q] = 1;
          return e;
        end
      end
      return -1;
    endfunction

    function string offset_table_key(tb_cfg cfg);
      string key;
      key = $sformatf("%0d", cfg.period());
      for (int i = 1; i < 14; i++)
      key = {key, $sformatf("/%0d", cfg.offset(i) - cfg.offset(i - 1))};
      return key;
    endfunction

    // APB DRIVER
    tb_cfg cfg_active;
    longint unsigned last_applied_slot;
    bit busy_expected;
    tb_cfg shadow;
    logic [31:0] irq_enable_shadow;
    logic ctrl_enable;
    int commit_cycle;  // APB access cycle of the last COMMIT
    int commit_busy_seen;  // last STATUS poll that found it busy, roughly
    int commit_idle_seen;

    task apb_access(input bit write, input int unsigned addr, input logic [31:0] wdata,
                    input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                    output int access_cycle);
      @(negedge vif.clk);
      vif.psel_i = 1;
      vif.penable_i = 0;
      vif.pwrite_i = write;
      vif.paddr_i = APB_AW'(addr);
      vif.pwdata_i = wdata;
      vif.pstrb_i = write ? strb : 4'h0;
      vif.pprot_i = 3'b000;
      @(negedge vif.clk);
      vif.penable_i = 1;
      access_cycle  = vif.cyc;
      @(negedge vif.clk);
      rdata = apb_rdata_seen;
      err   = apb_err_seen;
      if (apb_ready_seen !== 1'b1)
        bench_error($sformatf("pready_o low in the access phase at 0x%03x", addr));
      vif.psel_i = 0;
      vif.penable_i = 0;
      vif.pwrite_i = 0;
    endtask

    // Expected PSLVERR of an access, from the register map
    function bit apb_error_expected(bit write, int unsigned addr, logic [31:0] wdata);
      int unsigned a;
      a = addr & 12'hFFC;
      if (a <= A_MAX_PKT_PRBS) begin
        if (!write) return 0;
        if (a == A_CTRL) return busy_expected && wdata[1];
        return !(a == A_IRQ_STATUS || a == A_IRQ_ENABLE);
      end
      if (a >= A_SHADOW && a < A_SHADOW + 4 * CFG_WORDS) begin
        if (cfg_word(a - A_SHADOW) < 0) return 1;
        return write && busy_expected;
      end
      if (a >= A_ACTIVE && a < A_ACTIVE + 4 * CFG_WORDS) begin
        if (cfg_word(a - A_ACTIVE) < 0) return 1;
        return write;
      end
      if (a >= A_COUNTER && a < A_COUNTER + 4 * NUM_COUNTERS) return 0;
      return 1;
    endfunction

    function string pslverr_cause(bit write, int unsigned addr, logic [31:0] wdata);
      int unsigned a;
      a = addr & 12'hFFC;
      if (write && a == A_CTRL) return "pslverr_commit_while_busy";
      if (write && a >= A_SHADOW && a < A_SHADOW + 4 * CFG_WORDS && cfg_word(a - A_SHADOW) >= 0)
        return "pslverr_shadow_while_busy";
      if (write && (a <= A_MAX_PKT_PRBS ||
                    (a >= A_ACTIVE && a < A_ACTIVE + 4 * CFG_WORDS && cfg_word(
              a - A_ACTIVE
          ) >= 0)))
        return "pslverr_read_only";
      return "pslverr_unmapped";
    endfunction

    task reg_write(input int unsigned addr, input logic [31:0] data, input logic [3:0] strb = 4'hF,
                   output int access_cycle);
      logic [31:0] rdata;
      logic err;
      bit exp_err;
      int unsigned a;
      a = addr & 12'hFFC;
      exp_err = apb_error_expected(1, addr, data);
      if (exp_err) model.hit(pslverr_cause(1, addr, data));
      apb_access(1, addr, data, strb, rdata, err, access_cycle);
      if (err !== exp_err)
        bench_error($sformatf(
                    "write 0x%03x = 0x%08x: PSLVERR %0b, expected %0b", addr, data, err, exp_err));
      if (exp_err) return;
      if (a >= A_SHADOW && a < A_SHADOW + 4 * CFG_WORDS) begin
        int w;
        logic [31:0] merged;
        w = cfg_word(a - A_SHADOW);
        merged = shadow.w[w];
        for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
        shadow.w[w] = merged & cfg_mask(w);
      end
      if (a == A_IRQ_ENABLE) begin
        for (int b = 0; b < 4; b++) if (strb[b]) irq_enable_shadow[8*b+:8] = data[8*b+:8];
      end
      if (a >= A_COUNTER && a < A_COUNTER + 4 * NUM_COUNTERS) begin
        tb_ev ev = new();
        ev.cycle = access_cycle;
        ev.kind  = EV_CNT_CLEAR;
        ev.index = (a - A_COUNTER) / 4;
        if (ev.index >= C_UL_INCOMPLETE) ul.events.push_back(ev);
        else model.events.push_back(ev);
      end
    endtask

    task wr(input int unsigned addr, input logic [31:0] data);
      int c;
      reg_write(addr, data, 4'hF, c);
    endtask

    task reg_read(input int unsigned addr, output logic [31:0] data);
      logic err;
      bit exp_err;
      int c;
      int unsigned a;
      a = addr & 12'hFFC;
      exp_err = apb_error_expected(0, addr, 0);
      if (exp_err) model.hit(pslverr_cause(0, addr, 0));
      apb_access(0, addr, 0, 4'h0, data, err, c);
      if (err !== exp_err)
        bench_error($sformatf("read 0x%03x: PSLVERR %0b, expected %0b", addr, err, exp_err));
      if (exp_err && data !== 0)
        bench_error($sformatf("read 0x%03x with PSLVERR returned 0x%08x, expected 0", addr, data));
      if (a >= A_COUNTER && a < A_COUNTER + 4 * NUM_COUNTERS) begin
        tb_ev ev = new();
        ev.cycle = c;
        ev.kind  = EV_CNT_READ;
        ev.index = (a - A_COUNTER) / 4;
        ev.value = data;
        if (ev.index >= C_UL_INCOMPLETE) ul.events.push_back(ev);
        else model.events.push_back(ev);
      end
      if (a >= A_SHADOW && a < A_SHADOW + 4 * CFG_WORDS && !exp_err) begin
        int w = cfg_word(a - A_SHADOW);
        if ((data & cfg_mask(w)) !== shadow.w[w])
          bench_error($sformatf(
                      "shadow 0x%03x reads 0x%08x, expected 0x%08x", addr, data, shadow.w[w]));
      end
      if (a == A_ID && data !== ID_VALUE) bench_error($sformatf("ID reads 0x%08x", data));
    endtask

    // Counters read through APB and checked by the model
    task read_counters();
      logic [31:0] v;
      for (int c = 0; c < int'(NUM_COUNTERS); c++) reg_read(A_COUNTER + 4 * c, v);
    endtask

    // Counter read with its access phase in exactly cycle r, checked by the
    // model without slack. Reads two cycles apart run back to back.
    task read_counter_at(input int unsigned idx, input int r, output logic [31:0] data);
      tb_ev ev;
      if (vif.cyc > r - 1)
        bench_error($sformatf("counter read meant for cycle %0d asked in %0d", r, vif.cyc));
      wait_cycle(r - 1);
      vif.psel_i = 1;
      vif.penable_i = 0;
      vif.pwrite_i = 0;
      vif.paddr_i = APB_AW'(A_COUNTER + 4 * idx);
      vif.pwdata_i = 0;
      vif.pstrb_i = 4'h0;
      vif.pprot_i = 3'b000;
      @(negedge vif.clk);
      vif.penable_i = 1;
      if (vif.cyc != r)
        bench_error($sformatf("counter read in cycle %0d, meant for %0d", vif.cyc, r));
      @(negedge vif.clk);
      data = apb_rdata_seen;
      if (apb_err_seen !== 1'b0 || apb_ready_seen !== 1'b1)
        bench_error($sformatf("counter read in cycle %0d not taken cleanly", r));
      vif.psel_i = 0;
      vif.penable_i = 0;
      ev = new();
      ev.cycle = r;
      ev.kind = EV_CNT_READ;
      ev.index = idx;
      ev.value = data;
      ev.exact = 1;
      if (idx >= C_UL_INCOMPLETE) ul.events.push_back(ev);
      else model.events.push_back(ev);
    endtask

    // Reads one counter and checks it against the test's own expectation too
    task expect_counter(input int unsigned idx, input int unsigned value);
      logic [31:0] v;
      reg_read(A_COUNTER + 4 * idx, v);
      if (v !== value)
        bench_error($sformatf(
                    "counter %s reads %0d, the test expects %0d", counter_name(idx), v, value));
    endtask

    // CONFIGURATION
    // Writes every shadow word that differs from the bench copy
    task write_shadows(tb_cfg cfg);
      for (int w = 0; w < int'(CFG_WORDS); w++) begin
        if (cfg_word(4 * w) < 0) continue;
        if (shadow.w[w] !== (cfg.w[w] & cfg_mask(w))) wr(A_SHADOW + 4 * w, cfg.w[w]);
      end
    endtask

    // Commit and wait until the set is active or refused, returns the check code
    // With set_enable 0 or 1 the same CTRL write also changes ENABLE
    task commit(input tb_cfg cfg, output int code, output longint unsigned applied_slot,
                input int set_enable = -1);
      logic [31:0] st, irq, v;
      int c, polls, busy_seen, idle_seen;
      bit running_now, was_enabled;
      write_shadows(cfg);
      was_enabled = ctrl_enable;
      running_now = (set_enable < 0) ? ctrl_enable : set_enable[0];
      wr(A_IRQ_STATUS, IRQ_APPLIED | IRQ_REFUSED);
      if (running_now && !was_enabled) wait_enable_safe();
      if (running_now) model.commit_pending = 1;
      reg_write(A_CTRL, {30'b0, 1'b1, running_now}, 4'hF, c);
      commit_cycle = c;
      if (running_now && !was_enabled) note_enable(c);
      if (!running_now && was_enabled) note_disable(c);
      busy_expected = 1;
      polls = 0;
      busy_seen = c;
      do begin
        if (polls > 0) busy_seen = vif.cyc;
        reg_read(A_STATUS, st);
        polls++;
      end while (st[1] && polls < 100000);
      idle_seen = vif.cyc;
      commit_busy_seen = busy_seen;
      commit_idle_seen = idle_seen;
      busy_expected = 0;
      reg_read(A_IRQ_STATUS, irq);
      reg_read(A_APPLIED_SLOT, v);
      applied_slot = v;
      $display(
          "INFO %s commit written in cycle %0d, resolved in cycle %0d: IRQ_STATUS %0x, APPLIED_SLOT %0d",
          test_name, c, vif.cyc, irq, v);
      code = 0;
      if (irq[1]) begin
        reg_read(A_CHECK_CODE, v);
        code = int'(v);
      end
      if (irq[0] == irq[1]) bench_error($sformatf("commit ended with IRQ_STATUS 0x%0x", irq));
      if (code != 0) model.hit($sformatf("check_code_%0d", code));
      begin
        int code_new, code_nominal;
        code_new = cfg.check_code(running_now ? cfg_active : null);
        code_nominal = cfg.check_code(running_now ? cfg_active : null, 1);
        if (code_new != code_nominal)
          $display("INFO %s check rules differ: code %0d with the clock-rate margin, %0d without",
                   test_name, code_new, code_nominal);
      end
      if (code != cfg.check_code(running_now ? cfg_active : null))
        bench_error($sformatf("commit: check code %0d, expected %0d", code,
                              cfg.check_code(running_now ? cfg_active : null)));
      if (irq[0]) begin
        tb_cfg applied_cfg;
        applied_cfg = shadow.copy();
        // the format check follows the new set from the cycle it became active
        begin
          tb_ev ev = new();
          ev.cycle = busy_seen;
          ev.index = idle_seen;
          ev.kind  = EV_FORMAT;
          ev.cfg   = applied_cfg;
          model.events.push_back(ev);
        end
        if (running_now) begin
          model.apply_slot_q.push_back(applied_slot);
          model.apply_cfg_q.push_back(applied_cfg);
          model.epoch_slot_q.push_back(applied_slot);
          model.epoch_cfg_q.push_back(applied_cfg);
          if (applied_cfg.period() != cfg_active.period()) model.hit("slot_period_change_applied");
        end else begin
          tb_ev ev = new();
          ev.cycle = vif.cyc;
          ev.kind  = EV_ACTIVE;
          ev.cfg   = applied_cfg;
          model.events.push_back(ev);
        end
        cfg_active = applied_cfg;
        reg_read(A_MAX_PKT_PRBS, v);
        if (v !== applied_cfg.max_pkt_prbs())
          bench_error($sformatf(
                      "MAX_PKT_PRBS reads %0d, expected %0d", v, applied_cfg.max_pkt_prbs()));
      end
      model.commit_pending = 0;
    endtask

    task commit_ok(tb_cfg cfg);
      int code;
      longint unsigned slot;
      commit(cfg, code, slot);
      if (code != 0) bench_error($sformatf("configuration refused with code %0d", code));
      last_applied_slot = slot;
    endtask

    // SCHEDULE HELPERS
    longint unsigned enable_q;
    int unsigned enable_i;

    // Enables the schedule where the first symbol does not depend on the exact
    // cycle the timebase sees the write
    task wait_enable_safe();
      longint unsigned q_lo, q_hi;
      int unsigned i_lo, i_hi;
      forever begin
        @(negedge vif.clk);
        model.first_at_or_after(block_time(vif.cyc + 2) + HOLDOFF_NS, cfg_active, q_lo, i_lo);
        model.first_at_or_after(block_time(vif.cyc + 12) + HOLDOFF_NS, cfg_active, q_hi, i_hi);
        if (q_lo == q_hi && i_lo == i_hi) break;
      end
    endtask

    // Tells the model and the exact-cycle check that ENABLE was written in cycle c
    function void note_enable(int c);
      tb_ev ev = new();
      model.epoch_slot_q.delete();
      model.epoch_cfg_q.delete();
      model.epoch_slot_q.push_back(0);
      model.epoch_cfg_q.push_back(cfg_active);
      ctrl_enable = 1;
      ev.cycle = c;
      ev.kind = EV_ENABLE;
      model.events.push_back(ev);
      model.first_at_or_after(block_time(c + 1) + HOLDOFF_NS, cfg_active, enable_q, enable_i);
    endfunction

    function void note_disable(int c);
      tb_ev ev = new();
      ctrl_enable = 0;
      ev.cycle = c + 1;
      ev.kind = EV_DISABLE;
      model.events.push_back(ev);
    endfunction

    task enable_schedule();
      int c;
      wait_enable_safe();
      reg_write(A_CTRL, CTRL_ENABLE, 4'hF, c);
      note_enable(c);
      // after alignment APPLIED_SLOT names the first slot scheduled
      wait_cycles(150);
      begin
        logic [31:0] v;
        reg_read(A_APPLIED_SLOT, v);
        if (v !== 32'(enable_q))
          bench_error($sformatf("APPLIED_SLOT %0d after enable, expected %0d", v, 32'(enable_q)));
      end
    endtask

    task disable_schedule();
      int c;
      reg_write(A_CTRL, 0, 4'hF, c);
      note_disable(c);
    endtask

    function tb_sym sym(longint unsigned q, int unsigned i, tb_cfg cfg = null);
      tb_sym s;
      s = new(q, i, cfg == null ? cfg_active : cfg);
      return s;
    endfunction

    function tb_sym sym_after(tb_sym s, tb_cfg cfg = null);
      if (s.i == 13) return sym(s.q + 1, 0, cfg);
      return sym(s.q, s.i + 1, cfg);
    endfunction

    task wait_cycle(int c);
      while (vif.cyc < c) @(negedge vif.clk);
    endtask

    task wait_cycles(int n);
      repeat (n) @(negedge vif.clk);
    endtask

    task wait_tx_idle();
      while (tx_queue.size() > 0 || tx_frame != null) @(negedge vif.clk);
    endtask

    // TRAFFIC
    int unsigned seq_next[3][16];

    function void seq_reset();
      foreach (seq_next[m, s]) seq_next[m][s] = 0;
    endfunction

    function int unsigned next_seq(int unsigned msg, int unsigned stream);
      int unsigned v;
      v = seq_next[msg-1][stream];
      seq_next[msg-1][stream] = (v + 1) & 16'hFFFF;
      return v;
    endfunction

    task send(tb_frame f, int start_cycle = 0, bit exact = 0, int gap_pct = 0);
      f.start_cycle = start_cycle;
      f.exact = exact;
      f.gap_pct = gap_pct;
      tx_queue.push_back(f);
    endtask

    // Descriptor and packets of one section, packets of at most max_prbs
    task send_section(int unsigned stream, tb_sym s, int unsigned section, int unsigned start,
                      int unsigned count, int unsigned max_prbs, int start_cycle = 0,
                      int gap_pct = 0, bit with_data = 1);
      int unsigned p;
      send(cplane(2, stream, s.label, section, start, count, next_seq(2, stream)), start_cycle, 0,
           gap_pct);
      if (!with_data) return;
      p = start;
      while (p < start + count) begin
        int unsigned n = (start + count - p > max_prbs) ? max_prbs : start + count - p;
        send(uplane(stream, s.label, section, p, n, next_seq(1, stream)), start_cycle, 0, gap_pct);
        p += n;
      end
    endtask

    // Every layer of the symbol's snapshot, whole carrier, from its window open
    task send_symbol(tb_sym s, int gap_pct = 0, int unsigned layer_mask = 16'hFFFF);
      int c;
      c = cycle_at(s.w_ns) + 1;
      for (int l = 0; l < int'(s.cfg.layers()); l++)
        if (layer_mask[l]) send_section(l, s, l, 0, s.cfg.prbs(), s.cfg.max_pkt_prbs(), c, gap_pct);
    endtask

    // Instants of the symbols around a cycle, to keep register writes off them
    // With whole_playout clear only the first and last beats count, so a
    // cycle in the middle of a play-out is not near
    function bit instants_near(int c0, int c1, bit whole_playout = 1);
      tb_cfg cfg;
      longint unsigned q_est, t;
      cfg = cfg_active;
      t = block_time(c0);
      q_est = (t + cfg.pa() + cfg.rx_early()) / cfg.period();
      for (longint unsigned q = (q_est > 1 ? q_est - 1 : 0); q <= q_est + 2; q++) begin
        for (int i = 0; i < 14; i++) begin
          tb_sym s;
          int cw, cc, cf, cp, ce;
          s  = sym(q, i);
          cw = cycle_at(s.w_ns);
          cc = cycle_at(s.c_ns);
          cf = cycle_at(s.f_ns);
          cp = cycle_at(s.p_ns);
          ce = cp + int'(cfg.k_res());
          if ((cw >= c0 && cw <= c1) || (cc >= c0 && cc <= c1) || (cf >= c0 && cf <= c1)) return 1;
          if (whole_playout ? (cp <= c1 && ce >= c0) : ((cp >= c0 && cp <= c1) || (ce >= c0 && ce <= c1)))
            return 1;
        end
      end
      return 0;
    endfunction

    task wait_quiet(int span = 24);
      while (instants_near(vif.cyc, vif.cyc + span)) @(negedge vif.clk);
    endtask

    // RESET
    task apply_reset(int cycles = 4);
      @(negedge vif.clk);
      vif.rst_ni   = 0;
      rst_low_from = vif.cyc;
      rst_release  = 32'h7FFF_FFFF;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_ni = 1;
      rst_release = vif.cyc + 2;
      shadow = new();
      cfg_active = new();
      busy_expected = 0;
      irq_enable_shadow = 0;
      ctrl_enable = 0;
      model.commit_pending = 0;
      model.apply_slot_q.delete();
      model.apply_cfg_q.delete();
      seq_reset();
    endtask

    task wait_ready();
      logic [31:0] st;
      wait_cycle(rst_release + CLEAR_CYCLES + 40);
      reg_read(A_STATUS, st);
      if (!st[2])
        bench_error($sformatf("STATUS.READY low %0d cycles after reset", vif.cyc - rst_release));
    endtask

    // Standard small configuration: 8 PRBs, 4 layers, 4,800 ns symbols
    function tb_cfg small_cfg(int unsigned prbs = 8, int unsigned layers = 4);
      tb_cfg c;
      c = new();
      c.set_carrier(prbs, layers);
      c.set_even(4800);
      c.w[W_PLAYOUT_ADVANCE] = 2000;
      c.w[W_RX_EARLY] = 3000;
      c.w[W_RX_LATE] = 700;
      c.w[W_PREFETCH_LEAD] = 100;
      c.w[W_PACER_RATE] = 625;
      for (int s = 0; s < 16; s++) c.w[W_UL_DEADLINE+s] = 10000;
      return c;
    endfunction

    // Whole carrier: 275 PRBs, 12,000 ns symbols (17,500 ns where the uplink needs them),
    // a window wide enough for 16 layers
    function tb_cfg full_cfg(int unsigned layers = 16);
      tb_cfg c;
      c = small_cfg(275, layers);
      c.set_even(12000);
      c.w[W_RX_EARLY] = 15000;
      // many layers need longer symbols to drain the uplink at line rate
      if (c.check_code() == 10) c.set_even(17500);
      return c;
    endfunction

    // Offsets with unequal symbol lengths: 5,000 ns for symbols 0 and 7, each
    // followed by 4,700 and 4,900 ns alternately
    function void unequal_offsets(tb_cfg c);
      longint unsigned t;
      t = 0;
      for (int i = 0; i < 14; i++) begin
        c.w[W_SYM_OFFSET+i] = 32'(t);
        t += (i % 7 == 0) ? 5000 : (i % 7 % 2 == 1) ? 4700 : 4900;
      end
      c.w[W_SLOT_PERIOD] = 32'(t);
    endfunction

    // Cover points of the test plan
    string cover_names[$];

    function void init_cover_names();
      string fixed[] = '{
          "aborted_playout",
          "underrun",
          "symbol_dropped_by_order_rule",
          "symbol_dropped_by_slot_rule",
          "symbol_dropped_by_playout_rule",
          "symbol_skipped_in_holdoff",
          "frame_on_window_open_cycle",
          "frame_on_window_last_cycle",
          "frame_on_window_close_cycle",
          "symbol_number_wrap",
          "packet_ending_in_prb_274",
          "pslverr_unmapped",
          "pslverr_read_only",
          "pslverr_shadow_while_busy",
          "pslverr_commit_while_busy",
          "step_forward",
          "step_backward",
          "slot_period_change_applied",
          "first_beats_two_slots_normal_cp_table",
          "first_beats_two_slots_unequal_table"
      };
      mfh_rx_outcome_e o;
      foreach (fixed[n]) cover_names.push_back(fixed[n]);
      o = o.first();
      do begin
        cover_names.push_back($sformatf("outcome_%s", o.name()));
        o = o.next();
      end while (o != o.first());
      for (int l = 1; l <= 16; l++) cover_names.push_back($sformatf("playout_layers_%0d", l));
      for (int r = 0; r < 16; r++) cover_names.push_back($sformatf("write_rotation_%0d", r));
      for (int k = 1; k <= 11; k++) cover_names.push_back($sformatf("check_code_%0d", k));
      cover_names.push_back("check_code_14");
      foreach (ul_cover[n]) cover_names.push_back(ul_cover[n]);
    endfunction

    // Cover points of the uplink tests
    string ul_cover[] = '{
        "ul_symbol_complete",
        "ul_symbol_short",
        "ul_symbol_long",
        "ul_symbol_no_context",
        "ul_symbol_freed_while_filling",
        "ul_overrun",
        "ul_overrun_with_frame_on_wire",
        "ul_first_beat_in_expiry_free_cycle",
        "ul_frame_killed",
        "ul_release_under_frame_overrun",
        "ul_release_under_frame_expiry",
        "ul_release_under_frame_step",
        "ul_late_at_deadline",
        "ul_late_at_expiry",
        "ul_late_at_abandon",
        "ul_expiry_at_window_open",
        "ul_packet_split",
        "ul_packet_ending_in_prb_274",
        "ul_frame_at_small_mtu",
        "ul_newer_symbol_first",
        "ul_descriptor_conflict",
        "ul_descriptor_without_context",
        "ul_descriptor_at_free",
        "ul_descriptor_before_free",
        "ul_descriptor_at_abandon",
        "ul_comb_beat_after_reset",
        "ul_tready_stall",
        "ul_pacer_checked",
        "ul_pacer_checked_under_stall",
        "ul_start_range_under_stall",
        "ul_descriptor_while_pending"
    };

    function tb_cfg normal_cp_table();
      tb_cfg c = new();
      return c;
    endfunction

    function tb_cfg unequal_table();
      tb_cfg c = new();
      unequal_offsets(c);
      return c;
    endfunction

    // Rules a changeover test means to trigger: order, slot, play-out
    bit [2:0] expect_rules;

    // RESULT
    task finish_test();
      int errors;
      wait_tx_idle();
      wait_cycles(200);
      checks_on = 0;
      while (log_q.size() > 0) begin
        bit was_running;
        was_running = model.running;
        if (!model.process(log_cycle, log_q[0])) begin
          bench_error("model left waiting for an unresolved commit");
          break;
        end
        ul.process(log_cycle, log_q[0], ul_q[0], was_running);
        void'(log_q.pop_front());
        void'(ul_q.pop_front());
        log_cycle++;
      end
      model.flush();
      ul.finish(log_cycle);
      $display(
          "INFO %s cycles %0d, frames %0d, outcomes accept_u %0d accept_c %0d malformed %0d early %0d late %0d dup %0d oos %0d unmatched %0d conflict %0d",
          test_name, vif.cyc, tx_frames_sent, model.stat_frames[0], model.stat_frames[1],
          model.stat_frames[2], model.stat_frames[3], model.stat_frames[4], model.stat_frames[5],
          model.stat_frames[6], model.stat_frames[7], model.stat_frames[8]);
      $display(
          "INFO %s played %0d symbols, aborted %0d, beats compared %0d, first beats compared %0d, first beats on their instant %0d (missed %0d, unknown %0d)",
          test_name, model.stat_played, model.stat_aborted, model.stat_beats,
          model.stat_first_beats, first_exact_pass, first_exact_fail, first_exact_unknown);
      $display(
          "INFO %s symbols dropped: order rule %0d, slot rule %0d, play-out rule %0d, hold-off %0d",
          test_name, model.stat_order_skips, model.stat_no_slot, model.stat_guard,
          model.stat_holdoff);
      foreach (table_slots[key]) begin
        if (table_slots[key].num() >= 2 && key == offset_table_key(normal_cp_table()))
          model.hit("first_beats_two_slots_normal_cp_table");
        if (table_slots[key].num() >= 2 && key == offset_table_key(unequal_table()))
          model.hit("first_beats_two_slots_unequal_table");
      end
      foreach (cover_names[n])
        $display(
            "COVER %s %0d",
            cover_names[n],
            model.cover_hits.exists(
                cover_names[n]
            ) ? model.cover_hits[cover_names[n]] : 0
        );
      foreach (table_slots[key])
        $display(
            "INFO %s offset table %s: first beats checked in %0d slots",
            test_name,
            key,
            table_slots[key].num()
        );
      $display("INFO %s stall cycles %0d, play-out gaps %0d, counter reads %0d (racy %0d)",
               test_name, stall_cycles, playout_gaps,
               model.stat_counter_reads + ul.stat_counter_reads,
               model.stat_racy_reads + ul.stat_racy_reads);
      $display(
          "INFO %s UL frames %0d good, %0d killed, %0d bytes, %0d beats compared, sections late %0d, overrun %0d, symbols incomplete %0d, UL descriptors refused %0d, order checks %0d",
          test_name, ul.stat_frames, ul.stat_killed, ul.stat_bytes, ul.stat_beats, ul.stat_late,
          ul.stat_overrun, ul.stat_incomplete, ul.stat_conflicts, ul.stat_edf_checks);
      $display(
          "INFO %s pacer windows checked %0d, fullest at %0d.%01d%% of the limit, transmit stall cycles %0d",
          test_name, pw_windows, pw_worst_permille / 10, pw_worst_permille % 10, tx_stalls);
      if (playout_gaps != 0) bench_error($sformatf("%0d play-out gap cycles", playout_gaps));
      if (expect_rules[2] && model.stat_order_skips == 0)
        bench_error("no symbol dropped by the order rule");
      if (expect_rules[1] && model.stat_no_slot == 0)
        bench_error("no symbol dropped by the slot rule");
      if (expect_rules[0] && model.stat_guard == 0)
        bench_error("no symbol dropped by the play-out rule");
      errors = bench_errors + model.errors + model.ambiguous + ul.errors + ul.ambiguous;
      if (errors == 0) $display("PASS %s", test_name);
      else begin
        string first;
        first = (bench_messages.size() > 0) ? bench_messages[0] : (model.messages.size() > 0 ? model.messages[0] : (ul.messages.size() > 0 ? ul.messages[0] : ""));
        $display("FAIL %s %0d errors, first: %s", test_name, errors, first);
      end
      $finish;
    endtask


    // COMBINER
    function void drive_combiner();
      bit beat_now;
      if (comb_cur == null && comb_q.size() > 0 && comb_q[0].start_cycle <= vif.cyc) begin
        comb_cur = comb_q.pop_front();
        comb_k   = 0;
        if (comb_cur.exact && comb_cur.start_cycle != vif.cyc)
          bench_error($sformatf(
                      "combiner symbol %0d meant for cycle %0d starts in %0d",
                      comb_cur.label,
                      comb_cur.start_cycle,
                      vif.cyc
                      ));
      end
      beat_now = (comb_cur != null);
      vif.comb_valid_i = beat_now;
      vif.comb_first_i = beat_now && comb_k == 0 && comb_cur.first;
      // the symbol number is only read with a first beat, and data without valid not at all
      vif.comb_symbol_i = vif.comb_first_i ? SYM_W'(comb_cur.label) : SYM_W'($urandom());
      if (beat_now) vif.comb_data_i = comb_beat(comb_cur.label, comb_k);
      else for (int l = 0; l < int'(LANES); l++) vif.comb_data_i[32*l+:32] = $urandom();
      if (beat_now) begin
        comb_k++;
        if (comb_k == comb_cur.beats) comb_cur = null;
      end
    endfunction

    // Queues a combiner symbol of beats columns, K of its own snapshot unless told
    function void comb_send(tb_sym s, int start_cycle, int beats = -1, bit exact = 0,
                            bit first = 1);
      comb_job j = new();
      j.label = s.label;
      j.start_cycle = start_cycle;
      j.exact = exact;
      j.beats = beats < 0 ? int'(s.cfg.k_res()) : beats;
      j.first = first;
      comb_q.push_back(j);
    endfunction

    function bit comb_idle();
      return comb_cur == null && comb_q.size() == 0;
    endfunction

    // MAC TRANSMIT
    function void drive_tready();
      bit ready;
      case (tready_mode)
        TREADY_HIGH:   ready = 1;
        TREADY_RANDOM: ready = $urandom_range(99) < tready_pct;
        default: begin
          if (burst_left <= 0) begin
            burst_level = !burst_level;
            burst_left  = burst_level ? $urandom_range(20, 600) : $urandom_range(50, 500);
          end
          burst_left--;
          ready = burst_level;
        end
      endcase
      if (tready_hold && hold_until >= 0 && vif.cyc >= hold_until) begin
        tready_hold = 0;
        hold_until  = -1;
      end
      // stall triggered by the beat now offered
      if (stall_left == 0 && stall_times > 0 && vif.m_axis_tvalid_o === 1'b1 &&
          vif.cyc != stall_seen_cycle + stall_len &&
          ((stall_on == 1 && tx_cur == null) || (stall_on == 2 && vif.m_axis_tlast_o === 1'b1))) begin
        stall_left = stall_len;
        stall_times--;
        stall_seen_cycle = vif.cyc;
      end
      if (stall_left > 0) begin
        stall_left--;
        ready = 0;
      end
      vif.m_axis_tready_i = ready && !tready_hold;
    endfunction

    // Sliding 1 us window over frame starts, taken at the first beat's offer.
    // A stalled port holds back frames that started before the window and
    // lets them go together, so a window near a stall allows two largest
    // packets more and the frames of STALL_BEATS beats.
    function void pacer_window(int o, int bytes);
      tb_cfg c;
      int largest, limit, sum, permille;
      bit relaxed;
      c = cfg_active;
      largest = 32 + 48 * int'(c.max_pkt_prbs()) + int'(c.w[W_PACER_OVERHEAD][7:0]);
      pw_cycle.push_back(o);
      pw_bytes.push_back(bytes + int'(c.w[W_PACER_OVERHEAD][7:0]));
      while (pw_cycle[0] <= o - PACER_WINDOW) begin
        void'(pw_cycle.pop_front());
        void'(pw_bytes.pop_front());
      end
      sum = 0;
      foreach (pw_bytes[n]) sum += pw_bytes[n];
      limit   = int'(c.w[W_PACER_RATE][15:0]) * PACER_WINDOW / 16 + largest;
      relaxed = tx_stall_last >= o - PACER_WINDOW - STALL_REACH;
      if (relaxed) limit += 2 * largest + STALL_BEATS * (64 + int'(c.w[W_PACER_OVERHEAD][7:0]));
      pw_windows++;
      permille = int'(longint'(sum) * 1000 / limit);
      if (!relaxed && permille > pw_worst_permille) pw_worst_permille = permille;
      if (sum > limit)
        bench_error($sformatf(
                    "%0d bytes of frames started in the %0d cycles up to cycle %0d, limit %0d%s",
                    sum,
                    PACER_WINDOW,
                    o,
                    limit,
                    relaxed ? " (after a stall)" : ""
                    ));
    endfunction

    // Transmit port rules and the frame log, on the edge that ends the cycle
    function void sample_tx(bit rst_now);
      logic [BEAT_W+KEEP_W+1:0] beat;
      bit valid, ready;
      valid = vif.m_axis_tvalid_o;
      ready = vif.m_axis_tready_i;
      beat  = {vif.m_axis_tdata_o, vif.m_axis_tkeep_o, vif.m_axis_tlast_o, vif.m_axis_tuser_o};
      if (rst_now || vif.cyc < 2) begin
        tx_prev_stalled = 0;
        tx_cur = null;
        pw_cycle.delete();
        pw_bytes.delete();
        return;
      end
      if ($isunknown(valid)) bench_error("m_axis_tvalid_o unknown");
      if (tx_prev_stalled && (valid !== 1'b1 || beat !== tx_prev_beat))
        bench_error("transmit beat dropped or changed while m_axis_tready_i was low");
      if (valid === 1'b1) begin
        if ($isunknown(beat[1:0])) bench_error("m_axis_tlast_o or m_axis_tuser_o unknown");
        if (tx_cur == null) begin
          tx_cur = new();
          tx_cur.hdr = hdr_unpack(vif.m_axis_tdata_o);
          tx_cur.bytes = 32 + 48 * int'(tx_cur.hdr.prb_count);
          tx_cur.o_first = vif.cyc;
          if (checks_on) pacer_window(vif.cyc, tx_cur.bytes);
        end
        if (!ready) begin
          tx_stall_last = vif.cyc;
          tx_stalls++;
        end else if (vif.m_axis_tlast_o) begin
          tx_cur.last_take = vif.cyc;
          tx_cur.killed = vif.m_axis_tuser_o;
          tx_log.push_back(tx_cur);
          tx_cur = null;
        end
      end
      tx_prev_stalled = (valid === 1'b1) && !ready;
      tx_prev_beat = beat;
    endfunction

    function void init();
      model = new();
      ul = new(model);
      tready_mode = TREADY_RANDOM;
      tready_pct = 50;
      tready_hold = 0;
      hold_until = -1;
      stall_on = 0;
      stall_times = 0;
      stall_left = 0;
      stall_seen_cycle = -1;
      burst_left = 0;
      burst_level = 0;
      tx_stall_last = -NEVER;
      vif.comb_valid_i = 0;
      vif.comb_first_i = 0;
      vif.comb_symbol_i = '0;
      vif.comb_data_i = '0;
      vif.m_axis_tready_i = 0;
      shadow = new();
      cfg_active = new();
      timeline_start(0, 64'd1_000_000_000);
      vif.rst_ni = 0;
      rst_low_from = 0;
      rst_release = NEVER;
      vif.psel_i = 0;
      vif.penable_i = 0;
      vif.pwrite_i = 0;
      vif.paddr_i = '0;
      vif.pwdata_i = '0;
      vif.pstrb_i = '0;
      vif.pprot_i = '0;
      vif.s_axis_tvalid_i = 0;
      vif.s_axis_tdata_i = '0;
      vif.s_axis_tkeep_i = '0;
      vif.s_axis_tlast_i = 0;
      max_cycles = 400000;
      checks_on = 1;
      init_cover_names();
    endfunction

    `include "mfh_top_tb_tests.svh"
    `include "mfh_top_tb_ul_tests.svh"
    `include "mfh_top_tb_concurrent_tests.svh"
  endclass

endpackage
