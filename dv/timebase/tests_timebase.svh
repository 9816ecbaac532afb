// Test cases of the timebase testbench, included inside tb_timebase.

localparam longint unsigned HIGH_TIME = 64'h4000_0000_0000_0000;  // 2^62 ns

mfh_cfg_t cfg_a;
mfh_cfg_t cfg_b;

// Run end_time the schedule has covered a stretch of block time
task automatic run_for_ns(input longint unsigned span);
  longint unsigned end_time;
  end_time = block_at[cycle] + span;
  while (block_at[cycle] < end_time) wait_cycles(1);
endtask

// Alignment on enable at a time above 2^62 ns
task automatic test_align_high_time();
  longint unsigned align_time;
  longint unsigned q0;
  int unsigned     i0;
  cfg_a = make_cfg(42000, 3000, 4, 1500);
  start_test(HIGH_TIME + 64'd987_654_321, cfg_a);
  enable_now(align_time);
  first_open_after(cfg_a, align_time + STEP_HOLDOFF_NS, q0, i0);
  run_for_ns(3 * 42000);
  check_segment(cfg_a, number_of(q0, i0), block_at[cycle], "enable");
  if (apply_cycle > enable_cycle + 100) begin
    fail_check($sformatf("alignment took %0d cycles", apply_cycle - enable_cycle));
  end
  if (skipped != 0) fail_check($sformatf("%0d symbols counted at enable", skipped));
  if (!running) fail_check("not running");
  if (apply_count != 1 || apply_slot != SLOT_NUM_W'(q0)) begin
    fail_check($sformatf("applied slot %0d (%0d reports), expected %0d", apply_slot,
                         apply_count, SLOT_NUM_W'(q0)));
  end
  if (abandon_count != 0) fail_check("abandon without a step");
  // Running from the cycle after ENABLE is seen, no next window for 256 cycles
  if (running_rise != enable_cycle + 1) begin
    fail_check($sformatf("running from cycle %0d, ENABLE seen in %0d", running_rise, enable_cycle));
  end
  if (next_open_rise != enable_cycle + 257) begin
    fail_check($sformatf("next open valid from cycle %0d, expected %0d", next_open_rise,
                         enable_cycle + 257));
  end
  end_test("timebase_align_high_time");
endtask

// A run across the symbol-number wrap, also above 2^62 ns
task automatic test_symbol_wrap();
  longint unsigned align_time;
  longint unsigned q;
  longint unsigned q0;
  int unsigned     i0;
  int unsigned     wraps;
  cfg_a = make_cfg(42000, 3000, 4, 1500);
  q = HIGH_TIME / 42000;
  while ((q * 14) % 65536 < 65522) q++;
  start_test((q - 1) * 42000 + 5000, cfg_a);
  enable_now(align_time);
  first_open_after(cfg_a, align_time + STEP_HOLDOFF_NS, q0, i0);
  wraps = 0;
  run_for_ns(3 * 42000);
  check_segment(cfg_a, number_of(q0, i0), block_at[cycle], "wrap");
  if (!(first_symbol[EV_START] > last_symbol[EV_START])) begin
    fail_check($sformatf("run did not cross the wrap, %0d to %0d", first_symbol[EV_START],
                         last_symbol[EV_START]));
  end
  end_test("timebase_symbol_wrap");
endtask

// A time step: abandon in the cycle before the step cycle, holdoff counted
task automatic check_step(input longint signed jump, input string name);
  longint unsigned align_time;
  longint unsigned q0;
  int unsigned     i0;
  int unsigned     step_cycle;
  longint unsigned step_time;
  int unsigned     expected_skips;
  cfg_a = make_cfg(42000, 3000, 4, 1500);
  start_test(HIGH_TIME + 64'd123_456_789_012, cfg_a);
  enable_now(align_time);
  first_open_after(cfg_a, align_time + STEP_HOLDOFF_NS, q0, i0);
  run_for_ns(2 * 42000 + 7777);

  step_time = longint'(block_at[cycle]) + jump;
  jump_time(step_time, step_cycle);
  wait_cycles(step_cycle - cycle + 2);
  check_segment(cfg_a, number_of(q0, i0), block_at[step_cycle-1], {name, " before"});
  if (abandon_count != 1 || abandon_cycle != step_cycle - 1) begin
    fail_check($sformatf("%0d abandons, last in cycle %0d, step cycle %0d", abandon_count,
                         abandon_cycle, step_cycle));
  end
  if (step_count != 1 || step_seen_cycle != step_cycle) begin
    fail_check($sformatf("step_o %0d times, in cycle %0d, step cycle %0d", step_count,
                         step_seen_cycle, step_cycle));
  end
  if (block_at[step_cycle] != step_time) fail_check("bench step time");

  for (int k = 0; k < EVENTS; k++) new_segment[k] = 1'b1;
  next_open_known = 1'b0;
  expected_skips  = opens_between(cfg_a, step_time, step_time + STEP_HOLDOFF_NS);
  first_open_after(cfg_a, step_time + STEP_HOLDOFF_NS, q0, i0);
  run_for_ns(2 * 42000);
  check_segment(cfg_a, number_of(q0, i0), block_at[cycle], {name, " after"});
  if (skipped != expected_skips) begin
    fail_check($sformatf("%0d symbols counted in the holdoff, expected %0d", skipped,
                         expected_skips));
  end
  if (expected_skips == 0) fail_check("bench: holdoff holds no symbol");
  if (abandon_count != 1) fail_check("abandon after the step");
  // No next window from the step cycle for exactly 256 cycles
  if (next_open_fall != step_cycle || next_open_rise != step_cycle + 256) begin
    fail_check($sformatf("next open invalid from %0d, valid again from %0d, step cycle %0d",
                         next_open_fall, next_open_rise, step_cycle));
  end
  end_test(name);
endtask

// A step while stopped is counted and otherwise ignored
task automatic test_step_stopped();
  int unsigned step_cycle;
  cfg_a = make_cfg(42000, 3000, 4, 1500);
  start_test(HIGH_TIME, cfg_a);
  wait_cycles(20);
  jump_time(HIGH_TIME + 64'd5_000_000, step_cycle);
  wait_cycles(200);
  if (step_count != 1 || step_seen_cycle != step_cycle) fail_check("step_o");
  if (abandon_count != 0) fail_check("abandon while stopped");
  if (running) fail_check("running without enable");
  for (int k = 0; k < EVENTS; k++) if (seen[k]) fail_check("event while stopped");
  if (next_open_valid) fail_check("next open valid while stopped");
  end_test("timebase_step_stopped");
endtask

// Clearing ENABLE abandons once and stops every event
task automatic test_enable_clear();
  longint unsigned align_time;
  int unsigned     clear_cycle;
  cfg_a = make_cfg(42000, 3000, 4, 1500);
  start_test(HIGH_TIME + 64'd42_000_000, cfg_a);
  enable_now(align_time);
  run_for_ns(42000 + 12345);
  enable      = 1'b0;
  clear_cycle = cycle;
  quiet       = 1'b1;
  wait_cycles(3 * 14 * 1000);
  if (abandon_count != 1 || abandon_cycle != clear_cycle) begin
    fail_check($sformatf("%0d abandons, last in cycle %0d, ENABLE cleared in %0d",
                         abandon_count, abandon_cycle, clear_cycle));
  end
  if (running) fail_check("still running");
  if (next_open_valid) fail_check("next open valid after stop");
  if (skipped != 0) fail_check("symbols counted on stop");
  // The abandon cycle follows the cycle in which the cleared ENABLE is seen
  if (running_fall != clear_cycle + 1 || next_open_fall != clear_cycle + 1) begin
    fail_check($sformatf("running low from %0d, next open from %0d, ENABLE seen low in %0d",
                         running_fall, next_open_fall, clear_cycle));
  end

  // Enabled again, the hold starts over
  quiet           = 1'b0;
  next_open_known = 1'b0;
  enable_now(align_time);
  wait_cycles(300);
  if (running_rise != enable_cycle + 1 || next_open_rise != enable_cycle + 257) begin
    fail_check($sformatf("enabled again in %0d: running from %0d, next open from %0d",
                         enable_cycle, running_rise, next_open_rise));
  end
  end_test("timebase_enable_clear");
endtask

// Order rule: a symbol of the new set any of whose five instants lies at or
// before the same instant of the symbol scheduled just before it is skipped
function automatic int unsigned order_skips(mfh_cfg_t old_cfg, longint unsigned old_q,
                                            int unsigned old_i, mfh_cfg_t new_cfg,
                                            longint unsigned new_q,
                                            output int unsigned first_i);
  int unsigned n;
  n       = 0;
  first_i = 0;
  for (int unsigned i = 0; i < SYMBOLS_PER_SLOT; i++) begin
    bit behind;
    behind = 1'b0;
    for (int unsigned k = 0; k < EVENTS; k++) begin
      if (instant_of(new_cfg, k, new_q, i) <= instant_of(old_cfg, k, old_q, old_i)) begin
        behind = 1'b1;
      end
    end
    if (behind) begin
      n++;
    end else begin
      first_i = i;
      return n;
    end
  end
  return n;
endfunction

// Commit of a new set at a slot boundary, the slot number checked against q'
task automatic check_change(input mfh_cfg_t new_cfg, input int unsigned min_skips,
                            input string name);
  longint unsigned align_time;
  longint unsigned boundary_slot;
  longint unsigned boundary_time;
  longint unsigned new_q;
  int unsigned     first_i;
  int unsigned     expected_skips;
  int unsigned     applies_before;
  cfg_a = make_cfg(42000, 3000, 4, 1500);
  start_test(HIGH_TIME + 64'd777_000_123, cfg_a);
  cfg_set[1] = new_cfg;
  enable_now(align_time);
  run_for_ns(42000 + 20000);
  applies_before    = apply_count;
  cfg_pending       = new_cfg;
  cfg_pending_valid = 1'b1;
  change_layers     = new_cfg.layers;
  next_open_known   = 1'b0;
  run_for_ns(4 * 42000);

  // The old set ends with a whole slot, the new one starts at q'
  boundary_slot = prev_last_q[EV_START] + 1;
  boundary_time = boundary_slot * longint'(cfg_a.slot_period_ns);
  new_q = (boundary_time + longint'(new_cfg.slot_period_ns) - 1) /
          longint'(new_cfg.slot_period_ns);
  expected_skips = order_skips(cfg_a, boundary_slot - 1, 13, new_cfg, new_q, first_i);
  if (prev_last_index[EV_START] != 13) begin
    fail_check($sformatf("old set ended at index %0d", prev_last_index[EV_START]));
  end
  if (cfg_pending_valid) fail_check("set never applied");
  if (apply_count != applies_before + 1 || apply_slot != SLOT_NUM_W'(new_q)) begin
    fail_check($sformatf("applied slot %0d, expected %0d", apply_slot, SLOT_NUM_W'(new_q)));
  end
  for (int unsigned k = 0; k < EVENTS; k++) begin
    if (prev_last_symbol[k] != number_of(boundary_slot - 1, 13)) begin
      fail_check($sformatf("last old %s symbol %0d", EV_NAME[k], prev_last_symbol[k]));
    end
  end
  check_segment(new_cfg, number_of(new_q, first_i), block_at[cycle], name);
  if (!change_open_seen) fail_check("no window of the new set");
  if (skipped != expected_skips || expected_skips < min_skips) begin
    fail_check($sformatf("%0d symbols skipped, expected %0d", skipped, expected_skips));
  end
  end_test(name);
endtask

// 30 kHz normal cyclic prefix at its register reset values
task automatic test_normal_cp();
  longint unsigned align_time;
  longint unsigned q0;
  int unsigned     i0;
  int unsigned     offsets[14] = '{0, 36198, 71875, 107552, 143229, 178906, 214583, 250260,
                                   285937, 321614, 357291, 392968, 428645, 464322};
  cfg_a = make_cfg(500000, 1, 16, 15000);
  for (int i = 0; i < SYMBOLS_PER_SLOT; i++) cfg_a.sym_offset_ns[i] = offsets[i];
  cfg_a.rx_early_ns = 60000;
  cfg_a.rx_late_ns  = 2000;
  start_test(HIGH_TIME + 64'd3_999_000_000, cfg_a);
  enable_now(align_time);
  first_open_after(cfg_a, align_time + STEP_HOLDOFF_NS, q0, i0);
  run_for_ns(600000);
  check_segment(cfg_a, number_of(q0, i0), block_at[cycle], "normal cp");
  if (apply_count != 1 || apply_slot != SLOT_NUM_W'(q0) || apply_cycle > enable_cycle + 100) begin
    fail_check($sformatf("first slot %0d reported %0d cycles after enable", apply_slot,
                         apply_cycle - enable_cycle));
  end
  end_test("timebase_normal_cp");
endtask

// Reset in the middle of a run, then a new enable
task automatic test_reset_mid_run();
  longint unsigned align_time;
  longint unsigned q0;
  int unsigned     i0;
  cfg_a = make_cfg(42000, 3000, 4, 1500);
  start_test(HIGH_TIME + 64'd55_555_555, cfg_a);
  enable_now(align_time);
  run_for_ns(42000 + 1000);
  rst_n = 1'b0;
  #1;
  if (running || ev_abandon || next_open_valid || cfg_apply) fail_check("outputs in reset");
  for (int k = 0; k < EVENTS; k++) if (ev[k].valid) fail_check("event in reset");
  wait_cycles(5);
  enable = 1'b0;
  rst_n  = 1'b1;
  clear_tracking();
  quiet = 1'b1;
  wait_cycles(100);
  if (running || next_open_valid) fail_check("schedule survived the reset");
  quiet = 1'b0;
  enable_now(align_time);
  first_open_after(cfg_a, align_time + STEP_HOLDOFF_NS, q0, i0);
  run_for_ns(42000);
  check_segment(cfg_a, number_of(q0, i0), block_at[cycle], "after reset");
  end_test("timebase_reset_mid_run");
endtask

// A step to exactly W(n): W(n) = T_a is counted, W(n + 4) = T_a + 11,000 is
// the first one scheduled
task automatic test_holdoff_edges();
  longint unsigned align_time;
  longint unsigned q0;
  int unsigned     i0;
  int unsigned     step_cycle;
  longint unsigned step_time;
  cfg_a = make_cfg(39000, 2750, 4, 1500);
  start_test(HIGH_TIME + 64'd900_000_000, cfg_a);
  enable_now(align_time);
  run_for_ns(42000);
  q0        = (block_at[cycle] + 64'd5_000_000) / 39000;
  step_time = instant_of(cfg_a, EV_OPEN, q0, 3);
  jump_time(step_time, step_cycle);
  wait_cycles(step_cycle - cycle + 2);
  for (int k = 0; k < EVENTS; k++) new_segment[k] = 1'b1;
  next_open_known = 1'b0;
  skipped         = 0;
  if (opens_between(cfg_a, step_time, step_time + STEP_HOLDOFF_NS) != 4) begin
    fail_check("bench: holdoff should hold four symbols");
  end
  first_open_after(cfg_a, step_time + STEP_HOLDOFF_NS, q0, i0);
  if (instant_of(cfg_a, EV_OPEN, q0, i0) != step_time + STEP_HOLDOFF_NS) begin
    fail_check("bench: first window not on the holdoff edge");
  end
  run_for_ns(42000);
  check_segment(cfg_a, number_of(q0, i0), block_at[cycle], "holdoff edges");
  if (skipped != 4) fail_check($sformatf("%0d symbols counted in the holdoff, expected 4", skipped));
  end_test("timebase_holdoff_edges");
endtask

// A set waiting at a step applies at the first slot that starts at or after
// the new alignment time T_a. With boundary_after clear, T_a + PLAYOUT_ADVANCE
// + RX_EARLY falls 16,500 ns into slot q, which began before T_a, so slot q
// finishes under the old set and the new period takes over from the end of
// it. With boundary_after set, slot q starts 6,499 ns after T_a and is the
// first slot of the new set.
task automatic check_step_with_pending(input bit boundary_after, input string name);
  longint unsigned align_time;
  int unsigned     step_cycle;
  longint unsigned step_time;
  mfh_cfg_t        new_cfg;
  longint unsigned lead;
  longint unsigned q;
  longint unsigned boundary;
  longint unsigned q_new;
  int unsigned     first_i;
  int unsigned     expected_skips;
  cfg_a   = make_cfg(42000, 3000, 4, 1500);
  new_cfg = make_cfg(45000, 3000, 8, 1500);
  start_test(HIGH_TIME + 64'd31_000_000, cfg_a);
  cfg_set[1] = new_cfg;
  enable_now(align_time);
  run_for_ns(42000);
  lead = delta_of(cfg_a, EV_OPEN);
  q    = (block_at[cycle] + 64'd2_000_000) / longint'(cfg_a.slot_period_ns);
  if (boundary_after) step_time = q * longint'(cfg_a.slot_period_ns) - lead + 1;
  else step_time = q * longint'(cfg_a.slot_period_ns) + 10000;
  jump_time(step_time, step_cycle);
  cfg_pending       = new_cfg;
  cfg_pending_valid = 1'b1;
  change_layers     = new_cfg.layers;
  wait_cycles(step_cycle - cycle + 2);
  if (!cfg_pending_valid) fail_check("set applied before the step");
  for (int k = 0; k < EVENTS; k++) new_segment[k] = 1'b1;
  next_open_known = 1'b0;
  apply_count     = 0;
  run_for_ns(4 * 45000);
  if (cfg_pending_valid || apply_count != 1) fail_check("set not applied after the step");
  for (int k = 0; k < EVENTS; k++) begin
    if (!seen[k] || last_layers[k] != new_cfg.layers) begin
      fail_check($sformatf("%s events do not end in the new set", EV_NAME[k]));
    end
  end
  // The new period starts at the first slot boundary at or after T_b
  boundary = boundary_after ? q * longint'(cfg_a.slot_period_ns)
                            : (q + 1) * longint'(cfg_a.slot_period_ns);
  q_new = (boundary + longint'(new_cfg.slot_period_ns) - 1) / longint'(new_cfg.slot_period_ns);
  if (apply_slot != SLOT_NUM_W'(q_new)) begin
    fail_check($sformatf("set applied to slot %0d, expected %0d", apply_slot,
                         SLOT_NUM_W'(q_new)));
  end
  // Slot q runs to its end under the old set when it began before T_a
  if (!boundary_after && prev_last_symbol[EV_OPEN] != number_of(q, SYMBOLS_PER_SLOT - 1)) begin
    fail_check($sformatf("last window of the old set %0d, expected %0d",
                         prev_last_symbol[EV_OPEN], number_of(q, SYMBOLS_PER_SLOT - 1)));
  end
  // Skipped symbols take the set of their own slot: the old one in slot q
  // when it began before T_a, the new one from the first slot at or after T_a.
  // With boundary_after set, the old set would skip three in slot q.
  expected_skips = 0;
  for (int unsigned i = 0; i < SYMBOLS_PER_SLOT; i++) begin
    longint unsigned old_open;
    longint unsigned new_open;
    old_open = instant_of(cfg_a, EV_OPEN, q, i);
    new_open = instant_of(new_cfg, EV_OPEN, q_new, i);
    if (!boundary_after && old_open >= step_time && old_open < step_time + STEP_HOLDOFF_NS) begin
      expected_skips++;
    end
    if (new_open >= step_time && new_open < step_time + STEP_HOLDOFF_NS) expected_skips++;
  end
  if (boundary_after != (opens_between(cfg_a, step_time, step_time + STEP_HOLDOFF_NS) !=
                         expected_skips)) begin
    fail_check("bench: the two sets do not tell the skipped symbols apart");
  end
  if (skipped != expected_skips) begin
    fail_check($sformatf("%0d symbols skipped, expected %0d", skipped, expected_skips));
  end
  // First window of the new set, past the holdoff after a step into its own slot
  first_i = SYMBOLS_PER_SLOT;
  for (int unsigned i = 0; i < SYMBOLS_PER_SLOT && first_i == SYMBOLS_PER_SLOT; i++) begin
    if (instant_of(new_cfg, EV_OPEN, q_new, i) >= step_time + STEP_HOLDOFF_NS) first_i = i;
  end
  if (first_i == SYMBOLS_PER_SLOT) begin
    q_new++;
    first_i = 0;
  end
  if (first_symbol[EV_OPEN] != number_of(q_new, first_i)) begin
    fail_check($sformatf("first window of the new set %0d, expected %0d", first_symbol[EV_OPEN],
                         number_of(q_new, first_i)));
  end
  end_test(name);
endtask

task automatic test_step_with_pending();
  check_step_with_pending(1'b0, "timebase_step_with_pending");
  check_step_with_pending(1'b1, "timebase_step_with_pending_boundary");
endtask


task automatic wait_until(input int unsigned target);
  while (cycle < target) wait_cycles(1);
endtask

// Symbols 4,000 ns apart, so that a step to the window open of symbol 3
// holds symbols 3 to 5 in its skip window
function automatic mfh_cfg_t make_window_cfg();
  mfh_cfg_t c;
  c      = make_cfg(60000, 4000, 2, 1500);
  c.prbs = PRB_W'(4);
  return c;
endfunction

// A step to the window open of symbol 3 of a slot well ahead
function automatic longint unsigned window_step_time(mfh_cfg_t c, longint unsigned now);
  longint unsigned q;
  q = (now + 64'd5_000_000) / longint'(c.slot_period_ns);
  return instant_of(c, EV_OPEN, q, 3);
endfunction

// The skipped symbols of the step with step cycle A count together in cycle
// A + 256 at the outputs (events of cycle A + 255)
task automatic check_skip_count(input int unsigned expected, input int unsigned step_cycle,
                                input string label);
  if (skipped != expected) begin
    fail_check($sformatf("%s: %0d skipped symbols counted, expected %0d", label, skipped,
                         expected));
  end else if (expected != 0 &&
               (skip_first_cycle != step_cycle + 256 || skip_last_cycle != step_cycle + 256)) begin
    fail_check($sformatf("%s: skipped symbols counted in cycles %0d to %0d, step cycle %0d",
                         label, skip_first_cycle, skip_last_cycle, step_cycle));
  end
endtask

// After a step, the schedule starts at the first window open at or after T_a
// + 11,000 ns, with no next window for exactly 256 cycles
task automatic check_realigned(input mfh_cfg_t c, input longint unsigned step_time,
                               input int unsigned hold_start, input string label);
  longint unsigned q0;
  int unsigned     i0;
  first_open_after(c, step_time + STEP_HOLDOFF_NS, q0, i0);
  run_for_ns(20000);
  check_segment(c, number_of(q0, i0), block_at[cycle], label);
  if (next_open_rise != hold_start + 256) begin
    fail_check($sformatf("%s: next open valid from %0d, hold from %0d", label, next_open_rise,
                         hold_start));
  end
endtask

// A step with three symbols in its skip window, and ENABLE seen cleared
// stop_at cycles from the step cycle (no stop when do_stop is clear). The
// step is acted on when the stop comes in its cycle A - 1 or later, and its
// skipped symbols count then as in a running schedule.
task automatic check_step_stop(input bit do_stop, input int stop_at, input string name);
  longint unsigned align_time;
  longint unsigned step_time;
  int unsigned     step_cycle;
  int unsigned     window;
  int unsigned     expected;
  cfg_a = make_window_cfg();
  start_test(HIGH_TIME + 64'd71_000_000, cfg_a);
  enable_now(align_time);
  wait_cycles(400);
  step_time = window_step_time(cfg_a, block_at[cycle]);
  window    = opens_between(cfg_a, step_time, step_time + STEP_HOLDOFF_NS);
  if (window != 3) fail_check($sformatf("bench: %0d symbols in the skip window", window));
  jump_time(step_time, step_cycle);
  skipped = 0;
  if (do_stop && stop_at < 2) begin
    wait_until(step_cycle + stop_at);
    enable = 1'b0;
    quiet  = 1'b1;
  end
  wait_until(step_cycle + 2);
  for (int k = 0; k < EVENTS; k++) new_segment[k] = 1'b1;
  next_open_known = 1'b0;
  if (do_stop && stop_at >= 2) begin
    wait_until(step_cycle + stop_at);
    enable = 1'b0;
    quiet  = 1'b1;
  end
  wait_until(step_cycle + 300);
  expected = (!do_stop || stop_at >= -1) ? window : 0;
  check_skip_count(expected, step_cycle, name);
  if (step_count != 1) fail_check($sformatf("%0d steps seen", step_count));
  if (do_stop) begin
    if (running) fail_check("running after the stop");
    if (next_open_valid) fail_check("next open valid after the stop");
    if (apply_count != 1) fail_check($sformatf("%0d applies", apply_count));
  end else begin
    check_realigned(cfg_a, step_time, step_cycle, name);
  end
  end_test(name);
endtask

task automatic test_step_stop();
  check_step_stop(1'b0, 0, "timebase_step_skip_count");
  check_step_stop(1'b1, -2, "timebase_stop_before_step");
  check_step_stop(1'b1, -1, "timebase_stop_at_step");
  check_step_stop(1'b1, 0, "timebase_stop_step_cycle");
  check_step_stop(1'b1, 1, "timebase_stop_after_step");
  check_step_stop(1'b1, 40, "timebase_stop_in_division");
  check_step_stop(1'b1, 90, "timebase_stop_in_walk");
  check_step_stop(1'b1, 140, "timebase_stop_in_walk_late");
  check_step_stop(1'b1, 250, "timebase_stop_end_of_hold");
endtask

// Two steps gap cycles apart, each with three symbols in its skip window. A
// second alignment that starts before the first hold ends drops the first
// step's count.
task automatic check_double_step(input int unsigned gap, input string name);
  longint unsigned align_time;
  longint unsigned first_time;
  longint unsigned second_time;
  int unsigned     first_cycle;
  int unsigned     second_cycle;
  int unsigned     window;
  cfg_a = make_window_cfg();
  start_test(HIGH_TIME + 64'd93_000_000, cfg_a);
  enable_now(align_time);
  wait_cycles(400);
  first_time = window_step_time(cfg_a, block_at[cycle]);
  window     = opens_between(cfg_a, first_time, first_time + STEP_HOLDOFF_NS);
  jump_time(first_time, first_cycle);
  skipped = 0;
  wait_until(first_cycle + gap - 7);
  second_time = window_step_time(cfg_a, block_at[cycle] + 64'd1_000_000);
  if (opens_between(cfg_a, second_time, second_time + STEP_HOLDOFF_NS) != window) begin
    fail_check("bench: skip windows differ");
  end
  jump_time(second_time, second_cycle);
  wait_until(second_cycle + 2);
  for (int k = 0; k < EVENTS; k++) new_segment[k] = 1'b1;
  next_open_known = 1'b0;
  wait_until(second_cycle + 300);
  if (gap <= 256) begin
    check_skip_count(window, second_cycle, name);
  end else if (skipped != 2 * window || skip_first_cycle != first_cycle + 256 ||
               skip_last_cycle != second_cycle + 256) begin
    fail_check($sformatf("%0d symbols counted in cycles %0d to %0d, steps in %0d and %0d",
                         skipped, skip_first_cycle, skip_last_cycle, first_cycle,
                         second_cycle));
  end
  if (abandon_count != 2 || abandon_cycle != second_cycle - 1) begin
    fail_check($sformatf("%0d abandons, last in %0d", abandon_count, abandon_cycle));
  end
  check_realigned(cfg_a, second_time, second_cycle, name);
  end_test(name);
endtask

task automatic test_double_step();
  check_double_step(20, "timebase_step_in_step_division");
  check_double_step(150, "timebase_step_in_step_walk");
  check_double_step(256, "timebase_step_end_of_step_hold");
  check_double_step(257, "timebase_step_after_step_hold");
endtask

// A step, a stop 10 cycles on, a step while stopped, and ENABLE seen set
// again enable_at cycles from the first step cycle
task automatic check_stop_reenable(input int unsigned enable_at, input string name);
  longint unsigned align_time;
  longint unsigned step_time;
  longint unsigned later_time;
  int unsigned     step_cycle;
  int unsigned     later_cycle;
  int unsigned     window;
  cfg_a = make_window_cfg();
  start_test(HIGH_TIME + 64'd15_000_000, cfg_a);
  enable_now(align_time);
  wait_cycles(400);
  step_time = window_step_time(cfg_a, block_at[cycle]);
  window    = opens_between(cfg_a, step_time, step_time + STEP_HOLDOFF_NS);
  jump_time(step_time, step_cycle);
  skipped = 0;
  wait_until(step_cycle + 10);
  enable = 1'b0;
  quiet  = 1'b1;
  wait_until(step_cycle + 40);
  later_time = window_step_time(cfg_a, block_at[cycle] + 64'd3_000_000);
  jump_time(later_time, later_cycle);
  wait_until(step_cycle + enable_at);
  for (int k = 0; k < EVENTS; k++) new_segment[k] = 1'b1;
  next_open_known = 1'b0;
  quiet           = 1'b0;
  enable_now(align_time);
  wait_until(step_cycle + 300);
  check_skip_count(enable_at <= 254 ? 0 : window, step_cycle, name);
  if (step_count != 2 || abandon_count != 2) begin
    fail_check($sformatf("%0d steps and %0d abandons", step_count, abandon_count));
  end
  wait_until(enable_cycle + 300);
  if (running_rise != enable_cycle + 1 || next_open_rise != enable_cycle + 257) begin
    fail_check($sformatf("enabled in %0d: running from %0d, next open from %0d", enable_cycle,
                         running_rise, next_open_rise));
  end
  end_test(name);
endtask

task automatic test_stop_reenable();
  check_stop_reenable(100, "timebase_reenable_in_step_hold");
  check_stop_reenable(254, "timebase_reenable_end_of_step_hold");
  check_stop_reenable(255, "timebase_reenable_after_step_hold");
endtask

// ENABLE seen in cycle e and a step with step cycle e + step_at. A step in
// the first running cycle or later is a step of the running schedule.
task automatic check_enable_with_step(input int unsigned step_at, input string name);
  longint unsigned align_time;
  longint unsigned step_time;
  int unsigned     step_cycle;
  int unsigned     window;
  cfg_a = make_window_cfg();
  start_test(HIGH_TIME + 64'd27_000_000, cfg_a);
  wait_cycles(20);
  step_time = window_step_time(cfg_a, block_at[cycle]);
  window    = opens_between(cfg_a, step_time, step_time + STEP_HOLDOFF_NS);
  jump_time(step_time, step_cycle);
  wait_until(step_cycle - step_at);
  enable_now(align_time);
  wait_until(step_cycle + 300);
  check_skip_count(step_at == 0 ? 0 : window, step_cycle, name);
  if (abandon_count != (step_at >= 2 ? 1 : 0)) begin
    fail_check($sformatf("%0d abandons", abandon_count));
  end
  if (step_at == 0) begin
    check_realigned(cfg_a, step_time, step_cycle + 1, name);
  end else begin
    check_realigned(cfg_a, step_time, step_cycle, name);
  end
  if (apply_count != 1) fail_check($sformatf("%0d applies after the enable", apply_count));
  end_test(name);
endtask

task automatic test_enable_with_step();
  check_enable_with_step(0, "timebase_enable_step_same_cycle");
  check_enable_with_step(1, "timebase_enable_step_first_running");
  check_enable_with_step(2, "timebase_enable_step_second_running");
  check_enable_with_step(3, "timebase_enable_step_third_running");
endtask

// ENABLE seen cleared k cycles after it was seen set, inside its alignment
task automatic check_stop_in_enable_hold(input int unsigned k, input string name);
  longint unsigned align_time;
  int unsigned     applies;
  cfg_a = make_window_cfg();
  start_test(HIGH_TIME + 64'd39_000_000, cfg_a);
  enable_now(align_time);
  wait_until(enable_cycle + k);
  enable  = 1'b0;
  quiet   = 1'b1;
  applies = apply_count;
  wait_cycles(400);
  if (running || next_open_valid) fail_check("running after the stop");
  if (skipped != 0 || apply_count != applies) begin
    fail_check($sformatf("%0d skipped and %0d applies after the stop", skipped,
                         apply_count - applies));
  end
  quiet = 1'b0;
  enable_now(align_time);
  check_realigned(cfg_a, align_time, enable_cycle + 1, name);
  if (apply_count != applies + 1) begin
    fail_check($sformatf("%0d applies after the enable", apply_count - applies));
  end
  end_test(name);
endtask

task automatic test_stop_in_enable_hold();
  check_stop_in_enable_hold(2, "timebase_stop_enable_hold_start");
  check_stop_in_enable_hold(40, "timebase_stop_enable_division");
  check_stop_in_enable_hold(80, "timebase_stop_enable_walk");
  check_stop_in_enable_hold(255, "timebase_stop_enable_hold_end");
endtask

// A step with step cycle e + k, e the cycle ENABLE is seen set. A step at the
// end of the hold empties the ring just before the hold would end.
task automatic check_step_in_enable_hold(input int unsigned k, input string name);
  longint unsigned align_time;
  longint unsigned step_time;
  longint unsigned q0;
  int unsigned     i0;
  int unsigned     step_cycle;
  int unsigned     window;
  cfg_a = make_window_cfg();
  start_test(HIGH_TIME + 64'd51_000_000, cfg_a);
  enable_now(align_time);
  wait_until(enable_cycle + k - 7);
  step_time = window_step_time(cfg_a, block_at[cycle]);
  window    = opens_between(cfg_a, step_time, step_time + STEP_HOLDOFF_NS);
  jump_time(step_time, step_cycle);
  wait_until(step_cycle + 2);
  for (int e = 0; e < EVENTS; e++) new_segment[e] = 1'b1;
  next_open_known = 1'b0;
  wait_until(step_cycle + 300);
  check_skip_count(window, step_cycle, name);
  if (abandon_count != 1 || abandon_cycle != step_cycle - 1) begin
    fail_check($sformatf("%0d abandons, last in %0d", abandon_count, abandon_cycle));
  end
  check_realigned(cfg_a, step_time, step_cycle, name);
  // After an enable the first slot scheduled is reported once, whichever
  // alignment scheduled it
  first_open_after(cfg_a, step_time + STEP_HOLDOFF_NS, q0, i0);
  if (apply_count != 1) begin
    fail_check($sformatf("%0d applies after the enable", apply_count));
  end else if (apply_cycle > step_cycle && apply_slot != SLOT_NUM_W'(q0)) begin
    fail_check($sformatf("applied slot %0d after the step, expected %0d", apply_slot,
                         SLOT_NUM_W'(q0)));
  end
  end_test(name);
endtask

task automatic test_step_in_enable_hold();
  check_step_in_enable_hold(10, "timebase_step_enable_hold_start");
  check_step_in_enable_hold(60, "timebase_step_enable_division");
  check_step_in_enable_hold(200, "timebase_step_enable_hold_late");
  check_step_in_enable_hold(255, "timebase_step_enable_hold_255");
  check_step_in_enable_hold(256, "timebase_step_enable_hold_256");
  check_step_in_enable_hold(257, "timebase_step_enable_hold_end");
  check_step_in_enable_hold(258, "timebase_step_enable_hold_258");
endtask

task automatic run_tests();
  mfh_cfg_t changed;
  test_align_high_time();
  test_symbol_wrap();
  check_step(64'sd1_234_567, "timebase_step_forward");
  check_step(-64'sd777_777, "timebase_step_back");
  test_step_stopped();
  test_enable_clear();
  test_normal_cp();
  test_reset_mid_run();
  test_holdoff_edges();
  test_step_with_pending();
  test_step_stop();
  test_double_step();
  test_stop_reenable();
  test_enable_with_step();
  test_stop_in_enable_hold();
  test_step_in_enable_hold();

  changed = make_cfg(45000, 3000, 8, 1500);
  check_change(changed, 0, "timebase_period_change");
  changed = make_cfg(39000, 2500, 8, 1500);
  check_change(changed, 0, "timebase_period_shorter");
  changed = make_cfg(42000, 3000, 8, 1000);
  check_change(changed, 0, "timebase_same_period_change");
  changed = make_cfg(42000, 3000, 8, 8500);
  check_change(changed, 2, "timebase_order_rule");
  changed = make_cfg(42000, 3000, 8, 4500);
  check_change(changed, 1, "timebase_order_rule_equal");
  changed = make_cfg(42000, 3000, 8, 1500);
  changed.rx_late_ns = 4500;
  check_change(changed, 1, "timebase_order_rule_close");
endtask
