package mfh_top_tb_model_pkg;
  import mfh_pkg::*;
  import mfh_top_tb_cfg_pkg::*;

  localparam longint unsigned HOLDOFF_NS = 11000;
  localparam int CLEAR_SLACK = 16;  // a cleared slot is FREE at most this late
  localparam int DECIDE_SPAN = 4;  // a slot leaving this many cycles after a first beat cuts the lookup
  localparam int ROW_CHECK_LAT = 5;  // beat taken to its slot check
  localparam int ROW_WRITE_LAT = 8;  // beat taken to the banks
  localparam int ALIGN_CYCLES = 256;
  localparam int COUNT_SLACK = 24;  // cycles from an event to its counter
  localparam int HIST_BITS = 18;
  localparam int NEVER = 32'h7FFF_FFFF;

  // CYCLE RECORD
  // One cycle of every port the model looks at
  typedef struct packed {
    logic in_reset;
    logic ax_valid;
    logic ax_last;
    logic [KEEP_W-1:0] ax_keep;
    logic [BEAT_W-1:0] ax_data;
    logic pre_valid;
    logic pre_first;
    logic pre_last;
    logic pre_abort;
    logic [SYM_W-1:0] pre_symbol;
    logic [BEAT_W-1:0] pre_data;
  } cyc_rec_t;

  // Stored descriptor of one section table entry
  typedef struct packed {
    logic valid;
    logic [7:0] section;
    logic [15:0] start;
    logic [15:0] count;
    logic [15:0] received;
    logic [15:0] next;
  } dsc_t;

  // Counter event, counted somewhere in cycles lo to hi
  typedef struct packed {
    int   lo;
    int   hi;
    int   amount;
    logic maybe;
  } cnt_ev_t;

  typedef enum int {
    EV_ENABLE,
    EV_DISABLE,
    EV_ACTIVE,
    EV_FORMAT,
    EV_CNT_READ,
    EV_CNT_CLEAR
  } ev_kind_e;

  // Bench event for the model, handled when the model reaches its cycle
  class tb_ev;
    int cycle;
    ev_kind_e kind;
    int unsigned index;
    logic [31:0] value;
    tb_cfg cfg;
    bit exact;  // a counter read checked without the slack of COUNT_SLACK events
  endclass

  // COUNTER WINDOWS AND FAILURES
  // Shared by the downlink and uplink models. Each counter event is held as
  // the span of cycles in which the block may count it, and a read is
  // checked against the events that must and may have been counted by then.
  class tb_count_model;
    string name;
    int errors;
    int ambiguous;
    string messages[$];
    cnt_ev_t cnt[NUM_COUNTERS][$];
    tb_ev reads[$];
    int stat_counter_reads;
    int stat_racy_reads;

    function void error(int c, string text);
      errors++;
      if (messages.size() < 30) messages.push_back($sformatf("cycle %0d: %s", c, text));
      if (errors <= 30) $display("%s ERROR cycle %0d: %s", name, c, text);
    endfunction

    function void undecided(int c, string text);
      ambiguous++;
      if (messages.size() < 30)
        messages.push_back($sformatf("cycle %0d: undecided stimulus: %s", c, text));
      $display("%s UNDECIDED cycle %0d: %s", name, c, text);
    endfunction

    function void count(int unsigned idx, int lo, int hi, int amount = 1, bit maybe = 0);
      cnt_ev_t ev;
      if (amount == 0) return;
      ev.lo = lo;
      ev.hi = hi;
      ev.amount = amount;
      ev.maybe = maybe;
      cnt[idx].push_back(ev);
    endfunction

    // An event counted in the cycle of the clearing write is kept
    function void clear_counter(int unsigned idx, int c);
      cnt_ev_t kept[$];
      foreach (cnt[idx][n]) begin
        cnt_ev_t ev = cnt[idx][n];
        if (ev.hi < c) continue;
        if (ev.lo < c) begin
          ev.maybe = 1;
          ev.lo = c;
        end
        kept.push_back(ev);
      end
      cnt[idx] = kept;
    endfunction

    // An event counted at the end of cycle x is seen by a read whose access
    // phase is in x + 1 or later. Other reads allow a few cycles either way.
    function void check_read(tb_ev rd);
      int lo_sum, hi_sum, seen_by, may_see;
      lo_sum = 0;
      hi_sum = 0;
      seen_by = rd.exact ? rd.cycle - 1 : rd.cycle - 3;
      may_see = rd.exact ? rd.cycle - 1 : rd.cycle + 3;
      foreach (cnt[rd.index][n]) begin
        cnt_ev_t ev = cnt[rd.index][n];
        if (!ev.maybe && ev.hi <= seen_by) lo_sum += ev.amount;
        if (ev.lo <= may_see) hi_sum += ev.amount;
      end
      stat_counter_reads++;
      if (lo_sum != hi_sum) stat_racy_reads++;
      if (int'(rd.value) < lo_sum || int'(rd.value) > hi_sum) begin
        if (lo_sum == hi_sum)
          error(rd.cycle, $sformatf(
                "counter %s read %0d, expected %0d", counter_name(rd.index), rd.value, lo_sum));
        else
          error(rd.cycle, $sformatf(
                "counter %s read %0d, expected %0d to %0d",
                counter_name(
                    rd.index
                ),
                rd.value,
                lo_sum,
                hi_sum
                ));
      end
    endfunction

    // Reads taken before cycle c
    function void check_reads_before(int c);
      while (reads.size() > 0 && reads[0].cycle < c) check_read(reads.pop_front());
    endfunction

    // Counter read or clearing write of the bench
    function void counter_event(tb_ev ev);
      if (ev.kind == EV_CNT_READ) begin
        reads.push_back(ev);
      end else if (ev.kind == EV_CNT_CLEAR) begin
        check_reads_before(ev.cycle);
        clear_counter(ev.index, ev.cycle);
      end
    endfunction
  endclass

  // SCHEDULED SYMBOL
  class tb_sym;
    longint unsigned q;
    int unsigned i;
    int unsigned label;
    tb_cfg cfg;
    longint unsigned s_ns, p_ns, w_ns, c_ns, f_ns;
    bit opened, closed, has_slot, prefetched, started, done, abandoned;
    int slot;
    int c_open;
    int left_at;  // cycle the slot left RECEIVING
    int beat;
    dsc_t dl[64];
    bit ul_valid[64];
    int unsigned data[int];  // layer * 4096 + k

    function new(longint unsigned q_in, int unsigned i_in, tb_cfg cfg_in);
      q = q_in;
      i = i_in;
      cfg = cfg_in;
      s_ns = q * cfg.period() + cfg.offset(i);
      p_ns = s_ns - cfg.pa();
      w_ns = p_ns - cfg.rx_early();
      c_ns = p_ns - cfg.rx_late();
      f_ns = p_ns - cfg.lead();
      label = int'((14 * q + i) & 16'hFFFF);
      left_at = 32'h7FFF_FFFF;
      foreach (dl[e]) dl[e] = '0;
      foreach (ul_valid[e]) ul_valid[e] = 0;
    endfunction
  endclass

  // One beat of an accepted packet on its way to the banks
  class tb_row;
    tb_sym sym;
    int packet;
    int taken;
    int due;
    int stream;
    int base;
    int lo, hi;
    bit length_bad;  // a last beat of the wrong length, never written
    logic [BEAT_W-1:0] data;
  endclass

  // Outcome of a frame that reached the section table, final once no slot
  // can leave RECEIVING inside its decision
  class tb_outcome;
    int first;
    int last;
    mfh_rx_outcome_e outcome;
    logic [7:0] msg;
    bit length_bad;
    int packet;  // accepted packet, 0 for none
    tb_sym sym;
  endclass

  // REFERENCE MODEL
  class tb_model extends tb_count_model;
    // bench history, written in bench time
    longint unsigned time_hist[1<<HIST_BITS];
    bit step_hist[1<<HIST_BITS];

    int beat_errors;

    // configuration
    tb_cfg active;
    bit commit_pending;  // bench time, a commit under a running schedule
    longint unsigned apply_slot_q[$];
    tb_cfg apply_cfg_q[$];
    longint unsigned epoch_slot_q[$];  // bench time, for the exact-cycle check
    tb_cfg epoch_cfg_q[$];

    // EtherType and MTU of the format check follow the active set, which
    // changes somewhere in cycles format_lo to format_hi
    tb_cfg format_cfg;
    tb_cfg format_prev;
    int format_lo, format_hi;

    // schedule
    bit running;
    longint unsigned gen_q;
    int unsigned gen_i;
    tb_cfg gen_cfg;
    bit have_last;
    longint unsigned last_w, last_c, last_f, last_p, last_s;
    int align_end;  // last cycle of an alignment
    int stop_at;  // abandon cycle of a cleared ENABLE
    int skip_step;  // step cycle whose skipped symbols are still to be counted
    int skip_count;
    tb_sym syms[$];
    tb_sym playing;
    int last_play_end;

    // DL slot ring
    int free_at[DL_SLOTS];
    int ring_ptr;

    // sequence state per message class and stream
    bit seq_seen[3][16];
    int unsigned seq_expected[3][16];

    // frame in flight
    bit fr_active;
    int fr_first;
    int fr_beats;
    mfh_hdr_t fr_hdr;
    mfh_rx_outcome_e fr_outcome;
    bit fr_header_ok;
    bit fr_writing;
    tb_sym fr_sym;
    tb_sym fr_table_sym;  // symbol whose section table the frame reached
    int fr_packet;
    int packets;

    // rows in the write pipeline, outcomes still open to a slot leaving
    tb_row rows[$];
    tb_outcome deferred[$];
    tb_outcome ul_recent[$];

    tb_ev events[$];

    // cover points, hit counts by name
    int cover_hits[string];
    int last_played_label;

    // statistics
    int stat_frames[9];
    int stat_played;
    int stat_order_skips;
    int stat_no_slot;
    int stat_guard;
    int stat_holdoff;
    int stat_aborted;
    int stat_beats;
    int stat_first_beats;
    int last_cycle;
    bit stage_a_done;
    int reset_release;

    function new();
      name = "MODEL";
      active  = new();
      gen_cfg = active;
      do_reset(0);
    endfunction

    function void hit(string point);
      cover_hits[point] = cover_hits.exists(point) ? cover_hits[point] + 1 : 1;
    endfunction

    // TIME
    function longint unsigned block_time(int c);
      return time_hist[(c-int'(TIME_LATENCY))&((1<<HIST_BITS)-1)];
    endfunction

    function bit step_cycle(int c);
      return step_hist[(c-int'(TIME_LATENCY))&((1<<HIST_BITS)-1)];
    endfunction

    // Estimated cycle of an instant from cycle c on, without steps
    function int cycle_estimate(int c, longint unsigned x_ns);
      longint unsigned now_ns;
      now_ns = block_time(c);
      if (x_ns <= now_ns) return c;
      return c + int'(((x_ns - now_ns) * 8 + 24) / 25);
    endfunction

    // RESET
    function void do_reset(int c);
      // reads before the reset see the counts before it
      settle_outcomes(NEVER);
      check_reads_before(c);
      running   = 0;
      stop_at   = NEVER;
      align_end = -NEVER;
      skip_step = -NEVER;
      skip_count = 0;
      rows.delete();
      ul_recent.delete();
      syms.delete();
      playing = null;
      last_play_end = -NEVER;
      have_last = 0;
      for (int s = 0; s < int'(DL_SLOTS); s++) free_at[s] = c + 1 + CLEAR_CYCLES;
      ring_ptr = 0;
      foreach (seq_seen[m, s]) begin
        seq_seen[m][s] = 0;
        seq_expected[m][s] = 0;
      end
      fr_active = 0;
      fr_writing = 0;
      fr_table_sym = null;
      foreach (cnt[n]) cnt[n].delete();
      active = new();
      gen_cfg = active;
      format_cfg = active;
      format_prev = active;
      format_lo = -(1 << 24);
      format_hi = -(1 << 24);
      reset_release = c + 1;
    endfunction

    // SCHEDULE
    // First symbol with W at or after t_ns, under one configuration
    function void first_at_or_after(longint unsigned t_ns, tb_cfg cfg, output longint unsigned q,
                                    output int unsigned i);
      longint unsigned target, q0;
      target = t_ns + cfg.pa() + cfg.rx_early();
      q0 = target / cfg.period();
      for (longint unsigned qq = q0; qq <= q0 + 1; qq++) begin
        for (int ii = 0; ii < 14; ii++) begin
          if (qq * cfg.period() + cfg.offset(ii) >= target) begin
            q = qq;
            i = ii;
            return;
          end
        end
      end
    endfunction

    // Alignment at block time t_a, which ends in cycle last
    function void align(int c, longint unsigned t_a, int last, bit count_skipped);
      longint unsigned q0;
      int unsigned i0;
      first_at_or_after(t_a + HOLDOFF_NS, active, q0, i0);
      gen_q = q0;
      gen_i = i0;
      gen_cfg = active;
      have_last = 0;
      running = 1;
      align_end = last;
      if (count_skipped) begin
        // symbols whose window opens inside the hold-off are counted at the
        // end of the alignment, unless a new alignment starts before that
        longint unsigned q;
        int i;
        q = q0;
        i = int'(i0);
        skip_step = c;
        skip_count = 0;
        forever begin
          tb_sym s;
          if (i == 0) begin
            if (q == 0) break;
            q--;
            i = 13;
          end else i--;
          s = new(q, i, active);
          if (s.w_ns < t_a) break;
          stat_holdoff++;
          skip_count++;
          hit("symbol_skipped_in_holdoff");
        end
      end
    endfunction

    // Skipped symbols of a step are events of A + 255, six to a cycle, and a
    // counter takes an event of cycle x at the end of x + 1. A step up to
    // A + 256, or an enable written up to A + 253, drops them first.
    function void settle_skipped(int c);
      if (skip_count == 0 || c <= skip_step + ALIGN_CYCLES) return;
      for (int j = 0; j < skip_count; j += 6) begin
        int x;
        x = skip_step + ALIGN_CYCLES - 1 + j / 6;
        count(C_ABANDONED, x + 1, x + 1, (skip_count - j > 6) ? 6 : skip_count - j);
      end
      if (skip_count > 6) hit("skipped_over_six");
      skip_count = 0;
    endfunction

    function void drop_skipped(int c, string why);
      if (skip_count == 0) return;
      hit($sformatf("skipped_dropped_by_%s", why));
      $display("%s INFO cycle %0d: %0d skipped symbols of the step in cycle %0d dropped by %s",
               name, c, skip_count, skip_step, why);
      skip_count = 0;
    endfunction

    // Moves the generator to the next slot, 0 while a commit is unresolved
    function bit cross_boundary(int c);
      longint unsigned next_q;
      next_q = gen_q + 1;
      if (apply_slot_q.size() > 0) begin
        tb_cfg cfg_new;
        longint unsigned slot_new;
        cfg_new  = apply_cfg_q[0];
        slot_new = apply_slot_q[0];
        if (cfg_new.period() == gen_cfg.period()) begin
          if (slot_new == next_q) begin
            gen_cfg = cfg_new;
            active  = cfg_new;
            void'(apply_slot_q.pop_front());
            void'(apply_cfg_q.pop_front());
          end else if (slot_new < next_q) begin
            error(c, $sformatf(
                  "APPLIED_SLOT %0d lies before slot %0d being generated", slot_new, next_q));
            void'(apply_slot_q.pop_front());
            void'(apply_cfg_q.pop_front());
          end
        end else begin
          longint unsigned boundary_ns, q_new;
          boundary_ns = next_q * gen_cfg.period();
          q_new = (boundary_ns + cfg_new.period() - 1) / cfg_new.period();
          if (q_new == slot_new) begin
            next_q  = q_new;
            gen_cfg = cfg_new;
            active  = cfg_new;
            void'(apply_slot_q.pop_front());
            void'(apply_cfg_q.pop_front());
          end else if (q_new > slot_new) begin
            error(c, $sformatf(
                  "APPLIED_SLOT %0d matches no slot boundary (next would be %0d)", slot_new, q_new
                  ));
            void'(apply_slot_q.pop_front());
            void'(apply_cfg_q.pop_front());
          end
        end
      end else if (commit_pending) begin
        return 0;
      end
      gen_q = next_q;
      gen_i = 0;
      return 1;
    endfunction

    // Generates the next scheduled symbol, 0 while blocked
    function bit generate_next(int c);
      forever begin
        tb_sym s;
        if (gen_i == 14) begin
          if (!cross_boundary(c)) return 0;
        end
        s = new(gen_q, gen_i, gen_cfg);
        gen_i++;
        if (have_last && (s.w_ns <= last_w || s.c_ns <= last_c || s.f_ns <= last_f ||
                          s.p_ns <= last_p || s.s_ns <= last_s)) begin
          stat_order_skips++;
          hit("symbol_dropped_by_order_rule");
          count(C_ABANDONED, c - 4096, cycle_estimate(c, s.w_ns) + COUNT_SLACK);
          continue;
        end
        have_last = 1;
        last_w = s.w_ns;
        last_c = s.c_ns;
        last_f = s.f_ns;
        last_p = s.p_ns;
        last_s = s.s_ns;
        syms.push_back(s);
        return 1;
      end
    endfunction

    function tb_sym next_unopened();
      foreach (syms[n]) if (!syms[n].opened) return syms[n];
      return null;
    endfunction

    // Makes sure every symbol whose window may open now is generated
    function bit fill_schedule(int c);
      if (!running) return 1;
      forever begin
        tb_sym s;
        s = (syms.size() > 0) ? syms[$] : null;
        if (s != null && !s.opened && s.w_ns > block_time(c)) return 1;
        if (!generate_next(c)) return 0;
      end
    endfunction

    // SLOTS
    function void release_slot(tb_sym s, int c);
      if (s.has_slot) free_at[s.slot] = c + CLEAR_CYCLES;
    endfunction

    // Counts the outcomes that no slot can change any more
    function void settle_outcomes(int c);
      while (deferred.size() > 0 && deferred[0].first + DECIDE_SPAN < c) begin
        tb_outcome o = deferred.pop_front();
        count_outcome(o.outcome, o.first, o.last);
      end
    endfunction

    // Rows whose cycle at the banks has come
    function void apply_rows(int c);
      while (rows.size() > 0 && rows[0].due <= c) begin
        tb_row w = rows.pop_front();
        if (w.length_bad || w.due >= w.sym.left_at) continue;
        for (int i = 0; i < 16; i++) begin
          int k = w.base + i;
          if (k >= w.lo && k < w.hi) w.sym.data[w.stream*4096+k] = w.data[32*i+:32];
        end
      end
    endfunction

    function mfh_rx_outcome_e cut_outcome(int c, logic [7:0] msg, int first);
      if (msg == MSG_DL_UPLANE) return RX_UNMATCHED;
      if (msg == MSG_DL_CPLANE) return RX_CONFLICT;
      // The UL model decides a UL descriptor against its context, which an
      // abandon frees in the cycle before the DL slot leaves.
      hit("ul_descriptor_at_abandon");
      return RX_ACCEPT_C;
    endfunction

    function void drop_rows(int packet);
      tb_row kept[$];
      foreach (rows[n]) if (rows[n].packet != packet) kept.push_back(rows[n]);
      rows = kept;
    endfunction

    // The slot of s leaves RECEIVING in cycle c
    function void slot_leaves(tb_sym s, int c);
      int lost_first[int];
      bit lost_now  [int];
      s.left_at = c;

      // frames whose lookup the slot leaves under write nothing
      foreach (deferred[n]) begin
        tb_outcome o = deferred[n];
        if (o.sym != s || c - o.first < 1 || c - o.first > DECIDE_SPAN) continue;
        if (!o.length_bad) o.outcome = cut_outcome(c, o.msg, o.first);
        if (o.packet != 0) drop_rows(o.packet);
        hit("slot_left_during_lookup");
      end
      foreach (ul_recent[n])
      if (ul_recent[n].sym == s && c - ul_recent[n].first >= 1 &&
          c - ul_recent[n].first <= DECIDE_SPAN)
        void'(cut_outcome(c, MSG_UL_CPLANE, ul_recent[n].first));
      if (fr_active && fr_table_sym == s && c - fr_first >= 1 && c - fr_first <= DECIDE_SPAN) begin
        fr_outcome = cut_outcome(c, fr_hdr.msg, fr_first);
        hit("slot_left_during_lookup");
        if (fr_writing) begin
          drop_rows(fr_packet);
          fr_writing = 0;
        end
      end

      // beats still on their way are lost, and so is a tail not yet taken
      foreach (rows[n]) begin
        tb_row w = rows[n];
        if (w.sym != s) continue;
        // A last beat of the wrong length checked before c is known not to write.
        if (w.length_bad && w.taken < c - ROW_CHECK_LAT) continue;
        if (!lost_first.exists(w.packet)) begin
          lost_first[w.packet] = w.taken;
          lost_now[w.packet]   = 0;
        end
        if (w.taken >= c - ROW_CHECK_LAT) lost_now[w.packet] = 1;
      end
      if (fr_active && fr_writing && fr_sym == s &&
          fr_beats < (32 + 48 * int'(fr_hdr.prb_count) + 63) / 64) begin
        if (!lost_first.exists(fr_packet)) lost_first[fr_packet] = c;
        lost_now[fr_packet] = 1;
        fr_writing = 0;
        hit("underrun_tail_not_taken");
      end
      // the counter takes an underrun of cycle x at the end of cycle x + 1
      foreach (lost_first[pkt]) begin
        int x;
        x = lost_now[pkt] ? c : lost_first[pkt] + ROW_WRITE_LAT;
        count(C_DL_UNDERRUN, x + 1, x + 1);
        hit("underrun");
        if (x > c) hit("underrun_at_first_lost_beat");
      end
    endfunction

    // A step or a stop abandons as events of A - 2, counted at the end of A - 1
    function void abandon(tb_sym s, int c, bit by_step_or_stop = 0);
      s.abandoned = 1;
      if (by_step_or_stop) count(C_ABANDONED, c - 1, c - 1);
      else count(C_ABANDONED, c, c + COUNT_SLACK);
      if (s.has_slot && !s.done) begin
        if (!s.prefetched) slot_leaves(s, c);
        release_slot(s, c);
      end
    endfunction

    // Time step or disable: abandon every symbol with an open window
    function void abandon_all(int c);
      foreach (syms[n]) begin
        tb_sym s = syms[n];
        if (!s.opened) continue;
        if (s.abandoned || s.done || !s.has_slot) continue;
        abandon(s, c, 1);
      end
      syms.delete();
      playing = null;
    endfunction

    // INSTANTS
    function void instants(int c, longint unsigned now_ns);
      foreach (syms[n]) begin
        tb_sym s = syms[n];
        if (s.abandoned || s.done) continue;
        if (!s.opened && now_ns >= s.w_ns) begin
          int ready;
          s.opened = 1;
          s.c_open = c;
          ready = free_at[ring_ptr];
          if (c >= ready + CLEAR_SLACK) begin
            s.has_slot = 1;
            s.slot = ring_ptr;
            free_at[ring_ptr] = NEVER;
            ring_ptr = (ring_ptr + 1) % int'(DL_SLOTS);
          end else begin
            if (c >= ready - 2)
              undecided(c, $sformatf(
                        "symbol %0d: window opens %0d cycles after its slot's clear ends",
                        s.label,
                        c - ready
                        ));
            s.abandoned = 1;
            stat_no_slot++;
            hit("symbol_dropped_by_slot_rule");
            count(C_ABANDONED, c, c + COUNT_SLACK);
          end
        end
        if (!s.has_slot || s.abandoned) continue;
        if (!s.closed && now_ns >= s.c_ns) s.closed = 1;
        if (!s.prefetched && now_ns >= s.f_ns) begin
          if (last_play_end >= c) begin
            stat_guard++;
            hit("symbol_dropped_by_playout_rule");
            abandon(s, c);
            continue;
          end
          s.prefetched = 1;
          slot_leaves(s, c);
          begin
            int missing = 0;
            foreach (s.dl[e]) if (s.dl[e].valid && s.dl[e].received != s.dl[e].count) missing++;
            count(C_DL_MISSING, c, c + COUNT_SLACK, missing);
          end
        end
        if (s.prefetched && !s.started && now_ns >= s.p_ns) begin
          s.started = 1;
          hit($sformatf("playout_layers_%0d", s.cfg.layers()));
          if (stat_played > 0 && s.label < last_played_label) hit("symbol_number_wrap");
          last_played_label = s.label;
          s.beat = 0;
          if (playing != null) error(c, "model: two play-outs at once");
          playing = s;
          last_play_end = c + int'(s.cfg.k_res()) - 1;
        end
      end
    endfunction

    // PRECODER
    function logic [BEAT_W-1:0] beat_data(tb_sym s, int k);
      logic [BEAT_W-1:0] beat;
      beat = '0;
      for (int l = 0; l < int'(s.cfg.layers()); l++) begin
        int key = l * 4096 + k;
        if (s.data.exists(key)) beat[32*l+:32] = s.data[key];
      end
      return beat;
    endfunction

    function void compare_beat(int c, cyc_rec_t r, bit exp_valid, bit exp_first, bit exp_last,
                               bit exp_abort, int unsigned exp_symbol, logic [BEAT_W-1:0] exp_data,
                               int re = -1);
      bit bad;
      bad = (r.pre_valid !== exp_valid) || (r.pre_first !== exp_first) ||
          (r.pre_last !== exp_last) || (r.pre_abort !== exp_abort) ||
          (r.pre_symbol !== SYM_W'(exp_symbol)) || (r.pre_data !== exp_data);
      if (!bad) return;
      beat_errors++;
      if (beat_errors <= 8) begin
        string lanes;
        lanes = "";
        for (int l = 0; l < 16; l++)
        if (r.pre_data[32*l+:32] !== exp_data[32*l+:32])
          lanes = {lanes, $sformatf(" lane%0d %h/%h", l, r.pre_data[32*l+:32], exp_data[32*l+:32])};
        error(c, $sformatf(
              "precoder seen v%0b f%0b l%0b a%0b sym %0d, expected v%0b f%0b l%0b a%0b sym %0d%s%s",
              r.pre_valid,
              r.pre_first,
              r.pre_last,
              r.pre_abort,
              r.pre_symbol,
              exp_valid,
              exp_first,
              exp_last,
              exp_abort,
              exp_symbol,
              re >= 0 ? $sformatf(" RE %0d", re) : "",
              lanes
              ));
      end else if (beat_errors == 9) begin
        error(c, "further precoder mismatches not listed");
      end
    endfunction

    function void playout(int c, cyc_rec_t r, bit abort_now);
      tb_sym s;
      int k_total;
      s = playing;
      if (s == null) begin
        compare_beat(c, r, 0, 0, 0, 0, 0, '0);
        return;
      end
      k_total = int'(s.cfg.k_res());
      compare_beat(c, r, 1, s.beat == 0, (s.beat == k_total - 1) || abort_now, abort_now, s.label,
                   beat_data(s, s.beat), s.beat);
      if (s.beat == 0) stat_first_beats++;
      if (abort_now && s.beat == k_total - 1) hit("abort_on_last_beat");
      stat_beats++;
      s.beat++;
      if (abort_now) begin
        stat_aborted++;
        hit("aborted_playout");
        playing = null;
        last_play_end = c;
      end else if (s.beat == k_total) begin
        s.done = 1;
        stat_played++;
        count(C_DL_PLAYED, c, c + COUNT_SLACK);
        free_at[s.slot] = c + 1 + CLEAR_CYCLES;
        playing = null;
      end
    endfunction

    // INGRESS
    function bit format_ok(tb_cfg cfg, mfh_hdr_t h, bit last, logic [KEEP_W-1:0] keep);
      if (h.ethertype != 16'(cfg.ethertype())) return 0;
      if (!(h.msg inside {MSG_DL_UPLANE, MSG_DL_CPLANE, MSG_UL_CPLANE})) return 0;
      if (h.stream > 15) return 0;
      if (h.prb_count == 0) return 0;
      if (h.msg == MSG_DL_UPLANE && 18 + 48 * int'(h.prb_count) > int'(cfg.mtu())) return 0;
      if (h.msg != MSG_DL_UPLANE && !(last && $countones(keep) >= 32 && $countones(keep) <= 60))
        return 0;
      return 1;
    endfunction

    function mfh_rx_outcome_e decide(int c, mfh_hdr_t h, bit last, logic [KEEP_W-1:0] keep);
      int unsigned cls, stream, entry, start, cnt_prb;
      int unsigned distance;
      bit in_seq, dup;
      tb_sym s;
      fr_header_ok = 0;
      fr_writing = 0;
      fr_sym = null;
      fr_table_sym = null;

      // format
      if (c >= format_lo && c < format_hi && format_ok(
              format_prev, h, last, keep
          ) != format_ok(
              format_cfg, h, last, keep
          ))
        undecided(c, "format check of a frame while a new EtherType or MTU becomes active");
      if (!format_ok(c >= format_lo ? format_cfg : format_prev, h, last, keep)) return RX_MALFORMED;
      fr_header_ok = 1;

      // sequence, updated for every well-formed frame
      cls = int'(h.msg) - 1;
      stream = int'(h.stream);
      in_seq = 1;
      dup = 0;
      if (seq_seen[cls][stream]) begin
        distance = (seq_expected[cls][stream] - int'(h.seq)) & 16'hFFFF;
        in_seq = (distance == 0);
        dup = (distance >= 1 && distance <= SEQ_DUP_SPAN);
      end
      if (!dup) begin
        seq_seen[cls][stream] = 1;
        seq_expected[cls][stream] = (int'(h.seq) + 1) & 16'hFFFF;
      end

      // window
      s = null;
      foreach (syms[n])
      if (syms[n].opened && !syms[n].closed && syms[n].has_slot && !syms[n].abandoned &&
            c < syms[n].left_at && syms[n].label == int'(h.symbol))
        s = syms[n];
      if (s == null) begin
        tb_sym nxt;
        if (!running || c <= align_end) begin
          if (running) hit("frame_while_aligning");
          return RX_EARLY;
        end
        nxt = next_unopened();
        if (nxt == null) return RX_EARLY;
        if (sym_at_or_after(h.symbol, SYM_W'(nxt.label))) return RX_EARLY;
        if (c <= align_end + ALIGN_CYCLES) hit("late_frame_after_alignment");
        foreach (syms[n])
        if (syms[n].label == int'(h.symbol) && syms[n].has_slot && syms[n].closed && block_time(
                c - 1
            ) < syms[n].c_ns)
          hit("frame_on_window_close_cycle");
        return RX_LATE;
      end

      if (c == s.c_open) hit("frame_on_window_open_cycle");
      if (block_time(c + 1) >= s.c_ns) hit("frame_on_window_last_cycle");

      // range against the symbol's own snapshot
      start   = int'(h.start_prb);
      cnt_prb = int'(h.prb_count);
      if (stream >= s.cfg.layers() || start + cnt_prb > s.cfg.prbs()) return RX_MALFORMED;

      if (dup) return RX_DUPLICATE;
      if (!in_seq) return RX_OUT_OF_SEQ;

      // section table
      fr_table_sym = s;
      entry = stream * 4 + int'(h.section[1:0]);
      if (h.msg == MSG_UL_CPLANE) begin
        if (s.ul_valid[entry]) return RX_CONFLICT;
        s.ul_valid[entry] = 1;
        return RX_ACCEPT_C;
      end
      if (h.msg == MSG_DL_CPLANE) begin
        if (s.dl[entry].valid) return RX_CONFLICT;
        s.dl[entry].valid = 1;
        s.dl[entry].section = h.section;
        s.dl[entry].start = 16'(start);
        s.dl[entry].count = 16'(cnt_prb);
        s.dl[entry].received = 0;
        s.dl[entry].next = 16'(start);
        return RX_ACCEPT_C;
      end
      if (!s.dl[entry].valid || s.dl[entry].section != h.section ||
          start < int'(s.dl[entry].start) ||
          start + cnt_prb > int'(s.dl[entry].start) + int'(s.dl[entry].count))
        return RX_UNMATCHED;
      if (start < int'(s.dl[entry].next)) return RX_DUPLICATE;
      s.dl[entry].received += 16'(cnt_prb);
      s.dl[entry].next = 16'(start + cnt_prb);
      fr_writing = 1;
      fr_sym = s;
      packets++;
      fr_packet = packets;
      hit($sformatf("write_rotation_%0d", (12 * start - 8 + stream + 16) % 16));
      if (start + cnt_prb == 275) hit("packet_ending_in_prb_274");
      return RX_ACCEPT_U;
    endfunction

    function void write_rows(int c, logic [BEAT_W-1:0] data, bit length_bad);
      tb_row w = new();
      w.length_bad = length_bad;
      w.sym = fr_sym;
      w.packet = fr_packet;
      w.taken = c;
      w.due = c + ROW_WRITE_LAT;
      w.stream = int'(fr_hdr.stream);
      w.lo = 12 * int'(fr_hdr.start_prb);
      w.hi = 12 * (int'(fr_hdr.start_prb) + int'(fr_hdr.prb_count));
      w.base = w.lo - 8 + 16 * fr_beats;
      w.data = data;
      rows.push_back(w);
    endfunction

    function void count_outcome(mfh_rx_outcome_e o, int first, int last);
      count(C_RX_FRAMES, first, last + COUNT_SLACK);
      count(outcome_counter(o), first, last + COUNT_SLACK);
      stat_frames[int'(o)]++;
      hit($sformatf("outcome_%s", o.name()));
    endfunction

    function void ingress(int c, cyc_rec_t r);
      int expected_beats;
      bit length_bad, accepted;
      if (!r.ax_valid) return;
      if (!fr_active) begin
        fr_active = 1;
        fr_first = c;
        fr_beats = 0;
        fr_hdr = hdr_unpack(r.ax_data);
        fr_outcome = decide(c, fr_hdr, r.ax_last, r.ax_keep);
      end
      expected_beats = (32 + 48 * int'(fr_hdr.prb_count) + 63) / 64;
      length_bad = r.ax_last &&
          64 * fr_beats + $countones(r.ax_keep) != 32 + 48 * int'(fr_hdr.prb_count);
      if (fr_writing && fr_beats < expected_beats) write_rows(c, r.ax_data, length_bad);
      if (length_bad) fr_writing = 0;
      fr_beats++;
      if (r.ax_last) begin
        length_bad = length_bad && fr_header_ok && fr_hdr.msg == MSG_DL_UPLANE;
        accepted   = (fr_outcome == RX_ACCEPT_U);
        if (length_bad) fr_outcome = RX_MALFORMED;
        // The UL model takes a UL descriptor's count from this cycle, so it is
        // not deferred here.
        if (fr_table_sym != null && fr_hdr.msg == MSG_UL_CPLANE) begin
          tb_outcome o = new();
          o.first = fr_first;
          o.sym   = fr_table_sym;
          ul_recent.push_back(o);
          if (ul_recent.size() > 8) void'(ul_recent.pop_front());
        end
        if (fr_table_sym != null && fr_hdr.msg != MSG_UL_CPLANE && c < fr_first + DECIDE_SPAN) begin
          tb_outcome o = new();
          o.first = fr_first;
          o.last = c;
          o.outcome = fr_outcome;
          o.msg = fr_hdr.msg;
          o.length_bad = length_bad;
          o.packet = accepted ? fr_packet : 0;
          o.sym = fr_table_sym;
          deferred.push_back(o);
        end else begin
          count_outcome(fr_outcome, fr_first, c);
        end
        fr_active = 0;
        fr_writing = 0;
        fr_table_sym = null;
      end
    endfunction

    function int unsigned outcome_counter(mfh_rx_outcome_e o);
      case (o)
        RX_ACCEPT_U: return C_RX_ACCEPT_U;
        RX_ACCEPT_C: return C_RX_ACCEPT_C;
        RX_MALFORMED: return C_RX_MALFORMED;
        RX_EARLY: return C_RX_EARLY;
        RX_LATE: return C_RX_LATE;
        RX_DUPLICATE: return C_RX_DUPLICATE;
        RX_OUT_OF_SEQ: return C_RX_OUT_OF_SEQ;
        RX_UNMATCHED: return C_RX_UNMATCHED;
        default: return C_RX_CONFLICT;
      endcase
    endfunction

    // BENCH EVENTS
    function void bench_events(int c);
      while (events.size() > 0 && events[0].cycle <= c) begin
        tb_ev ev = events.pop_front();
        case (ev.kind)
          // The bench stamps an enable with its APB access cycle and a stop with
          // the cycle after it.
          EV_ENABLE: begin
            if (!running && ev.cycle <= skip_step + ALIGN_CYCLES - 3) drop_skipped(c, "enable");
            if (!running) align(c, block_time(ev.cycle + 1), ev.cycle + 1 + ALIGN_CYCLES, 0);
          end
          EV_DISABLE: begin
            if (running) stop_at = ev.cycle + 1;
          end
          EV_FORMAT: begin
            format_prev = format_cfg;
            format_cfg  = ev.cfg;
            format_lo   = ev.cycle;
            format_hi   = int'(ev.index);
          end
          EV_ACTIVE: begin
            if (!running && skip_count > 0 && ev.cycle < skip_step + ALIGN_CYCLES - 1)
              undecided(c, "a set becomes active while stopped in the skip window of a step");
            active  = ev.cfg;
            gen_cfg = ev.cfg;
          end
          EV_CNT_READ, EV_CNT_CLEAR: counter_event(ev);
          default: ;
        endcase
      end
      while (reads.size() > 0 && reads[0].cycle + 2 * COUNT_SLACK <= c)
      check_read(reads.pop_front());
    endfunction

    // ONE CYCLE
    // Returns 0 when the cycle must wait for a commit to be resolved
    function bit process(int c, cyc_rec_t r);
      longint unsigned now_ns;
      bit step;
      if (r.in_reset) begin
        do_reset(c);
        compare_beat(c, r, 0, 0, 0, 0, 0, '0);
        last_cycle = c;
        return 1;
      end
      now_ns = block_time(c);
      step   = (c - int'(TIME_LATENCY) >= reset_release) && step_cycle(c);
      settle_skipped(c);
      if (!stage_a_done) begin
        bench_events(c);
        stage_a_done = 1;
      end
      if (!step && c != stop_at && !fill_schedule(c)) return 0;
      stage_a_done = 0;

      settle_outcomes(c);
      if (step || c == stop_at) begin
        bit was_running, was_stopping;
        tb_sym was_playing;
        was_running = running;
        was_playing = playing;
        was_stopping = (c == stop_at);
        // TIME_STEPS takes a step as an event of A - 1
        if (step) count(C_TIME_STEPS, c, c);
        if (step && was_running) drop_skipped(c, "step");
        if (c == stop_at) begin
          stop_at = NEVER;
          if (step && was_running) hit("step_in_stop_abandon_cycle");
        end
        if (was_running) begin
          if (was_playing != null && !step) hit("playout_stopped_by_enable");
          if (was_playing != null) begin
            playing = was_playing;
            playout(c, r, 1);
          end else begin
            compare_beat(c, r, 0, 0, 0, 0, 0, '0);
          end
          abandon_all(c);
          if (was_playing != null) was_playing.abandoned = 1;
          // a step in the abandon cycle of a stop is acted on, and the
          // schedule then stays stopped
          if (step) align(c, now_ns, c + ALIGN_CYCLES - 1, 1);
          if (!step || was_stopping) running = 0;
        end else begin
          compare_beat(c, r, 0, 0, 0, 0, 0, '0);
        end
      end else begin
        if (running) instants(c, now_ns);
        playout(c, r, 0);
      end
      apply_rows(c);
      ingress(c, r);

      // drop finished symbols
      while (syms.size() > 0 && (syms[0].done || syms[0].abandoned || (syms[0].opened && !syms[0].has_slot)))
      void'(syms.pop_front());
      last_cycle = c;
      return 1;
    endfunction

    // Remaining counter reads at the end of a test
    function void flush();
      settle_outcomes(NEVER);
      check_reads_before(NEVER);
    endfunction

    // EXACT-CYCLE CHECK
    // 1 when a first beat of symbol label in this cycle is on its play-out
    // instant, 0 when it is not, -1 when no scheduled symbol has that label
    function int first_beat_on_instant(int unsigned label, longint unsigned now_ns,
                                       longint unsigned prev_ns, output longint unsigned p_found);
      longint best_dist;
      bit found;
      best_dist = -1;
      found = 0;
      p_found = 0;
      foreach (epoch_cfg_q[e]) begin
        tb_cfg cfg;
        longint unsigned q_est;
        cfg   = epoch_cfg_q[e];
        q_est = (now_ns + cfg.pa()) / cfg.period();
        for (longint unsigned q = (q_est > 0 ? q_est - 1 : 0); q <= q_est + 1; q++) begin
          if (q < epoch_slot_q[e]) continue;
          for (int i = 0; i < 14; i++) begin
            longint unsigned p;
            longint distance_ns;
            if (((14 * q + i) & 16'hFFFF) != label) continue;
            p = q * cfg.period() + cfg.offset(i) - cfg.pa();
            distance_ns = (p > now_ns) ? longint'(p - now_ns) : longint'(now_ns - p);
            if (!found || distance_ns < best_dist) begin
              best_dist = distance_ns;
              p_found = p;
              found = 1;
            end
          end
        end
      end
      if (!found) return -1;
      return (p_found <= now_ns && p_found > prev_ns) ? 1 : 0;
    endfunction
  endclass

endpackage
