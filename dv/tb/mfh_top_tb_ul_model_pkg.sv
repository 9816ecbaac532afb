package mfh_top_tb_ul_model_pkg;
  import mfh_pkg::*;
  import mfh_top_tb_cfg_pkg::*;
  import mfh_top_tb_model_pkg::*;

  localparam int UL_SLACK = 24;  // cycles from an event to its counter
  localparam int UL_ORDER_SLACK = int'(UL_CHOICE_LAT);
  localparam int UL_KEEP_FREED = 16;  // freed contexts kept for late frames

  // CYCLE RECORD
  // Combiner and MAC transmit ports of one cycle
  typedef struct packed {
    logic comb_valid;
    logic comb_first;
    logic [SYM_W-1:0] comb_symbol;
    logic [BEAT_W-1:0] comb_data;
    logic m_valid;
    logic m_ready;
    logic m_last;
    logic m_user;
    logic [KEEP_W-1:0] m_keep;
    logic [BEAT_W-1:0] m_data;
  } ul_rec_t;

  // Combiner RE of one layer and column. The low half names the layer and
  // column, the high half mixes in the symbol, so no two are equal.
  function automatic logic [31:0] comb_re(int unsigned symbol, int unsigned layer, int unsigned k);
    logic [15:0] low;
    low = {4'(layer), 12'(k)};
    return {16'(symbol) ^ {low[11:0], low[15:12]}, low};
  endfunction

  function automatic logic [BEAT_W-1:0] comb_beat(int unsigned symbol, int unsigned k);
    logic [BEAT_W-1:0] beat;
    for (int l = 0; l < int'(LAYERS); l++) beat[32*l+:32] = comb_re(symbol, l, k);
    return beat;
  endfunction

  typedef enum int {
    CTX_WAITING,
    CTX_FILLING,
    CTX_PENDING,
    CTX_FREED
  } ul_ctx_state_e;

  typedef enum int {
    SEC_NONE,
    SEC_PENDING,
    SEC_STARTED,  // every packet started
    SEC_LATE,
    SEC_OVERRUN,
    SEC_CUT  // context freed without a count
  } ul_sec_state_e;

  // UL CONTEXT
  class ul_ctx;
    int unsigned label;
    longint unsigned s_ns;
    int unsigned layers;
    int unsigned prbs;
    int c_alloc;
    ul_ctx_state_e state;
    int c_release;
    int c_free;  // last cycle the context is live
    string release_why;
    int slot;
    int c_complete;
    int c_tx_open;
    longint unsigned e_ns;  // expiry, from the set active at allocation
    int late_since;
    bit extra_counted;
    logic [BEAT_W-1:0] cols[$];
    ul_sec_state_e sec[64];
    int unsigned section[64];
    int unsigned start[64];
    int unsigned count[64];
    int unsigned next[64];
    int c_stored[64];
    int first_offer;
    int last_take;
    int frames;

    function new(int unsigned label_in, longint unsigned s_in, tb_cfg cfg, int c);
      label = label_in;
      s_ns = s_in;
      layers = cfg.layers();
      prbs = cfg.prbs();
      c_alloc = c;
      state = CTX_WAITING;
      c_release = NEVER;
      c_free = NEVER;
      c_complete = NEVER;
      c_tx_open = NEVER;
      late_since = NEVER;
      first_offer = NEVER;
      last_take = NEVER;
      foreach (sec[e]) sec[e] = SEC_NONE;
    endfunction

    function bit live();
      return state != CTX_FREED;
    endfunction

    function bit has_pending();
      foreach (sec[e]) if (sec[e] == SEC_PENDING) return 1;
      return 0;
    endfunction

    function int pending_count();
      int n = 0;
      foreach (sec[e]) if (sec[e] == SEC_PENDING) n++;
      return n;
    endfunction
  endclass

  // One frame on the transmit port, from its first offer to its last beat
  class ul_frame;
    ul_ctx ctx;
    int entry;
    mfh_hdr_t hdr;
    int beats;
    int bytes;
    int o_first;
    int t_lo;
    int t_hi;
    int beat;
    bit all_own;
    bit own_or_zero;
    bit planned;  // header matched the model's next packet
    logic [BEAT_W-1:0] own[$];
  endclass

  // UL C-plane frame that passed checks 1 to 4, decided three cycles after its beat
  class ul_decision;
    int t;
    mfh_hdr_t hdr;
    cnt_ev_t ev;
  endclass

  // Sections counted when their context was freed. A stalled port may still
  // hold frames of them that started before, so the count waits until the
  // port has had time to show those frames.
  class ul_unsettled;
    ul_ctx ctx;
    int entry;
    int unsigned idx;
    int lo;
    int hi;
    bit maybe_late;
  endclass

  // UPLINK REFERENCE MODEL
  // Runs in step with the downlink model, one cycle record at a time, and
  // takes the schedule, the block time and the active set from it.
  class tb_ul_model extends tb_count_model;
    tb_model dl;

    int frame_errors;
    tb_ev events[$];

    ul_ctx ctxs[$];
    tb_sym allocated[$];
    ul_unsettled unsettled[$];
    ul_decision decisions[$];

    // combiner intake
    ul_ctx fill;
    ul_ctx last_filled;
    bit discarding;
    int ring_ptr;
    ul_ctx slot_owner[UL_SLOTS];
    int last_reset_cycle;

    // transmit port
    ul_frame cur;
    int stall_total;
    int stall_hist[1<<HIST_BITS];
    int unsigned seq_tx[LAYERS];

    // start ranges, from the tready history and the beats taken
    int low_total;
    int low_hist[1<<HIST_BITS];  // tready-low cycles up to each cycle
    int taken_total;  // beats taken since reset
    int take_cycle[16];  // take cycle of beat n at n mod 16
    int beats_started;  // beats of the frames offered since reset

    // Pacer bucket in 1/16 bytes. For each cycle the previous packet may have
    // started in, prev_after holds the most the bucket can hold in the cycle
    // after, or -1 where it cannot have started. Reset acts as a start of
    // nothing that leaves the bucket empty.
    int prev_lo;
    int prev_hi;
    int prev_gap;  // cycles from a start to the earliest next start
    longint prev_after[];

    bit trace;  // +UL_TRACE lists frames, descriptors and combiner symbols

    // statistics
    int stat_frames;
    int stat_killed;
    int stat_bytes;
    int stat_late;
    int stat_overrun;
    int stat_incomplete;
    int stat_conflicts;
    int stat_edf_checks;
    int stat_beats;

    function new(tb_model dl_in);
      dl = dl_in;
      name = "UL MODEL";
      trace = $test$plusargs("UL_TRACE");
      do_reset(0);
    endfunction

    function void hit(string point);
      dl.hit(point);
    endfunction

    // COUNTERS
    function void bench_events(int c);
      while (events.size() > 0 && events[0].cycle <= c) counter_event(events.pop_front());
      while (reads.size() > 0 && reads[0].cycle + 2 * UL_SLACK <= c &&
             !(unsettled.size() > 0 && unsettled[0].lo <= reads[0].cycle + 3))
      check_read(reads.pop_front());
    endfunction

    function void flush();
      decide_descriptors(NEVER);
      settle(NEVER);
      check_reads_before(NEVER);
    endfunction

    // RESET
    function void do_reset(int c);
      check_reads_before(c);
      for (int n = int'(C_UL_INCOMPLETE); n < int'(NUM_COUNTERS); n++) cnt[n].delete();
      ctxs.delete();
      allocated.delete();
      unsettled.delete();
      decisions.delete();
      fill = null;
      last_filled = null;
      discarding = 1;
      ring_ptr = 0;
      foreach (slot_owner[s]) slot_owner[s] = null;
      cur = null;
      foreach (seq_tx[s]) seq_tx[s] = 0;
      taken_total = 0;
      beats_started = 0;
      prev_lo = c;
      prev_hi = c;
      prev_gap = 1;
      prev_after = new[1];
      prev_after[0] = 0;
      last_reset_cycle = c;
    endfunction

    // CONFIGURATION
    // Active set in cycle c, as the register map shows it
    function tb_cfg cfg_at(int c);
      return (c >= dl.format_hi) ? dl.format_cfg : dl.format_prev;
    endfunction

    // The deadline table changed near cycle c
    function bit table_changing(int lo, int hi);
      bit differs = 0;
      for (int s = 0; s < 16; s++)
      if (dl.format_cfg.w[W_UL_DEADLINE+s] != dl.format_prev.w[W_UL_DEADLINE+s]) differs = 1;
      if (!differs) return 0;
      return hi >= dl.format_lo && lo <= dl.format_hi + UL_ORDER_SLACK;
    endfunction

    function longint unsigned max_deadline(tb_cfg cfg);
      longint unsigned m = 0;
      for (int s = 0; s < 16; s++)
      if (longint'(cfg.w[W_UL_DEADLINE+s]) > m) m = longint'(cfg.w[W_UL_DEADLINE+s]);
      return m;
    endfunction

    function longint unsigned deadline(ul_ctx x, int unsigned stream, tb_cfg cfg);
      return x.s_ns + longint'(cfg.w[W_UL_DEADLINE+stream]);
    endfunction

    // PRBs of the next packet of an entry
    function int unsigned next_count(ul_ctx x, int e, tb_cfg cfg);
      int unsigned rest, limit;
      rest  = x.start[e] + x.count[e] - x.next[e];
      limit = cfg.max_pkt_prbs();
      return rest > limit ? limit : rest;
    endfunction

    // The next packet of entry e can start at block time t_ns and finish by its deadline
    function bit fits(ul_ctx x, int e, longint unsigned t_ns, tb_cfg cfg);
      int unsigned beats;
      beats = (32 + 48 * next_count(x, e, cfg) + 63) / 64;
      return t_ns + (25 * (longint'(UL_START_LAT) + beats - 1) + 7) / 8 <= deadline(x, e / 4, cfg);
    endfunction

    function bit class_fits(ul_ctx x, int unsigned stream, longint unsigned t_ns, tb_cfg cfg);
      for (int j = 0; j < 4; j++) begin
        int e = 4 * stream + j;
        if (x.sec[e] == SEC_PENDING && fits(x, e, t_ns, cfg)) return 1;
      end
      return 0;
    endfunction

    function int class_since(ul_ctx x, int unsigned stream);
      int since, first_stored;
      first_stored = NEVER;
      for (int j = 0; j < 4; j++) begin
        int e = 4 * stream + j;
        if (x.sec[e] == SEC_PENDING && x.c_stored[e] < first_stored) first_stored = x.c_stored[e];
      end
      since = x.c_complete;
      if (x.c_tx_open > since) since = x.c_tx_open;
      if (first_stored > since) since = first_stored;
      return since;
    endfunction

    // Class a goes before class b
    function bit goes_before(ul_ctx a, int unsigned sa, ul_ctx b, int unsigned sb, tb_cfg cfg);
      longint unsigned da, db;
      da = deadline(a, sa, cfg);
      db = deadline(b, sb, cfg);
      if (da != db) return da < db;
      if (a.s_ns != b.s_ns) return a.s_ns < b.s_ns;
      return sa < sb;
    endfunction

    // CONTEXTS
    function ul_ctx find_live(int unsigned label);
      for (int n = ctxs.size() - 1; n >= 0; n--)
      if (ctxs[n].live() && ctxs[n].label == label) return ctxs[n];
      return null;
    endfunction

    function int live_count();
      int n = 0;
      foreach (ctxs[i]) if (ctxs[i].live()) n++;
      return n;
    endfunction

    function void free_ctx(ul_ctx x, int c, string why);
      if (trace)
        $display(
            "UL TRACE cycle %0d symbol %0d freed (%s), %0d sections pending",
            c,
            x.label,
            why,
            x.pending_count()
        );
      x.state = CTX_FREED;
      x.c_release = c;
      x.release_why = why;
      // free cycle by cause, seen here in the cycle E(n) is reached, in the
      // step or abandon cycle, or in the cycle of the ending first beat. A
      // first beat in the expiry's own free cycle frees the context there.
      if (why == "expiry" || why == "step" || why == "disable") x.c_free = c - 1;
      else if (why == "drained") x.c_free = c;
      else if (dl.block_time(c + 1) >= x.e_ns) x.c_free = c;
      else x.c_free = c + 1;
      foreach (slot_owner[s]) if (slot_owner[s] == x) slot_owner[s] = null;
      if (fill == x) begin
        fill = null;
        discarding = 1;
        stat_incomplete++;
        count(C_UL_INCOMPLETE, c, c + UL_SLACK);
        hit("ul_symbol_freed_while_filling");
      end
      if (last_filled == x && why != "drained") last_filled = null;
      foreach (x.sec[e]) if (x.sec[e] == SEC_PENDING) x.sec[e] = SEC_CUT;
      if (cur != null && cur.ctx == x && why != "drained")
        hit($sformatf("ul_release_under_frame_%s", why));
    endfunction

    // Sections not yet started count late, one context per cycle
    function void free_all(int c, string why);
      foreach (ctxs[n]) begin
        if (!ctxs[n].live()) continue;
        if (ctxs[n].has_pending()) hit("ul_late_at_abandon");
        count_pending(ctxs[n], c, C_UL_LATE, c - 2, c + UL_SLACK + int'(UL_CONTEXTS), 1);
        free_ctx(ctxs[n], c, why);
      end
      discarding  = 1;
      last_filled = null;
    endfunction

    // Every pending section is counted in one counter. One that could no
    // longer finish by its deadline when an overrun drops it may already
    // have been dropped as late, so it may be in either counter.
    function void count_pending(ul_ctx x, int c, int unsigned idx, int lo, int hi, bit defer);
      tb_cfg cfg;
      cfg = cfg_at(c);
      foreach (x.sec[e]) begin
        ul_unsettled u;
        if (x.sec[e] != SEC_PENDING) continue;
        u = new();
        u.ctx = x;
        u.entry = e;
        u.idx = idx;
        u.lo = lo;
        u.hi = hi;
        // An overrun frees the context in the cycle after the first beat, and
        // the scheduler may still drop a section as late in that cycle
        u.maybe_late = idx == C_UL_OVERRUN && x.state == CTX_PENDING &&
            !fits(x, e, dl.block_time(c + 1), cfg);
        x.sec[e] = (idx == C_UL_LATE) ? SEC_LATE : SEC_OVERRUN;
        if (defer) unsettled.push_back(u);
        else count_section(u);
      end
    endfunction

    function void count_section(ul_unsettled u);
      if (u.maybe_late) begin
        count(C_UL_OVERRUN, u.lo, u.hi, 1, 1);
        count(C_UL_LATE, u.lo - 2048, u.hi, 1, 1);
        hit("ul_overrun_after_deadline");
      end else begin
        count(u.idx, u.lo, u.hi);
        if (u.idx == C_UL_LATE) stat_late++;
        else stat_overrun++;
      end
    endfunction

    // Counts a freed section once its frames can no longer appear, unless
    // every packet of it turned out to have started
    function void settle(int c);
      ul_unsettled kept[$];
      foreach (unsettled[n]) begin
        ul_unsettled u = unsettled[n];
        int since = u.ctx.c_release;
        if (c != NEVER && c - since <= 64 + 2 * stalls_between(since, c)) begin
          kept.push_back(u);
          continue;
        end
        if (u.ctx.next[u.entry] < u.ctx.start[u.entry] + u.ctx.count[u.entry]) count_section(u);
        else hit("ul_frame_started_before_release");
      end
      unsettled = kept;
    endfunction

    // Last cycle a packet of x may start
    function int last_start(ul_ctx x);
      if (x.c_free == NEVER) return NEVER;
      if (x.release_why == "drained") return x.c_free + 1;
      return x.c_free;
    endfunction

    function bit is_unsettled(ul_ctx x, int e);
      foreach (unsettled[n]) if (unsettled[n].ctx == x && unsettled[n].entry == e) return 1;
      return 0;
    endfunction

    function void window_opens(int c);
      foreach (dl.syms[n]) begin
        tb_sym s = dl.syms[n];
        bit seen = 0;
        if (!(s.opened && s.has_slot && s.c_open == c)) continue;
        foreach (allocated[a]) if (allocated[a] == s) seen = 1;
        if (seen) continue;
        allocated.push_back(s);
        if (allocated.size() > 64) void'(allocated.pop_front());
        if (live_count() >= int'(UL_CONTEXTS)) begin
          bit maybe_free = 0;
          foreach (ctxs[i]) if (ctxs[i].live() && ctxs[i].late_since != NEVER) maybe_free = 1;
          if (maybe_free)
            undecided(c, $sformatf(
                      "symbol %0d opens while a context may be draining its late sections", s.label
                      ));
          hit("ul_no_context_left");
          continue;
        end
        begin
          ul_ctx x = new(s.label, s.s_ns, s.cfg, c);
          x.e_ns = s.s_ns + max_deadline(cfg_at(c));
          if (c >= dl.format_lo && c <= dl.format_hi && max_deadline(
                  dl.format_prev
              ) != max_deadline(
                  dl.format_cfg
              ))
            undecided(c, "UL context allocated while a new deadline table becomes active");
          ctxs.push_back(x);
        end
      end
      // forget contexts long freed
      while (ctxs.size() > int'(UL_CONTEXTS) + UL_KEEP_FREED && !ctxs[0].live())
      void'(ctxs.pop_front());
    endfunction

    // INGRESS
    // The downlink model decides checks 1 to 4. A UL descriptor that passes
    // them waits here until its decision cycle has been modelled.
    function void ul_descriptor(int c, cyc_rec_t r);
      ul_decision d;
      if (!(r.ax_valid && r.ax_last)) return;
      if (dl.fr_hdr.msg != MSG_UL_CPLANE) return;
      if (dl.fr_outcome == RX_CONFLICT) hit("ul_descriptor_conflict");
      if (dl.fr_outcome != RX_ACCEPT_C) return;
      d = new();
      d.t = c;
      d.hdr = dl.fr_hdr;
      d.ev = dl.cnt[C_RX_ACCEPT_C].pop_back();
      decisions.push_back(d);
    endfunction

    // Decides in cycle t + 3 against the contexts live in that cycle. The
    // model has then seen every free up to t + 3, which it records up to one
    // cycle late, so this runs in cycle t + 5 before the cycle's own events.
    function void decide_descriptors(int c);
      while (decisions.size() > 0 && decisions[0].t + 5 <= c) begin
        ul_decision d = decisions.pop_front();
        mfh_hdr_t h = d.hdr;
        ul_ctx x;
        int e, at;
        at = d.t + 3;
        x = null;
        for (int n = ctxs.size() - 1; n >= 0 && x == null; n--)
        if (ctxs[n].label == int'(h.symbol) && ctxs[n].c_alloc <= at &&
            (ctxs[n].live() || ctxs[n].c_free > at))
          x = ctxs[n];
        e = 4 * int'(h.stream) + int'(h.section[1:0]);
        if (x != null && x.sec[e] == SEC_NONE) begin
          if (x.state == CTX_PENDING && x.late_since != NEVER)
            undecided(c, "UL descriptor for a symbol that may have drained");
          if (x.release_why == "drained")
            undecided(c, "UL descriptor decided while its symbol drains");
          x.sec[e] = SEC_PENDING;
          x.section[e] = int'(h.section);
          x.start[e] = int'(h.start_prb);
          x.count[e] = int'(h.prb_count);
          x.next[e] = int'(h.start_prb);
          x.c_stored[e] = at;
          x.late_since = NEVER;
          dl.cnt[C_RX_ACCEPT_C].push_back(d.ev);
          if (trace)
            $display(
                "UL TRACE cycle %0d descriptor symbol %0d stream %0d section %0d PRBs %0d+%0d",
                at,
                h.symbol,
                h.stream,
                h.section,
                h.start_prb,
                h.prb_count
            );
          if (x.state == CTX_PENDING) hit("ul_descriptor_while_pending");
          // stored in the last cycles of a context the model has already freed
          if (!x.live()) begin
            hit("ul_descriptor_before_free");
            if (x.release_why == "overrun") begin
              count_pending(x, x.c_release, C_UL_OVERRUN, x.c_release, x.c_release + UL_SLACK, 1);
            end else begin
              x.sec[e] = SEC_CUT;
            end
          end
          continue;
        end
        dl.cnt[C_RX_CONFLICT].push_back(d.ev);
        dl.stat_frames[int'(RX_ACCEPT_C)]--;
        dl.stat_frames[int'(RX_CONFLICT)]++;
        dl.cover_hits["outcome_RX_ACCEPT_C"]--;
        hit("outcome_RX_CONFLICT");
        stat_conflicts++;
        if (x != null) begin
          hit("ul_descriptor_conflict");
        end else begin
          ul_ctx gone = null;
          foreach (ctxs[n]) if (ctxs[n].label == int'(h.symbol) && ctxs[n].c_free == at) gone = ctxs[n];
          hit(gone != null ? "ul_descriptor_at_free" : "ul_descriptor_without_context");
        end
      end
    endfunction

    // TIME
    function void instants(int c);
      longint unsigned now_ns;
      tb_cfg cfg;
      now_ns = dl.block_time(c);
      cfg = cfg_at(c);
      foreach (ctxs[n]) begin
        ul_ctx x = ctxs[n];
        if (!x.live()) continue;
        if (x.c_tx_open == NEVER && now_ns >= x.s_ns + longint'(cfg.w[W_UL_TX_OPEN]))
          x.c_tx_open = c;
        if (now_ns >= x.e_ns) begin
          if (x.has_pending()) hit("ul_late_at_expiry");
          foreach (allocated[a]) if (allocated[a].c_open == c - 1) hit("ul_expiry_at_window_open");
          count_pending(x, c, C_UL_LATE, c - 2, c + UL_SLACK, 1);
          free_ctx(x, c, "expiry");
          continue;
        end
        // a context whose sections are all too late is dropped by the
        // scheduler once it picks them, which the pacer and a stalled port may delay
        if (x.state == CTX_PENDING && (cur == null || cur.ctx != x)) begin
          bit all_late = 1;
          foreach (x.sec[e]) if (x.sec[e] == SEC_PENDING && fits(x, e, now_ns, cfg)) all_late = 0;
          if (!all_late) x.late_since = NEVER;
          else if (x.late_since == NEVER) x.late_since = c;
          else if (c > x.late_since + drop_bound(cfg) + 2 * stalls_between(x.late_since, c)) begin
            hit("ul_late_at_deadline");
            count_pending(x, c, C_UL_LATE, x.late_since - 16, c + UL_SLACK, 1);
            free_ctx(x, c, "drained");
          end
        end
      end
    endfunction

    // Cycles a scheduler may take to reach a class, from the pacer and one frame
    function int drop_bound(tb_cfg cfg);
      int cap;
      cap = 32 + 48 * int'(cfg.max_pkt_prbs()) + int'(cfg.w[W_PACER_OVERHEAD][7:0]);
      return 400 + (16 * cap) / (cfg.w[W_PACER_RATE][15:0] == 0 ? 1 : int'(cfg.w[W_PACER_RATE][15:0]));
    endfunction

    function int stalls_between(int a, int b);
      if (b - a >= (1 << HIST_BITS) - 8) return b - a;
      return stall_hist[b&((1<<HIST_BITS)-1)] - stall_hist[a&((1<<HIST_BITS)-1)];
    endfunction

    // COMBINER
    function void combiner(int c, ul_rec_t u);
      if (!u.comb_valid) return;
      if (c == last_reset_cycle + 1) hit("ul_comb_beat_after_reset");
      if (u.comb_first) begin
        ul_ctx x, older;
        if (fill != null) begin
          hit("ul_symbol_short");
          stat_incomplete++;
          count(C_UL_INCOMPLETE, c, c + UL_SLACK);
          x = fill;
          fill = null;
          free_ctx(x, c, "incomplete");
        end
        last_filled = null;
        discarding = 0;
        x = find_live(int'(u.comb_symbol));
        if (x == null || x.state != CTX_WAITING) begin
          hit("ul_symbol_no_context");
          stat_incomplete++;
          count(C_UL_INCOMPLETE, c, c + UL_SLACK);
          discarding = 1;
          return;
        end
        older = slot_owner[ring_ptr];
        // expiry in this cycle comes first, and the slot is released with it
        if (older != null && dl.block_time(c + 1) >= older.e_ns) begin
          hit("ul_first_beat_in_expiry_free_cycle");
          if (older.has_pending()) hit("ul_late_at_expiry");
          count_pending(older, c + 1, C_UL_LATE, c - 1, c + 1 + UL_SLACK, 1);
          free_ctx(older, c + 1, "expiry");
          older = null;
        end
        if (older != null) begin
          hit("ul_overrun");
          if (cur != null && cur.ctx == older) hit("ul_overrun_with_frame_on_wire");
          count_pending(older, c, C_UL_OVERRUN, c, c + UL_SLACK, 1);
          free_ctx(older, c, "overrun");
        end
        x.state = CTX_FILLING;
        x.slot = ring_ptr;
        slot_owner[ring_ptr] = x;
        x.cols.delete();
        x.cols.push_back(u.comb_data);
        fill = x;
        return;
      end
      if (fill != null) begin
        fill.cols.push_back(u.comb_data);
        if (fill.cols.size() == 12 * fill.prbs) begin
          ul_ctx x = fill;
          x.state = CTX_PENDING;
          x.c_complete = c;
          ring_ptr = (ring_ptr + 1) % int'(UL_SLOTS);
          fill = null;
          last_filled = x;
          hit("ul_symbol_complete");
          if (trace)
            $display("UL TRACE cycle %0d symbol %0d complete in slot %0d", c, x.label, x.slot);
          if (!x.has_pending()) free_ctx(x, c, "drained");
        end
        return;
      end
      if (last_filled != null && !discarding) begin
        if (!last_filled.extra_counted) begin
          last_filled.extra_counted = 1;
          stat_incomplete++;
          count(C_UL_INCOMPLETE, c, c + UL_SLACK);
          hit("ul_symbol_long");
        end
      end
    endfunction

    // TRANSMIT PORT
    function logic [BEAT_W-1:0] own_beat(ul_frame f, int m);
      logic [BEAT_W-1:0] beat;
      int lo, hi;
      beat = (m == 0) ? hdr_pack(f.hdr) : '0;
      if (f.ctx == null) return beat;
      lo = 12 * int'(f.hdr.start_prb);
      hi = 12 * (int'(f.hdr.start_prb) + int'(f.hdr.prb_count));
      for (int i = 0; i < 16; i++) begin
        int k = lo - 8 + 16 * m + i;
        if (m == 0 && i < 8) continue;
        if (k >= lo && k < hi && k < f.ctx.cols.size())
          beat[32*i+:32] = f.ctx.cols[k][32*int'(f.hdr.stream)+:32];
      end
      return beat;
    endfunction

    function logic [KEEP_W-1:0] keep_of_beat(ul_frame f, int m);
      int n;
      if (m < f.beats - 1) return '1;
      n = f.bytes - 64 * (f.beats - 1);
      return KEEP_W'((65'(1) << n) - 1);
    endfunction

    // START RANGE
    // The first beat of a packet started in cycle t is offered in t + 8 when
    // tready is high from t to t + 7, so a start before the offer minus 8
    // needs a low cycle in its first 8. A packet starts only while at most 8
    // beats of earlier frames wait to be taken, and only after the previous
    // packet has issued its last read, one read per beat.
    function int lows_in(int a, int b);
      if (b - a >= (1 << HIST_BITS) - 8) return 1;
      return low_hist[b&((1<<HIST_BITS)-1)] - low_hist[(a-1)&((1<<HIST_BITS)-1)];
    endfunction

    function bit may_start(int t, int o);
      return t == o - int'(UL_START_LAT) || lows_in(t, t + int'(UL_START_LAT) - 1) > 0;
    endfunction

    function void start_range(ul_frame f, int o);
      int lo, hi;
      hi = o - int'(UL_START_LAT);
      lo = last_reset_cycle + 1;
      if (prev_lo + prev_gap > lo) lo = prev_lo + prev_gap;
      if (taken_total != beats_started)
        error(o, $sformatf(
              "UL frame offered in cycle %0d while %0d beats of earlier frames were not taken",
              o,
              beats_started - taken_total
              ));
      else if (beats_started > int'(UL_START_LAT) &&
               take_cycle[(beats_started-int'(UL_START_LAT)-1)%16] + 1 > lo)
        lo = take_cycle[(beats_started-int'(UL_START_LAT)-1)%16] + 1;
      if (lo > hi) begin
        error(o, $sformatf(
              "UL frame offered in cycle %0d has no start cycle that the start rules allow (earliest %0d, latest %0d): more than 8 beats of earlier frames waited, or the previous packet's reads were not issued",
              o,
              lo,
              hi
              ));
        lo = hi;
      end
      while (lo < hi && !may_start(lo, o)) lo++;
      f.t_lo = lo;
      f.t_hi = hi;
      if (lo != hi) hit("ul_start_range_under_stall");
    endfunction

    // PACER
    // A packet starts in t only when b(t) + PACER_RATE holds its charge, and
    // then b(t + 1) = min(cap, b(t) + PACER_RATE - charge). The model carries
    // the largest bucket that some start cycles within the ranges allow, so a
    // start is an error only when no choice of earlier starts lets it through.
    // With tready high every range is one cycle and the bucket is exact.
    function void pacer_check(ul_frame f, tb_cfg cfg, int gap);
      longint rate, overhead, cap, charge, q, via;
      longint after[];
      bit free_run, any;
      rate = longint'(cfg.w[W_PACER_RATE][15:0]);
      overhead = longint'(cfg.w[W_PACER_OVERHEAD][7:0]);
      cap = 16 * (32 + 48 * longint'(cfg.max_pkt_prbs()) + overhead);
      charge = 16 * (longint'(f.bytes) + overhead);
      after = new[f.t_hi - f.t_lo + 1];
      // a set changing near the start leaves the bucket unknown, and so does
      // a range too long to follow, so the bucket is taken as full there
      free_run = rate == 0 || (f.t_hi + 64 >= dl.format_lo && f.t_lo <= dl.format_hi + 64) ||
          f.t_hi - prev_lo > (1 << (HIST_BITS - 2));
      any = 0;
      q = -1;
      for (int t = free_run ? f.t_lo : prev_lo + prev_gap; t <= f.t_hi; t++) begin
        int tp = t - prev_gap;
        if (q >= 0) q = (q + rate > cap) ? cap : q + rate;
        if (!free_run && tp >= prev_lo && tp <= prev_hi && prev_after[tp-prev_lo] >= 0) begin
          via = prev_after[tp-prev_lo] + rate * longint'(prev_gap - 1);
          if (via > cap) via = cap;
          if (via > q) q = via;
        end
        if (free_run) q = cap;
        if (t < f.t_lo) continue;
        after[t-f.t_lo] = -1;
        if (q < 0 || !may_start(t, f.o_first) || q + rate < charge) continue;
        after[t-f.t_lo] = (q + rate - charge > cap) ? cap : q + rate - charge;
        any = 1;
      end
      if (!any && !free_run) begin
        error(f.o_first, $sformatf(
              "UL frame of symbol %0d stream %0d started in cycles %0d to %0d, and in none of them can the pacer hold its charge of %0d/16 (rate %0d/16, cap %0d/16)",
              f.hdr.symbol,
              f.hdr.stream,
              f.t_lo,
              f.t_hi,
              charge,
              rate,
              cap
              ));
        foreach (after[n]) after[n] = cap - charge + rate > cap ? cap : cap - charge + rate;
      end else if (!free_run) begin
        hit("ul_pacer_checked");
        if (f.t_lo != f.t_hi) hit("ul_pacer_checked_under_stall");
      end
      prev_after = after;
      prev_lo = f.t_lo;
      prev_hi = f.t_hi;
      prev_gap = gap;
    endfunction

    function ul_ctx find_for_frame(int unsigned label);
      for (int n = ctxs.size() - 1; n >= 0; n--)
      if (ctxs[n].label == label && ctxs[n].c_complete != NEVER) return ctxs[n];
      return null;
    endfunction

    function void frame_start(int o, ul_rec_t u);
      ul_frame f;
      ul_ctx x;
      tb_cfg cfg;
      mfh_hdr_t h;
      int e;
      logic [47:0] da, sa;
      f = new();
      h = hdr_unpack(u.m_data);
      f.hdr = h;
      f.o_first = o;
      f.beat = 0;
      f.all_own = 1;
      f.own_or_zero = 1;
      f.planned = 0;
      f.bytes = 32 + 48 * int'(h.prb_count);
      f.beats = (f.bytes + 63) / 64;
      start_range(f, o);
      beats_started += f.beats;
      if (trace)
        $display(
            "UL TRACE cycle %0d frame symbol %0d stream %0d section %0d PRBs %0d+%0d",
            o,
            h.symbol,
            h.stream,
            h.section,
            h.start_prb,
            h.prb_count
        );
      cur = f;
      cfg = cfg_at(f.t_hi);
      // a start also comes after the symbol completed and at or after
      // S + UL_TX_OPEN, which narrows a range that reaches back over an idle port
      x = find_for_frame(int'(h.symbol));
      if (x != null && f.t_lo <= x.c_complete && x.c_complete < f.t_hi) f.t_lo = x.c_complete + 1;
      if (x != null && f.t_lo < x.c_tx_open && x.c_tx_open <= f.t_hi) f.t_lo = x.c_tx_open;
      while (f.t_lo < f.t_hi && !may_start(f.t_lo, o)) f.t_lo++;
      // the gap to the next start is settled when this frame ends
      pacer_check(f, cfg, f.beats - 1);

      // header fields from the active set
      da = {cfg.w[W_MAC_DA_HI][15:0], cfg.w[W_MAC_DA_LO]};
      sa = {cfg.w[W_MAC_SA_HI][15:0], cfg.w[W_MAC_SA_LO]};
      if (h.msg != MSG_UL_UPLANE || h.dst_mac != da || h.src_mac != sa ||
          h.ethertype != 16'(cfg.ethertype()) || u.m_data[8*19+:8] != 0 ||
          u.m_data[8*26+:48] != 0) begin
        error(o, $sformatf(
              "UL frame header: type %0x DA %012x SA %012x EtherType %04x, expected type 4 DA %012x SA %012x EtherType %04x, reserved bytes zero",
              h.msg,
              h.dst_mac,
              h.src_mac,
              h.ethertype,
              da,
              sa,
              cfg.ethertype()
              ));
      end
      if (h.stream > 15 || h.prb_count == 0) begin
        error(o, $sformatf("UL frame with stream %0d and %0d PRBs", h.stream, h.prb_count));
        return;
      end
      if (16'(seq_tx[h.stream]) != h.seq)
        error(o, $sformatf(
              "UL frame of stream %0d has sequence %0d, expected %0d",
              h.stream,
              h.seq,
              seq_tx[h.stream]
              ));
      seq_tx[h.stream] = (seq_tx[h.stream] + 1) & 16'hFFFF;

      x = find_for_frame(int'(h.symbol));
      if (x == null) begin
        error(o, $sformatf("UL frame for symbol %0d, which has no complete context", h.symbol));
        return;
      end
      f.ctx = x;
      e = 4 * int'(h.stream) + int'(h.section[1:0]);
      f.entry = e;
      if (x.first_offer == NEVER) x.first_offer = o;
      x.frames++;
      if (h.stream >= x.layers || x.sec[e] == SEC_NONE || x.section[e] != int'(h.section)) begin
        error(o, $sformatf(
              "UL frame stream %0d section %0d of symbol %0d matches no descriptor",
              h.stream,
              h.section,
              h.symbol
              ));
        return;
      end
      if (x.sec[e] != SEC_PENDING && !(is_unsettled(x, e) && f.t_lo <= last_start(x))) begin
        error(o, $sformatf(
              "UL frame stream %0d section %0d of symbol %0d after the section ended (%s, context freed in cycle %0d, frame started in cycles %0d to %0d)",
              h.stream,
              h.section,
              h.symbol,
              x.sec[e].name(),
              x.c_release,
              f.t_lo,
              f.t_hi
              ));

        return;
      end
      if (int'(h.start_prb) != x.next[e] || !(int'(h.prb_count) == next_count(
              x, e, cfg
          ) || int'(h.prb_count) == next_count(
              x, e, dl.format_prev
          ))) begin
        error(o, $sformatf(
              "UL frame stream %0d section %0d of symbol %0d carries PRBs %0d+%0d, expected %0d+%0d",
              h.stream,
              h.section,
              h.symbol,
              h.start_prb,
              h.prb_count,
              x.next[e],
              next_count(
                  x, e, cfg
              )
              ));
        return;
      end
      f.planned = 1;

      // start rules
      if (x.c_complete >= f.t_hi)
        error(o, $sformatf(
              "UL frame of symbol %0d offered %0d cycles after the symbol completed",
              h.symbol,
              o - x.c_complete
              ));
      if (dl.block_time(f.t_hi) < x.s_ns + longint'(cfg.w[W_UL_TX_OPEN]))
        error(o, $sformatf(
              "UL frame of symbol %0d started at block time %0d, before S + UL_TX_OPEN = %0d",
              h.symbol,
              dl.block_time(
                  f.t_hi
              ),
              x.s_ns + longint'(cfg.w[W_UL_TX_OPEN])
              ));
      if (!fits(
              x, e, dl.block_time(f.t_lo), cfg
          ) && !fits(
              x, e, dl.block_time(f.t_lo), dl.format_prev
          ))
        error(o, $sformatf(
              "UL frame of symbol %0d stream %0d cannot finish by its deadline %0d (started by block time %0d)",
              h.symbol,
              h.stream,
              deadline(
                  x, h.stream, cfg
              ),
              dl.block_time(
                  f.t_lo
              )
              ));
      if (x.c_free != NEVER && f.t_lo > last_start(x))
        error(o, $sformatf(
              "UL frame of symbol %0d started after its context was freed (%s) in cycle %0d",
              h.symbol,
              x.release_why,
              x.c_release
              ));

      // entries of the class before this one were dropped as late
      for (int j = 0; j < int'(h.section[1:0]); j++) begin
        int d = 4 * int'(h.stream) + j;
        if (x.sec[d] != SEC_PENDING) continue;
        if (fits(x, d, dl.block_time(f.t_hi), cfg) && !table_changing(f.t_lo - 16, f.t_hi))
          error(o, $sformatf(
                "UL section %0d of stream %0d, symbol %0d, skipped while its next packet could still finish by its deadline",
                x.section[d],
                h.stream,
                h.symbol
                ));
        x.sec[d] = SEC_LATE;
        if (trace)
          $display(
              "UL TRACE cycle %0d section %0d of symbol %0d skipped as late",
              o,
              x.section[d],
              x.label
          );
        stat_late++;
        hit("ul_late_at_deadline");
        count(C_UL_LATE, class_since(x, h.stream) - 16, o + UL_SLACK);
      end

      // earliest deadline first among the classes eligible long enough
      if (!table_changing(f.t_lo - UL_ORDER_SLACK, f.t_hi)) begin
        stat_edf_checks++;
        foreach (ctxs[n]) begin
          ul_ctx y = ctxs[n];
          if (y.state != CTX_PENDING && !(y.state == CTX_FREED && y.c_release > f.t_lo)) continue;
          if (y.c_complete == NEVER) continue;
          for (int s = 0; s < 16; s++) begin
            if (y == x && s == int'(h.stream)) continue;
            if (!class_fits(y, s, dl.block_time(f.t_hi), cfg)) continue;
            // a class that has not reached S + UL_TX_OPEN is not eligible yet
            if (class_since(y, s) == NEVER || class_since(y, s) + UL_ORDER_SLACK > f.t_lo) continue;
            if (!goes_before(y, s, x, h.stream, cfg)) continue;
            error(o, $sformatf(
                  "UL frame of symbol %0d stream %0d (deadline %0d) started in cycles %0d to %0d while symbol %0d stream %0d (deadline %0d) waits, eligible since cycle %0d",
                  h.symbol,
                  h.stream,
                  deadline(
                      x, h.stream, cfg
                  ),
                  f.t_lo,
                  f.t_hi,
                  y.label,
                  s,
                  deadline(
                      y, s, cfg
                  ),
                  class_since(
                      y, s
                  )
                  ));
          end
          if (y != x && y.has_pending() && y.s_ns < x.s_ns) hit("ul_newer_symbol_first");
        end
      end

      x.next[e] += int'(h.prb_count);
      if (x.next[e] == x.start[e] + x.count[e]) x.sec[e] = SEC_STARTED;
      if (int'(h.prb_count) < x.count[e]) hit("ul_packet_split");
      if (int'(h.start_prb) + int'(h.prb_count) == 275) hit("ul_packet_ending_in_prb_274");
      if (cfg.mtu() <= 1500) hit("ul_frame_at_small_mtu");
    endfunction

    function void frame_beat(int c, ul_rec_t u);
      ul_frame f;
      logic [BEAT_W-1:0] own, mask;
      logic [KEEP_W-1:0] keep;
      bit last;
      f = cur;
      own = own_beat(f, f.beat);
      keep = keep_of_beat(f, f.beat);
      last = (f.beat == f.beats - 1);
      stat_beats++;
      if (u.m_keep !== keep || u.m_last !== last) begin
        frame_errors++;
        if (frame_errors <= 10)
          error(c, $sformatf(
                "UL frame symbol %0d stream %0d beat %0d: tkeep %h tlast %0b, expected %h %0b",
                f.hdr.symbol,
                f.hdr.stream,
                f.beat,
                u.m_keep,
                u.m_last,
                keep,
                last
                ));
      end
      if (!last && u.m_user) error(c, "m_axis_tuser_o set before the last beat");
      if (u.m_data !== own) begin
        f.all_own = 0;
        // payload lanes may be zero in a killed frame, the header may not
        mask = '1;
        if (f.beat == 0) mask[255:0] = '0;
        if ((u.m_data & ~mask) !== (own & ~mask) || ((u.m_data & mask) !== '0 &&
                                                      (u.m_data & mask) !== (own & mask)))
          f.own_or_zero = 0;
      end
      f.beat++;
      take_cycle[taken_total%16] = c;
      taken_total++;
      if (!u.m_last) return;
      frame_end(c, u);
    endfunction

    function void frame_end(int c, ul_rec_t u);
      ul_frame f;
      f   = cur;
      cur = null;
      if (f.ctx != null) f.ctx.last_take = c;
      // a killed frame reads nothing more, so the next start may follow at once
      if (u.m_user) prev_gap = 1;
      if (u.m_user) begin
        stat_killed++;
        count(C_UL_KILLED, c, c + UL_SLACK);
        hit("ul_frame_killed");
        if (!f.own_or_zero)
          error(c, $sformatf(
                "killed UL frame symbol %0d stream %0d carries data that is neither its own nor zero",
                f.hdr.symbol,
                f.hdr.stream
                ));
        if (f.ctx != null && (f.ctx.c_release == NEVER || f.ctx.c_release > c))
          error(c, $sformatf(
                "UL frame symbol %0d stream %0d ended with tuser while its context is live",
                f.hdr.symbol,
                f.hdr.stream
                ));
      end else begin
        stat_frames++;
        stat_bytes += f.bytes;
        count(C_UL_PACKETS, c, c + UL_SLACK);
        count(C_UL_BYTES, c, c + UL_SLACK, f.bytes);
        if (!f.all_own) begin
          frame_errors++;
          if (frame_errors <= 10)
            error(c, $sformatf(
                  "UL frame symbol %0d stream %0d PRBs %0d+%0d: payload differs from the combiner data",
                  f.hdr.symbol,
                  f.hdr.stream,
                  f.hdr.start_prb,
                  f.hdr.prb_count
                  ));
        end
        if (f.ctx != null && f.ctx.c_release != NEVER && f.ctx.c_release <= f.t_lo &&
            f.ctx.release_why != "drained")
          error(c, $sformatf(
                "UL frame symbol %0d stream %0d ended as a good frame, its context was freed (%s) before it started",
                f.hdr.symbol,
                f.hdr.stream,
                f.ctx.release_why
                ));
      end
      if (f.ctx != null && f.ctx.state == CTX_PENDING && !f.ctx.has_pending())
        free_ctx(f.ctx, c, "drained");
    endfunction

    function void transmit(int c, ul_rec_t u);
      if (!u.m_valid) return;
      if (cur == null) frame_start(c, u);
      if (u.m_ready) frame_beat(c, u);
    endfunction

    // ONE CYCLE
    // Called after the downlink model has taken the same cycle
    function void process(int c, cyc_rec_t r, ul_rec_t u, bit was_running);
      bit step;
      if (u.m_valid && !u.m_ready) begin
        stall_total++;
        hit("ul_tready_stall");
      end
      stall_hist[c&((1<<HIST_BITS)-1)] = stall_total;
      if (!u.m_ready) low_total++;
      low_hist[c&((1<<HIST_BITS)-1)] = low_total;
      if (r.in_reset) begin
        do_reset(c);
        return;
      end
      bench_events(c);
      decide_descriptors(c);
      step = (c - int'(TIME_LATENCY) >= dl.reset_release) && dl.step_cycle(c);
      if (was_running && step) free_all(c, "step");
      else if (was_running && !dl.running) free_all(c, "disable");
      settle(c);
      window_opens(c);
      ul_descriptor(c, r);
      instants(c);
      combiner(c, u);
      transmit(c, u);
    endfunction

    // Checks at the end of a test
    function void finish(int c);
      flush();
      if (cur != null)
        error(c, $sformatf(
              "UL frame of symbol %0d stream %0d still open at the end of the test",
              cur.hdr.symbol,
              cur.hdr.stream
              ));
      foreach (ctxs[n])
      if (ctxs[n].state == CTX_PENDING && ctxs[n].has_pending())
        error(c, $sformatf(
              "UL symbol %0d still has %0d sections pending at the end of the test",
              ctxs[n].label,
              ctxs[n].pending_count()
              ));
    endfunction
  endclass

endpackage
