// Directed and random tests of the UL scheduler bench, included by tb_ul_sched.

// HELPERS
function automatic bit log_due_sorted();
  for (int i = 1; i < start_log_due.size(); i++) begin
    if (start_log_due[i] < start_log_due[i-1]) return 1'b0;
  end
  return 1'b1;
endfunction

// PRB counts of the packets of one class, in start order
function automatic string class_counts(input int c, input int s);
  string text = "";
  foreach (start_log_count[i]) begin
    if (start_log_ctx[i] == c && start_log_stream[i] == s) begin
      text = {text, $sformatf("%0d ", start_log_count[i])};
    end
  end
  return text;
endfunction

// Largest distance between consecutive entries of a cycle log, 0 when it
// holds fewer than two
function automatic int largest_spacing(input int log[$]);
  int largest = 0;
  for (int i = 1; i < log.size(); i++) begin
    if (log[i] - log[i-1] > largest) largest = log[i] - log[i-1];
  end
  return largest;
endfunction

// One section of count PRBs per entry of streams first to last, four
// sections a stream at PRBs 0, 8, 16 and 24
task automatic add_short_sections(input int c, input int first, input int last, input int count);
  for (int s = first; s <= last; s++) begin
    for (int j = 0; j < SECTIONS_PER_STREAM; j++) add_section(c, s, j, 8 * j, count);
  end
endtask

task automatic set_rate(input int rate);
  @(posedge clk);
  cfg.pacer_rate <= 16'(rate);
endtask

task automatic set_table(input int values[LAYERS]);
  @(posedge clk);
  for (int s = 0; s < LAYERS; s++) cfg.ul_deadline_ns[s] <= DELTA_W'(values[s]);
  table_change_cyc = cyc;
endtask

task automatic wait_starts(input int count);
  while (start_count < count) @(posedge clk);
endtask

// ORDER
// A low pacer rate keeps the first start well after the symbol turns
// eligible, so the order of every packet is fixed by the specification.
task automatic test_edf_distinct();
  bit ok;
  do_reset(4);
  set_rate(100);
  for (int s = 0; s < 8; s++) set_deadline(s, 20000 + ((s * 5) % 8) * 1000);
  open_context(0, 100, time_now() + 100, 0);
  for (int s = 0; s < 8; s++) begin
    add_section(0, s, 0, 10 * s, 20 + s);
    add_section(0, s, 6, 100, 15);
  end
  fill_context(0);
  wait_done(60000, ok);
  finish_test("edf_distinct", ok && log_due_sorted() && late_count == 0 && start_count == 16,
              $sformatf(
              "done %0b, deadlines in order %0b, late %0d, starts %0d",
              ok,
              log_due_sorted(),
              late_count,
              start_count
              ));
endtask

task automatic test_edf_equal();
  bit ok;
  bit in_order = 1'b1;
  int streams[5] = '{15, 3, 7, 0, 9};
  do_reset(4);
  set_rate(100);
  for (int s = 0; s < LAYERS; s++) set_deadline(s, 30000);
  open_context(2, 7, time_now() + 100, 1);
  foreach (streams[i]) begin
    add_section(2, streams[i], 3, 0, 25);
    add_section(2, streams[i], 1, 50, 25);
  end
  fill_context(2);
  wait_done(60000, ok);
  for (int i = 1; i < start_log_stream.size(); i++) begin
    if (start_log_stream[i] < start_log_stream[i-1]) in_order = 1'b0;
  end
  finish_test(
      "edf_equal_deadlines", ok && in_order && late_count == 0 && start_count == 10, $sformatf(
      "done %0b, streams ascending %0b, late %0d, starts %0d", ok, in_order, late_count, start_count
      ));
endtask

// Two pending symbols across the symbol number wrap. Symbol 0 opens while
// symbol 65535 sends a long class, and takes over with earlier deadlines.
task automatic test_two_symbols_preempt();
  bit     ok;
  longint first;
  do_reset(4);
  set_mtu(1500);
  for (int s = 0; s < 4; s++) set_deadline(s, 40000);
  for (int s = 4; s < 8; s++) set_deadline(s, 10000);
  set_deadline(8, 11000);
  first = time_now() + 100;
  open_context(1, 65535, first, 0);
  open_context(2, 0, first + 1000, 1);
  for (int s = 0; s < 4; s++) add_section(1, s, 0, 0, 275);
  for (int s = 4; s < 9; s++) add_section(1, s, 0, 10, 40);
  for (int s = 0; s < 8; s++) add_section(2, s, 2, 5, 40);
  fill_context(1);
  fill_context(2);
  wait_done(60000, ok);
  finish_test("two_symbols_preempt", ok && late_count == 0 && start_count == 4 * 10 + 5 * 2 + 8 * 2,
              $sformatf("done %0b, late %0d, starts %0d", ok, late_count, start_count));
endtask

// Equal deadlines across two symbols go to the older one. Symbol 65535 is
// older than symbol 0.
task automatic test_two_symbols_tie();
  bit     ok;
  bit     in_order = 1'b1;
  longint first;
  int     expect_ctx      [10] = '{0, 0, 0, 0, 0, 3, 3, 3, 3, 3};
  int     expect_stream   [10] = '{4, 5, 6, 7, 8, 4, 5, 6, 7, 8};
  do_reset(4);
  set_rate(100);
  for (int s = 0; s < 4; s++) set_deadline(s, 40000);
  for (int s = 4; s < 8; s++) set_deadline(s, 10000);
  set_deadline(8, 10100);
  first = time_now() + 100;
  open_context(0, 65535, first, 0);
  open_context(3, 0, first + 100, 1);
  for (int s = 4; s < 9; s++) begin
    add_section(0, s, 0, 10, 40);
    add_section(3, s, 0, 10, 40);
  end
  fill_context(0);
  fill_context(3);
  wait_done(60000, ok);
  if (start_log_ctx.size() != 10) in_order = 1'b0;
  else begin
    foreach (expect_ctx[i]) begin
      if (start_log_ctx[i] != expect_ctx[i] || start_log_stream[i] != expect_stream[i]) begin
        in_order = 1'b0;
      end
    end
  end
  finish_test("two_symbols_tie", ok && in_order && late_count == 0, $sformatf(
              "done %0b, expected order %0b, late %0d", ok, in_order, late_count));
endtask

// Two pending contexts that carry one symbol number, as a context unit that
// repeats a number would give. Neither symbol is older, so equal deadlines go
// to the lower stream whichever context holds it.
task automatic test_same_symbol_tie();
  bit ok;
  bit in_order = 1'b1;
  longint first;
  int expect_ctx[4] = '{0, 0, 3, 3};
  int expect_stream[4] = '{5, 5, 6, 6};
  do_reset(4);
  set_rate(100);
  for (int s = 0; s < LAYERS; s++) set_deadline(s, 20000);
  first = time_now() + 100;
  open_context(3, 700, first, 1);
  open_context(0, 700, first, 0);
  add_section(3, 6, 0, 10, 40);
  add_section(3, 6, 1, 50, 40);
  add_section(0, 5, 0, 10, 40);
  add_section(0, 5, 1, 50, 40);
  fill_context(3);
  fill_context(0);
  wait_done(60000, ok);
  if (start_log_ctx.size() != 4) in_order = 1'b0;
  else begin
    foreach (expect_ctx[i]) begin
      if (start_log_ctx[i] != expect_ctx[i] || start_log_stream[i] != expect_stream[i]) begin
        in_order = 1'b0;
      end
    end
  end
  finish_test("same_symbol_tie", ok && in_order && late_count == 0, $sformatf(
              "done %0b, expected order %0b, late %0d", ok, in_order, late_count));
endtask

// The deadline table is reversed while every class still has packets left
task automatic test_table_change();
  bit ok;
  int forward[LAYERS];
  int reverse[LAYERS];
  do_reset(4);
  set_mtu(1500);
  for (int s = 0; s < LAYERS; s++) begin
    forward[s] = 20000 + 1000 * s;
    reverse[s] = s < 8 ? 20000 + 1000 * (7 - s) : 40000;
  end
  set_table(forward);
  open_context(0, 300, time_now() + 100, 0);
  for (int s = 0; s < 8; s++) add_section(0, s, 0, 0, 275);
  fill_context(0);
  wait_starts(12);
  set_table(reverse);
  wait_done(60000, ok);
  finish_test("deadline_table_change", ok && late_count == 0 && start_count == 80, $sformatf(
              "done %0b, late %0d, starts %0d", ok, late_count, start_count));
endtask

// The order of streams 12 to 15 is reversed while one-PRB packets of theirs
// start every few cycles, so that starts resume as soon as the scheduler
// takes up the new order. These streams are ranked last when a new table is
// sorted. Every start from UL_CHOICE_LAT cycles after the change on must
// follow the new table.
task automatic test_table_change_short_packets();
  bit ok;
  int forward[LAYERS];
  int reverse[LAYERS];
  do_reset(4);
  set_mtu(66);
  set_rate(625);
  for (int s = 0; s < LAYERS; s++) begin
    forward[s] = 20000 + 1000 * s;
    reverse[s] = s >= 12 ? 20000 + 1000 * (15 - s) : 40000;
  end
  set_table(forward);
  open_context(0, 301, time_now() + 100, 0);
  for (int s = 12; s < LAYERS; s++) add_section(0, s, 0, 0, 40);
  fill_context(0);
  wait_starts(12);
  set_table(reverse);
  wait_done(60000, ok);
  finish_test("deadline_table_change_mtu_66", ok && late_count == 0 && start_count == 160,
              $sformatf("done %0b, late %0d, starts %0d", ok, late_count, start_count));
endtask

// The table is reversed while the descriptor port is busy, so the packet
// formed under the old order waits for its descriptor across the change
task automatic test_table_change_port_busy();
  bit ok;
  int forward[LAYERS];
  int reverse[LAYERS];
  do_reset(4);
  set_mtu(66);
  set_rate(625);
  for (int s = 0; s < LAYERS; s++) begin
    forward[s] = 20000 + 1000 * s;
    reverse[s] = s >= 12 ? 20000 + 1000 * (15 - s) : 40000;
  end
  set_table(forward);
  open_context(0, 302, time_now() + 100, 0);
  for (int s = 12; s < LAYERS; s++) add_section(0, s, 0, 0, 40);
  fill_context(0);
  wait_starts(12);
  ready_pct = 0;
  repeat (2) @(posedge clk);
  set_table(reverse);
  repeat (30) @(posedge clk);
  ready_pct = 100;
  wait_done(60000, ok);
  finish_test("deadline_table_change_port_busy", ok && late_count == 0 && start_count == 160,
              $sformatf("done %0b, late %0d, starts %0d", ok, late_count, start_count));
endtask

// SPLIT
task automatic test_split(input int mtu, input string expect_a, input string expect_b);
  bit ok;
  do_reset(4);
  set_mtu(mtu);
  open_context(3, 42, time_now() + 100, 1);
  add_section(3, 2, 0, 0, 275);
  add_section(3, 5, 1, 100, 175);
  fill_context(3);
  wait_done(60000, ok);
  finish_test($sformatf("mtu_split_%0d", max_prbs_of(mtu)), ok && class_counts(3, 2
              ) == expect_a && class_counts(3, 5) == expect_b, $sformatf(
              "done %0b, packets '%s' and '%s'", ok, class_counts(3, 2), class_counts(3, 5)));
endtask

// MTU lowered from 9,000 to 1,500 between the packets of a section
task automatic test_mtu_change();
  bit ok;
  do_reset(4);
  open_context(0, 9, time_now() + 100, 0);
  for (int s = 0; s < 4; s++) add_section(0, s, 0, 0, 275);
  fill_context(0);
  wait_starts(1);
  set_mtu(1500);
  wait_done(60000, ok);
  finish_test("mtu_change", ok && late_count == 0, $sformatf("done %0b, late %0d", ok, late_count));
endtask

// LATE DROP
// Streams 0 to 3 can never meet their deadline. Stream 8 meets it for its
// first packets only.
task automatic test_late_drop();
  bit ok;
  int packets_8;
  do_reset(4);
  set_mtu(1500);
  for (int s = 0; s < 4; s++) set_deadline(s, 10);
  set_deadline(8, 600);
  open_context(0, 1234, time_now() + 300, 0);
  for (int s = 0; s < 4; s++) begin
    add_section(0, s, 0, 0, 10);
    add_section(0, s, 1, 20, 10);
  end
  for (int s = 4; s < 8; s++) add_section(0, s, 0, 0, 40);
  add_section(0, 8, 0, 0, 275);
  fill_context(0);
  wait_done(60000, ok);
  packets_8 = entries[0][8*SECTIONS_PER_STREAM].packets;
  finish_test("late_drop", ok && late_count == 9 && packets_8 >= 1 && packets_8 < 10, $sformatf(
              "done %0b, late %0d, stream 8 packets %0d", ok, late_count, packets_8));
endtask

// TRANSMIT OPEN
task automatic test_tx_open();
  bit ok;
  int lag;
  do_reset(4);
  @(posedge clk);
  cfg.ul_tx_open_ns <= DELTA_W'(3000);
  repeat (400) @(posedge clk);
  open_context(1, 55, time_now() + 200, 1);
  add_section(1, 0, 0, 0, 10);
  add_section(1, 1, 0, 0, 10);
  fill_context(1);
  wait_done(60000, ok);
  lag = first_start_cyc - elig_since[1];
  finish_test("tx_open_holdoff", ok && lag >= 0 && lag <= int'(UL_CHOICE_LAT), $sformatf(
              "done %0b, first start %0d cycles after the open instant", ok, lag));
endtask

// UL_TX_OPEN is raised while packets of the symbol wait for the pacer
task automatic test_tx_open_raised();
  bit ok;
  do_reset(4);
  set_mtu(1500);
  set_rate(200);
  open_context(1, 56, time_now() + 100, 1);
  for (int s = 0; s < 4; s++) add_section(1, s, 0, 0, 100);
  fill_context(1);
  wait_starts(2);
  @(posedge clk);
  cfg.ul_tx_open_ns <= DELTA_W'(time_now() + 4000 - longint'(ctx[1].start_ns));
  wait_done(60000, ok);
  finish_test("tx_open_raised", ok && late_count == 0, $sformatf(
              "done %0b, late %0d", ok, late_count));
endtask

// BACK TO BACK
// The pacer rate is far above the beat rate, so only the egress sets the
// pace and no cycle with pkt_ready high may pass without a start.
task automatic test_back_to_back(input int mtu);
  bit ok;
  do_reset(4);
  set_mtu(mtu);
  set_rate(16000);
  repeat (20) @(posedge clk);
  open_context(0, 77, time_now() + 100, 0);
  for (int s = 0; s < 4; s++) begin
    add_section(0, s, 0, 0, 275);
    add_section(0, s, 1, 0, 275);
  end
  fill_context(0);
  count_gaps = 1'b1;
  wait_done(60000, ok);
  finish_test($sformatf("back_to_back_mtu_%0d", mtu), ok && gap_cycles == 0, $sformatf(
              "done %0b, %0d idle cycles with pkt_ready high", ok, gap_cycles));
endtask

// FULL SYMBOL AT LINE RATE
task automatic test_line_rate();
  bit ok;
  int drain;
  do_reset(4);
  repeat (300) @(posedge clk);
  open_context(0, 500, time_now() + 100, 0);
  for (int s = 0; s < LAYERS; s++) add_section(0, s, 0, 0, 275);
  fill_context(0);
  wait_done(60000, ok);
  // First beat offered at the first start + 8, last beat at the last start + 7 + beats
  drain = last_start_cyc - first_start_cyc + last_start_beats;
  $display("  line_rate: 16 x 275 PRBs drained in %0d cycles, target 5676", drain);
  finish_test("line_rate_full_symbol", ok && start_count == 32 && drain <= 5676, $sformatf(
              "done %0b, starts %0d, drain %0d cycles", ok, start_count, drain));
endtask

// PACER
// A long idle gap fills the bucket to its cap, then a burst of packets
task automatic test_pacer_burst(input int mtu, input int rate);
  bit ok;
  int lag;
  do_reset(4);
  set_mtu(mtu);
  set_rate(rate);
  repeat (3000) @(posedge clk);
  open_context(0, 600, time_now() + 100, 0);
  for (int s = 0; s < 4; s++) add_section(0, s, 0, 0, 275);
  fill_context(0);
  wait_done(200000, ok);
  lag = first_start_cyc - elig_since[0];
  $display("  pacer_burst mtu %0d rate %0d: worst window %0d bytes from its limit", mtu, rate,
           window_worst);
  finish_test($sformatf("pacer_burst_mtu_%0d", mtu), ok && lag <= int'(UL_CHOICE_LAT), $sformatf(
              "done %0b, first start %0d cycles after open", ok, lag));
endtask

// A 1,500-byte packet with an overhead of 24 bytes is charged exactly 44
// times a rate of 544, so from the second start on the bucket holds the
// charge exactly in the cycle a paced start falls due. The pacer then
// allows the start, so no such cycle may pass without one.
task automatic test_pacer_exact_charge();
  bit ok;
  do_reset(4);
  set_mtu(1500);
  set_rate(544);
  paced_charge = charge_of(frame_bytes(30), 24);
  open_context(0, 610, time_now() + 100, 0);
  for (int s = 0; s < 2; s++) add_section(0, s, 0, 0, 240);
  fill_context(0);
  wait_done(60000, ok);
  finish_test("pacer_exact_charge", ok && paced_gaps == 0 && late_count == 0 && start_count == 16,
              $sformatf("done %0b, %0d cycles the pacer allowed without a start, late %0d, starts %0d",
                        ok, paced_gaps, late_count, start_count));
endtask

// CONTEXT LOSS
// The symbol of the choice in hand stops being full (an overrun). Nothing
// more of it may start, and busy must drop.
task automatic test_ctx_drop();
  bit ok;
  bit busy_cleared;
  do_reset(4);
  set_mtu(1500);
  open_context(0, 20, time_now() + 100, 0);
  for (int s = 0; s < 4; s++) add_section(0, s, 0, 0, 275);
  fill_context(0);
  wait_starts(3);
  @(posedge clk);
  ctx[0].full <= 1'b0;
  repeat (4) @(posedge clk);
  busy_cleared = !busy[0];
  free_context(0);
  open_context(1, 21, time_now() + 100, 1);
  add_section(1, 3, 0, 0, 50);
  add_section(1, 9, 0, 0, 50);
  fill_context(1);
  wait_done(60000, ok);
  finish_test("context_lost", ok && busy_cleared && late_count == 0, $sformatf(
              "done %0b, busy cleared %0b, late %0d", ok, busy_cleared, late_count));
endtask

// RESET
task automatic test_reset_mid_traffic();
  bit ok;
  do_reset(4);
  set_mtu(1500);
  open_context(0, 30, time_now() + 100, 0);
  for (int s = 0; s < 4; s++) add_section(0, s, 0, 0, 275);
  fill_context(0);
  wait_starts(4);
  do_reset(3);
  open_context(0, 31, time_now(), 0);
  add_section(0, 5, 0, 0, 275);
  add_section(0, 6, 2, 3, 7);
  fill_context(0);
  wait_done(60000, ok);
  finish_test("reset_mid_traffic", ok && late_count == 0 && start_count == 3, $sformatf(
              "done %0b, late %0d, starts %0d", ok, late_count, start_count));
endtask

// RANDOM
task automatic test_random(input int index);
  bit     ok;
  int     mtu;
  int     ctx_a;
  int     ctx_b;
  int     symbol;
  int     sections;
  longint first;
  int     mtus     [4] = '{1500, 9000, 66, 0};
  do_reset(4);
  mtu = mtus[$urandom%4];
  if (mtu == 0) mtu = 66 + $urandom % (9000 - 66 + 1);
  set_mtu(mtu);
  @(posedge clk);
  cfg.pacer_rate     <= 16'(300 + $urandom % 3700);
  cfg.pacer_overhead <= 8'($urandom % 64);
  cfg.ul_tx_open_ns  <= DELTA_W'($urandom % 3000);
  for (int s = 0; s < LAYERS; s++) begin
    int unsigned pick = $urandom % 10;
    int unsigned short_ns = $urandom % 400;
    int unsigned long_ns = 1000 + $urandom % 60000;
    cfg.ul_deadline_ns[s] <= DELTA_W'(pick == 0 ? short_ns : long_ns);
  end
  ready_pct = 50 + $urandom % 51;
  stall_pct = $urandom % 30;
  hold_pct  = $urandom % 20;
  ctx_a     = $urandom % UL_CONTEXTS;
  ctx_b     = (ctx_a + 1 + $urandom % (UL_CONTEXTS - 1)) % UL_CONTEXTS;
  symbol    = $urandom % 65536;
  first     = time_now() + $urandom % 2000;
  open_context(ctx_a, symbol, first, 0);
  open_context(ctx_b, (symbol + 1) % 65536, first + $urandom % 3000, 1);
  for (int s = 0; s < LAYERS; s++) begin
    for (int j = 0; j < SECTIONS_PER_STREAM; j++) begin
      int start = $urandom % 275;
      if ($urandom % 3 == 0)
        add_section(ctx_a, s, j + 4 * ($urandom % 4), start, 1 + $urandom % (275 - start));
      start = $urandom % 275;
      if ($urandom % 3 == 0) add_section(ctx_b, s, j, start, 1 + $urandom % (275 - start));
    end
  end
  fill_context(ctx_a);
  repeat ($urandom % 500) @(posedge clk);
  fill_context(ctx_b);
  wait_done(400000, ok);
  sections = 0;
  foreach (entries[c, e]) if (entries[c][e].present) sections++;
  $display("  random %0d: mtu %0d, %0d sections, %0d packets, %0d late", index, mtu, sections,
           start_count, late_count);
  finish_test($sformatf("random_%0d", index), ok, "sections left unsent");
endtask

// SECTIONS BACK TO BACK
// Two-beat packets of one-PRB sections must start every second cycle, the
// fastest the egress takes them, across sections, classes and symbols.
task automatic test_sections_one_symbol();
  bit ok;
  int spacing;
  do_reset(4);
  for (int s = 0; s < LAYERS; s++) set_deadline(s, 20000 + ((s * 7) % LAYERS) * 100);
  // Bucket full, with room for 64 two-beat packets at PACER_RATE 625
  repeat (300) @(posedge clk);
  open_context(0, 1000, time_now() + 100, 0);
  add_short_sections(0, 0, LAYERS - 1, 1);
  fill_context(0);
  wait_done(60000, ok);
  spacing = largest_spacing(start_log_cyc);
  finish_test("sections_back_to_back_one_symbol",
              ok && start_count == 64 && late_count == 0 && spacing == 2, $sformatf(
              "done %0b, starts %0d, late %0d, largest start spacing %0d cycles",
              ok,
              start_count,
              late_count,
              spacing
              ));
endtask

// The classes of two symbols 50 ns apart alternate in deadline order
task automatic test_sections_two_symbols();
  bit ok;
  int spacing;
  bit alternate = 1'b1;
  longint first;
  do_reset(4);
  set_rate(16000);
  for (int s = 0; s < LAYERS; s++) set_deadline(s, 20000 + 100 * s);
  first = time_now() + 100;
  open_context(0, 2000, first, 0);
  open_context(2, 2001, first + 50, 1);
  for (int s = 0; s < LAYERS; s++) begin
    for (int j = 0; j < 2; j++) begin
      add_section(0, s, j, 8 * j, 1);
      add_section(2, s, j, 8 * j, 1);
    end
  end
  fill_context(2);
  fill_context(0);
  wait_done(60000, ok);
  spacing = largest_spacing(start_log_cyc);
  for (int i = 0; i < start_log_ctx.size(); i++) begin
    if (start_log_ctx[i] != ((i / 2) % 2 == 0 ? 0 : 2)) alternate = 1'b0;
  end
  finish_test("sections_back_to_back_two_symbols",
              ok && start_count == 64 && late_count == 0 && alternate && spacing == 2, $sformatf(
              "done %0b, starts %0d, late %0d, symbols alternate %0b, largest spacing %0d",
              ok,
              start_count,
              late_count,
              alternate,
              spacing
              ));
endtask

// The next symbol turns eligible while the first still sends, with later
// deadlines, so it follows without a break
task automatic test_sections_symbol_change();
  bit ok;
  int spacing;
  longint first;
  do_reset(4);
  set_rate(16000);
  for (int s = 0; s < LAYERS; s++) set_deadline(s, 30000);
  first = time_now() + 100;
  open_context(1, 65535, first, 0);
  open_context(3, 0, first + 550, 1);
  add_short_sections(1, 0, LAYERS - 1, 1);
  add_short_sections(3, 0, LAYERS - 1, 1);
  fill_context(1);
  wait_starts(20);
  fill_context(3);
  wait_done(60000, ok);
  spacing = largest_spacing(start_log_cyc);
  finish_test("sections_back_to_back_symbol_change",
              ok && start_count == 128 && late_count == 0 && spacing == 2, $sformatf(
              "done %0b, starts %0d, late %0d, largest start spacing %0d cycles",
              ok,
              start_count,
              late_count,
              spacing
              ));
endtask

// A symbol with earlier deadlines turns complete while one-PRB sections of
// another leave every second cycle. The sections read ahead must give way
// within UL_CHOICE_LAT, which the bench's EDF check holds every start to.
task automatic test_sections_overtaken();
  bit ok;
  int first_b = -1;
  longint first;
  do_reset(4);
  set_rate(16000);
  for (int s = 0; s < LAYERS; s++) set_deadline(s, 30000);
  first = time_now() + 100;
  open_context(1, 700, first, 0);
  open_context(2, 699, first - 2000, 1);
  add_short_sections(1, 0, LAYERS - 1, 1);
  add_short_sections(2, 0, LAYERS - 1, 1);
  fill_context(1);
  wait_starts(20);
  fill_context(2);
  wait_done(60000, ok);
  foreach (start_log_ctx[i]) if (first_b < 0 && start_log_ctx[i] == 2) first_b = i;
  $display("  sections_overtaken: first start of the second symbol is start %0d", first_b);
  finish_test("sections_overtaken", ok && start_count == 128 && late_count == 0 && first_b >= 20 &&
              first_b < 30, $sformatf(
              "done %0b, starts %0d, late %0d, first start of the second symbol %0d",
              ok,
              start_count,
              late_count,
              first_b
              ));
endtask

// As above with deadlines falling by stream, so the older symbol's classes
// overtake every class read ahead of the newer one. The packets already read
// ahead leave while the new choice is made, with no idle start cycle, and
// the older symbol then leaves whole.
task automatic test_sections_overtaken_back_to_back();
  bit ok;
  bit whole = 1'b1;
  int first_b = -1;
  int last_b = -1;
  int spacing;
  longint first;
  do_reset(4);
  set_rate(16000);
  for (int s = 0; s < LAYERS; s++) set_deadline(s, 20000 - 100 * s);
  first = time_now() + 100;
  open_context(1, 700, first, 0);
  open_context(2, 699, first - 2000, 1);
  add_short_sections(1, 0, LAYERS - 1, 1);
  add_short_sections(2, 0, LAYERS - 1, 1);
  fill_context(1);
  wait_starts(20);
  count_gaps = 1'b1;
  fill_context(2);
  wait_done(60000, ok);
  foreach (start_log_ctx[i]) begin
    if (start_log_ctx[i] == 2) begin
      if (first_b < 0) first_b = i;
      last_b = i;
    end
  end
  if (first_b < 0 || last_b - first_b != 63) whole = 1'b0;
  spacing = largest_spacing(start_log_cyc);
  $display("  sections_overtaken_back_to_back: second symbol from start %0d, %0d idle cycles",
           first_b, gap_cycles);
  finish_test("sections_overtaken_back_to_back",
              ok && start_count == 128 && late_count == 0 && whole && first_b >= 20 &&
              first_b < 30 && spacing == 2 && gap_cycles == 0, $sformatf(
              "done %0b, starts %0d, late %0d, second symbol whole %0b from start %0d, largest spacing %0d, %0d idle cycles",
              ok,
              start_count,
              late_count,
              whole,
              first_b,
              spacing,
              gap_cycles
              ));
endtask

// One PRB per packet, sections of one to three PRBs
task automatic test_sections_mtu_split();
  bit ok;
  int spacing;
  do_reset(4);
  set_mtu(66);
  set_rate(16000);
  open_context(0, 3000, time_now() + 100, 0);
  for (int s = 0; s < LAYERS; s++) begin
    for (int j = 0; j < SECTIONS_PER_STREAM; j++) add_section(0, s, j, 8 * j, 1 + (s + j) % 3);
  end
  fill_context(0);
  wait_done(60000, ok);
  spacing = largest_spacing(start_log_cyc);
  finish_test("sections_back_to_back_mtu_split",
              ok && start_count == 127 && late_count == 0 && spacing == 2, $sformatf(
              "done %0b, starts %0d, late %0d, largest start spacing %0d cycles",
              ok,
              start_count,
              late_count,
              spacing
              ));
endtask

// Two-PRB sections leave as one packet each until the MTU drops to one
// PRB a packet. Only the packet offered is resized, so starts go on with at
// most the two cycles of the resize between them.
task automatic test_sections_mtu_change();
  bit ok;
  int spacing;
  do_reset(4);
  set_rate(16000);
  open_context(0, 3100, time_now() + 100, 0);
  add_short_sections(0, 0, LAYERS - 1, 2);
  fill_context(0);
  wait_starts(20);
  set_mtu(66);
  wait_done(60000, ok);
  spacing = largest_spacing(start_log_cyc);
  $display("  sections_mtu_change: %0d starts, largest start spacing %0d cycles", start_count,
           spacing);
  finish_test("sections_mtu_change", ok && start_count > 64 && late_count == 0 && spacing <= 4,
              $sformatf(
              "done %0b, starts %0d, late %0d, largest start spacing %0d cycles",
              ok,
              start_count,
              late_count,
              spacing
              ));
endtask

// Streams 0 to 3 are late from the start. The deadlines of the others rise
// by 20 ns a class while a class of four sections takes 25 ns, so the later
// classes turn late part way. A drop takes the place of a start, so some
// section must leave or be dropped every second cycle.
task automatic test_sections_with_drops();
  bit ok;
  int spacing;
  do_reset(4);
  set_rate(16000);
  for (int s = 0; s < 4; s++) set_deadline(s, 1000 * s);
  for (int s = 4; s < LAYERS; s++) set_deadline(s, 3700 + 20 * (s - 4));
  open_context(0, 4000, time_now(), 0);
  add_short_sections(0, 0, LAYERS - 1, 1);
  // S(n) 3,500 ns before the symbol turns complete
  ctx[0].start_ns <= TIME_W'(time_now() - 3500);
  fill_context(0);
  wait_done(60000, ok);
  spacing = largest_spacing(event_log_cyc);
  $display("  sections_with_drops: %0d starts, %0d late", start_count, late_count);
  finish_test("sections_back_to_back_with_drops",
              ok && start_count + late_count == 64 && late_count >= 16 && start_count > 0 &&
              spacing == 2, $sformatf(
              "done %0b, starts %0d, late %0d, largest spacing of starts and drops %0d cycles",
              ok,
              start_count,
              late_count,
              spacing
              ));
endtask

// Three symbols 550 ns apart, each of 16 streams by four one-PRB sections
// at one PRB per packet, PACER_RATE 625. A symbol takes 532 ns at the pacer
// rate, so every cycle in which the pacer allows a start must have one.
task automatic test_sections_paced_symbols();
  bit ok;
  bit first_drained = 1'b1;
  longint first;
  do_reset(4);
  set_mtu(66);
  paced_charge = charge_of(frame_bytes(1), 24);
  for (int s = 0; s < LAYERS; s++) set_deadline(s, 20000);
  first = time_now() + 200;
  for (int n = 0; n < 3; n++) begin
    open_context(n, 5000 + n, first + 550 * n, n % 2);
    add_short_sections(n, 0, LAYERS - 1, 1);
  end
  for (int n = 0; n < 3; n++) begin
    while (longint'(block_time) < first + 550 * n + 160) @(posedge clk);
    // The third symbol takes the slot of the first
    if (n == 2) begin
      for (int e = 0; e < UL_ENTRIES; e++) if (!entries[0][e].done) first_drained = 1'b0;
      free_context(0);
    end
    fill_context(n);
  end
  wait_done(60000, ok);
  finish_test("sections_paced_symbols",
              ok && first_drained && paced_gaps == 0 && start_count == 192 && late_count == 0,
              $sformatf(
              "done %0b, first drained %0b, %0d cycles the pacer allowed without a start, starts %0d, late %0d",
              ok,
              first_drained,
              paced_gaps,
              start_count,
              late_count
              ));
endtask

task automatic run_tests();
  test_edf_distinct();
  test_edf_equal();
  test_two_symbols_preempt();
  test_two_symbols_tie();
  test_same_symbol_tie();
  test_table_change();
  test_split(9000, "187 88 ", "175 ");
  test_split(1500, "30 30 30 30 30 30 30 30 30 5 ", "30 30 30 30 30 25 ");
  test_mtu_change();
  test_late_drop();
  test_tx_open();
  test_tx_open_raised();
  test_back_to_back(9000);
  test_back_to_back(1500);
  test_back_to_back(66);
  test_line_rate();
  test_pacer_burst(1500, 156);
  test_pacer_burst(9000, 625);
  test_ctx_drop();
  test_reset_mid_traffic();
  for (int i = 0; i < 12; i++) test_random(i);
  test_table_change_short_packets();
  test_table_change_port_busy();
  test_pacer_exact_charge();
  test_sections_one_symbol();
  test_sections_two_symbols();
  test_sections_symbol_change();
  test_sections_overtaken();
  test_sections_overtaken_back_to_back();
  test_sections_mtu_split();
  test_sections_mtu_change();
  test_sections_with_drops();
  test_sections_paced_symbols();
endtask
