// Unit testbench of mfh_timebase against a schedule computed from the interface rules.
module tb_timebase;
  import mfh_pkg::*;
  import mfh_unit_result_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned EVENTS = 5;
  localparam int unsigned EV_OPEN = 0;
  localparam int unsigned EV_CLOSE = 1;
  localparam int unsigned EV_PREFETCH = 2;
  localparam int unsigned EV_PLAYOUT = 3;
  localparam int unsigned EV_START = 4;
  localparam string EV_NAME[EVENTS] = '{"open", "close", "prefetch", "playout", "start"};
  // Cycles from an event to its instant. The prefetch and play-out events
  // are given a cycle earlier than the others.
  localparam int unsigned EV_LEAD[EVENTS] = '{1, 1, 2, 2, 1};

  // DUT
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic [TIME_W-1:0]     time_ns = '0;
  logic                  time_step = 1'b0;
  logic                  enable = 1'b0;
  mfh_cfg_t              cfg_active;
  logic                  cfg_pending_valid = 1'b0;
  mfh_cfg_t              cfg_pending;
  logic                  cfg_apply;
  logic [SLOT_NUM_W-1:0] cfg_apply_slot;
  logic                  running;
  logic [TIME_W-1:0]     block_time;
  mfh_sym_ev_t           ev[EVENTS];
  logic                  tb_abandon;
  logic                  ev_abandon;
  logic                  stop;
  logic                  step;
  logic [2:0]            abandoned;
  logic [SYM_W-1:0]      next_open_symbol;
  logic                  next_open_valid;

  mfh_timebase dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .time_ns_i          (time_ns),
    .time_step_i        (time_step),
    .enable_i           (enable),
    .cfg_active_i       (cfg_active),
    .cfg_pending_valid_i(cfg_pending_valid),
    .cfg_pending_i      (cfg_pending),
    .cfg_apply_o        (cfg_apply),
    .cfg_apply_slot_o   (cfg_apply_slot),
    .running_o          (running),
    .block_time_o       (block_time),
    .ev_dl_open_o       (ev[EV_OPEN]),
    .ev_dl_close_o      (ev[EV_CLOSE]),
    .ev_prefetch_next_o (ev[EV_PREFETCH]),
    .ev_playout_next_o  (ev[EV_PLAYOUT]),
    .ev_sym_start_o     (ev[EV_START]),
    .ev_abandon_o       (tb_abandon),
    .step_o             (step),
    .abandoned_o        (abandoned),
    .next_open_symbol_o (next_open_symbol),
    .next_open_valid_o  (next_open_valid)
  );

  always #5 clk = ~clk;

  // A cleared ENABLE abandons in the cycle the timebase sees it, and the
  // events of that cycle are withdrawn. mfh_top does this outside the unit,
  // and the checks below see the events as the top passes them on.
  assign stop       = running && !enable;
  assign ev_abandon = tb_abandon || stop;

  // CYCLE AND TIME SOURCE
  // Inputs are driven just after the edge that starts cycle c and outputs
  // are sampled at the falling edge of cycle c. The time value of cycle c is
  // the block time of cycle c + 6.
  int unsigned       cycle = 0;
  longint unsigned   segment_base = 0;
  int unsigned       segment_cycle = 0;
  longint unsigned   block_at[int unsigned];
  bit                step_request = 1'b0;

  function automatic longint unsigned time_of_cycle(int unsigned input_cycle);
    return segment_base + ((longint'(input_cycle - segment_cycle) * 25) >> 3);
  endfunction

  // Called after the drive of cycle c, so the new timeline starts in cycle
  // c + 1 and c + 7 is the step cycle
  task automatic jump_time(input longint unsigned new_time, output int unsigned step_cycle);
    segment_base  = new_time;
    segment_cycle = cycle + 1;
    step_request  = 1'b1;
    step_cycle    = cycle + 1 + TIME_LATENCY;
  endtask

  // SCHEDULE MODEL
  function automatic longint unsigned delta_of(mfh_cfg_t c, int unsigned k);
    case (k)
      EV_OPEN:     return longint'(c.playout_advance_ns) + longint'(c.rx_early_ns);
      EV_CLOSE:    return longint'(c.playout_advance_ns) + longint'(c.rx_late_ns);
      EV_PREFETCH: return longint'(c.playout_advance_ns) + longint'(c.prefetch_lead_ns);
      EV_PLAYOUT:  return longint'(c.playout_advance_ns);
      default:     return 0;
    endcase
  endfunction

  function automatic longint unsigned instant_of(mfh_cfg_t c, int unsigned k,
                                                 longint unsigned q, int unsigned i);
    return q * longint'(c.slot_period_ns) + longint'(c.sym_offset_ns[i]) - delta_of(c, k);
  endfunction

  function automatic logic [SYM_W-1:0] number_of(longint unsigned q, int unsigned i);
    return SYM_W'(q * 14 + i);
  endfunction

  // Symbol of c whose instant k lies in (low, high], if any
  function automatic bit find_instant(mfh_cfg_t c, int unsigned k, longint unsigned low,
                                      longint unsigned high, output longint unsigned q_out,
                                      output int unsigned i_out);
    for (int unsigned i = 0; i < SYMBOLS_PER_SLOT; i++) begin
      longint unsigned q;
      longint unsigned x;
      q = (high + delta_of(c, k) - longint'(c.sym_offset_ns[i])) / longint'(c.slot_period_ns);
      x = instant_of(c, k, q, i);
      if (x > low && x <= high) begin
        q_out = q;
        i_out = i;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // First symbol whose window opens at or after limit
  function automatic void first_open_after(mfh_cfg_t c, longint unsigned limit,
                                           output longint unsigned q_out,
                                           output int unsigned i_out);
    longint unsigned q0;
    q0 = (limit + delta_of(c, EV_OPEN)) / longint'(c.slot_period_ns);
    for (longint unsigned q = q0 - 1; q <= q0 + 1; q++) begin
      for (int unsigned i = 0; i < SYMBOLS_PER_SLOT; i++) begin
        if (instant_of(c, EV_OPEN, q, i) >= limit) begin
          q_out = q;
          i_out = i;
          return;
        end
      end
    end
    q_out = 0;
    i_out = 0;
  endfunction

  // Number of symbols whose window opens in [low, high)
  function automatic int unsigned opens_between(mfh_cfg_t c, longint unsigned low,
                                                longint unsigned high);
    longint unsigned q_low;
    longint unsigned q_high;
    int unsigned     n;
    n      = 0;
    q_low  = (low + delta_of(c, EV_OPEN)) / longint'(c.slot_period_ns);
    q_high = (high + delta_of(c, EV_OPEN)) / longint'(c.slot_period_ns);
    for (longint unsigned q = q_low - 1; q <= q_high + 1; q++) begin
      for (int unsigned i = 0; i < SYMBOLS_PER_SLOT; i++) begin
        longint unsigned x;
        x = instant_of(c, EV_OPEN, q, i);
        if (x >= low && x < high) n++;
      end
    end
    return n;
  endfunction

  // Latest symbol whose instant k is at or before t
  function automatic logic [SYM_W-1:0] last_at_or_before(mfh_cfg_t c, int unsigned k,
                                                         longint unsigned t);
    longint unsigned best_x;
    logic [SYM_W-1:0] best;
    best_x = 0;
    best   = '0;
    for (int unsigned i = 0; i < SYMBOLS_PER_SLOT; i++) begin
      longint unsigned q;
      longint unsigned x;
      q = (t + delta_of(c, k) - longint'(c.sym_offset_ns[i])) / longint'(c.slot_period_ns);
      x = instant_of(c, k, q, i);
      if (x >= best_x) begin
        best_x = x;
        best   = number_of(q, i);
      end
    end
    return best;
  endfunction

  // CONFIGURATIONS
  // A short slot keeps the runs small. Offsets 3,000 ns apart.
  function automatic mfh_cfg_t make_cfg(int unsigned period, int unsigned spacing,
                                        int unsigned layers, int unsigned advance);
    mfh_cfg_t c;
    c                    = '0;
    c.layers             = LAYER_CNT_W'(layers);
    c.prbs               = PRB_W'(100);
    c.slot_period_ns     = period;
    for (int i = 0; i < SYMBOLS_PER_SLOT; i++) c.sym_offset_ns[i] = i * spacing;
    c.playout_advance_ns = advance;
    c.rx_early_ns        = 5000;
    c.rx_late_ns         = 1000;
    c.prefetch_lead_ns   = 50;
    c.mtu                = MTU_W'(9000);
    return c;
  endfunction

  // CHECKER STATE
  int unsigned       errors = 0;
  int unsigned       test_errors = 0;
  mfh_cfg_t          cfg_set[2];  // sets an event may come from, told apart by layers
  bit                seen[EVENTS];
  bit                new_segment[EVENTS];
  logic [SYM_W-1:0]  first_symbol[EVENTS];
  logic [SYM_W-1:0]  last_symbol[EVENTS];
  int unsigned       event_count[EVENTS];
  longint unsigned   last_q[EVENTS];
  int unsigned       last_index[EVENTS];
  logic [LAYER_CNT_W-1:0] last_layers[EVENTS];
  logic [SYM_W-1:0]  prev_last_symbol[EVENTS];  // end of the segment before the current one
  longint unsigned   prev_last_q[EVENTS];
  int unsigned       prev_last_index[EVENTS];
  int unsigned       abandon_count = 0;
  int unsigned       abandon_cycle = 0;
  int unsigned       skipped = 0;
  int unsigned       skip_first_cycle = 0;  // cycles of abandoned_o, first and last
  int unsigned       skip_last_cycle = 0;
  int unsigned       step_count = 0;
  int unsigned       step_seen_cycle = 0;
  int unsigned       apply_count = 0;
  logic [SLOT_NUM_W-1:0] apply_slot = '0;
  int unsigned       apply_cycle = 0;
  logic [SYM_W-1:0]  expected_next_open;
  bit                next_open_known = 1'b0;
  bit                quiet = 1'b0;  // no event may fire
  bit                apply_copies = 1'b1;  // act as the register file on an apply
  // Across a change of set the next open is the first symbol of the new set
  logic [LAYER_CNT_W-1:0] change_layers = '0;
  bit                change_open_seen = 1'b0;
  // The next window to open changes in the cycle of W(n), one after the event
  logic [SYM_W-1:0]  pending_next_open;
  bit                pending_next_known = 1'b0;
  // Edges of the next-open valid and of running, for the alignment hold
  int unsigned       next_open_rise = 0;
  int unsigned       next_open_fall = 0;
  int unsigned       running_rise = 0;
  int unsigned       running_fall = 0;
  bit                next_open_prev = 1'b0;
  bit                running_prev = 1'b0;

  task automatic fail_check(input string what);
    if (test_errors < 10) $display("  error at cycle %0d: %s", cycle, what);
    test_errors++;
    errors++;
  endtask

  task automatic clear_tracking();
    for (int k = 0; k < EVENTS; k++) begin
      seen[k]        = 1'b0;
      new_segment[k] = 1'b0;
      event_count[k] = 0;
    end
    abandon_count   = 0;
    skipped         = 0;
    skip_first_cycle = 0;
    skip_last_cycle  = 0;
    step_count      = 0;
    apply_count     = 0;
    next_open_known = 1'b0;
    quiet           = 1'b0;
    change_layers    = '0;
    change_open_seen = 1'b0;
  endtask

  // Every event must come exactly its lead before an instant of the symbol it names
  always @(negedge clk) begin
    if (rst_n && next_open_valid && pending_next_known &&
        next_open_symbol != pending_next_open) begin
      fail_check($sformatf("next open symbol %0d, expected %0d", next_open_symbol,
                           pending_next_open));
    end
    if (rst_n) begin
      for (int unsigned k = 0; k < EVENTS; k++) begin
        if (ev[k].valid && !stop) begin
          longint unsigned q;
          int unsigned     i;
          int              set;
          set = (ev[k].cfg.layers == cfg_set[1].layers) ? 1 : 0;
          if (quiet) fail_check($sformatf("%s event while none may fire", EV_NAME[k]));
          if (!block_at.exists(cycle + EV_LEAD[k])) begin
            fail_check("block time unknown");
          end else if (!find_instant(cfg_set[set], k, block_at[cycle+EV_LEAD[k]-1],
                                     block_at[cycle+EV_LEAD[k]], q, i)) begin
            fail_check($sformatf("%s event for symbol %0d not %0d cycles before an instant",
                                 EV_NAME[k], ev[k].symbol, EV_LEAD[k]));
          end else if (number_of(q, i) != ev[k].symbol) begin
            fail_check($sformatf("%s event names symbol %0d, instant belongs to %0d",
                                 EV_NAME[k], ev[k].symbol, number_of(q, i)));
          end else if (ev[k].cfg.prbs != cfg_set[set].prbs) begin
            fail_check($sformatf("%s event carries the wrong snapshot", EV_NAME[k]));
          end
          if (seen[k] && !new_segment[k] && ev[k].cfg.layers == last_layers[k] &&
              ev[k].symbol != SYM_W'(last_symbol[k] + 1)) begin
            fail_check($sformatf("%s event for symbol %0d follows %0d", EV_NAME[k],
                                 ev[k].symbol, last_symbol[k]));
          end
          if (!seen[k] || new_segment[k] || ev[k].cfg.layers != last_layers[k]) begin
            prev_last_symbol[k] = last_symbol[k];
            prev_last_q[k]      = last_q[k];
            prev_last_index[k]  = last_index[k];
            first_symbol[k]     = ev[k].symbol;
            new_segment[k]      = 1'b0;
          end
          seen[k]        = 1'b1;
          last_symbol[k] = ev[k].symbol;
          last_layers[k] = ev[k].cfg.layers;
          last_q[k]      = q;
          last_index[k]  = i;
          event_count[k]++;
          if (k == EV_OPEN && change_layers != 0 && ev[k].cfg.layers == change_layers &&
              !change_open_seen) begin
            // First window of the new set: the next open shown until now must be it
            change_open_seen = 1'b1;
            if (next_open_valid && next_open_symbol != ev[k].symbol) begin
              fail_check($sformatf("next open %0d before the first window of the new set %0d",
                                   next_open_symbol, ev[k].symbol));
            end
          end
          if (k == EV_OPEN && (change_layers == 0 || change_open_seen)) begin
            expected_next_open = SYM_W'(ev[k].symbol + 1);
            next_open_known    = 1'b1;
          end
        end
      end
      if (ev_abandon) begin
        abandon_count++;
        abandon_cycle = cycle;
      end
      if (abandoned != 0) begin
        if (skipped == 0) skip_first_cycle = cycle;
        skip_last_cycle = cycle;
      end
      skipped += abandoned;
      if (step) begin
        step_count++;
        step_seen_cycle = cycle;
      end
      if (cfg_apply) begin
        apply_count++;
        apply_slot  = cfg_apply_slot;
        apply_cycle = cycle;
      end
    end
    pending_next_open  = expected_next_open;
    pending_next_known = next_open_known;
    if (rst_n) begin
      if (next_open_valid && !next_open_prev) next_open_rise = cycle;
      if (!next_open_valid && next_open_prev) next_open_fall = cycle;
      if (running && !running_prev) running_rise = cycle;
      if (!running && running_prev) running_fall = cycle;
    end
    next_open_prev = rst_n && next_open_valid;
    running_prev   = rst_n && running;
  end

  // DRIVE
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    #1;
    time_ns                      = time_of_cycle(cycle);
    block_at[cycle+TIME_LATENCY] = time_ns;
    time_step         = step_request;
    step_request      = 1'b0;
    if (rst_n && cfg_apply && cfg_pending_valid && apply_copies) begin
      cfg_active        = cfg_pending;
      cfg_pending_valid = 1'b0;
    end
  end

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("FAIL timebase_watchdog cycle limit reached");
    print_totals(1);
    $fatal(1, "watchdog");
  end

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  task automatic start_test(input longint unsigned start_time, input mfh_cfg_t c);
    rst_n             = 1'b0;
    enable            = 1'b0;
    cfg_pending_valid = 1'b0;
    cfg_active        = c;
    cfg_set[0]        = c;
    cfg_set[1]        = c;
    segment_base      = start_time;
    segment_cycle     = cycle + 1;
    test_errors       = 0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(10);
    clear_tracking();
  endtask

  task automatic end_test(input string name);
    test_result(name, count_failure(test_errors));
  endtask

  // Enable in cycle c: the timebase sees it in c, so T_a is the block time of c
  int unsigned enable_cycle = 0;

  task automatic enable_now(output longint unsigned align_time);
    enable       = 1'b1;
    align_time   = block_at[cycle];
    enable_cycle = cycle;
  endtask

  // Check what each event kind saw since tracking was cleared
  task automatic check_segment(input mfh_cfg_t c, input logic [SYM_W-1:0] first,
                               input longint unsigned last_time, input string label);
    for (int unsigned k = 0; k < EVENTS; k++) begin
      logic [SYM_W-1:0] last;
      last = last_at_or_before(c, k, last_time);
      if (!seen[k]) begin
        fail_check($sformatf("%s: no %s event", label, EV_NAME[k]));
      end else begin
        if (first_symbol[k] != first) begin
          fail_check($sformatf("%s: first %s symbol %0d, expected %0d", label, EV_NAME[k],
                               first_symbol[k], first));
        end
        if (last_symbol[k] != last) begin
          fail_check($sformatf("%s: last %s symbol %0d, expected %0d", label, EV_NAME[k],
                               last_symbol[k], last));
        end
      end
    end
  endtask

  `include "tests_timebase.svh"

  initial begin
    run_tests();
    print_totals();
    if (failed != 0) $fatal(1, "timebase tests failed");
    $finish;
  end

endmodule
