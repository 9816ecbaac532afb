// UPLINK STEPS

// Uplink set: carrier, layers, even symbols, transmit addresses of our own
function tb_cfg ul_cfg(int unsigned prbs, int unsigned layers, int unsigned spacing_ns = 8000);
  tb_cfg c;
  c = small_cfg(prbs, layers);
  c.set_even(spacing_ns);
  c.w[W_MAC_DA_LO] = 32'h0A0B_0C0D;
  c.w[W_MAC_DA_HI] = 32'h0000_0102;
  c.w[W_MAC_SA_LO] = 32'h1122_3344;
  c.w[W_MAC_SA_HI] = 32'h0000_5566;
  return c;
endfunction

function void set_deadlines(tb_cfg c, int unsigned ns);
  for (int s = 0; s < 16; s++) c.w[W_UL_DEADLINE+s] = ns;
endfunction

function longint unsigned cfg_max_deadline(tb_cfg c);
  longint unsigned m = 0;
  for (int s = 0; s < 16; s++)
  if (longint'(c.w[W_UL_DEADLINE+s]) > m) m = longint'(c.w[W_UL_DEADLINE+s]);
  return m;
endfunction

// UL descriptor, section id 16 x stream + entry so frames name both
task ul_describe(tb_sym s, int unsigned stream, int unsigned entry, int unsigned start,
                 int unsigned count, int start_cycle = -1);
  if (start_cycle < 0) start_cycle = cycle_at(s.w_ns) + 1;
  send(cplane(3, stream, s.label, 16 * stream + entry, start, count, next_seq(3, stream)),
       start_cycle);
endtask

// Sections of equal size over the whole carrier on every stream below layers
task ul_describe_all(tb_sym s, int unsigned layers, int unsigned sections = 1);
  int unsigned prbs;
  prbs = s.cfg.prbs();
  for (int unsigned l = 0; l < layers; l++)
    for (int unsigned j = 0; j < sections; j++)
      ul_describe(s, l, j, j * prbs / sections, (j + 1) * prbs / sections - j * prbs / sections);
endtask

// Waits until every context of symbol s has expired and the port is idle
task ul_wait_done(tb_sym s, int extra = 300);
  wait_cycle(cycle_at(s.s_ns + cfg_max_deadline(cfg_active)) + extra);
  while (tx_cur != null || !comb_idle()) @(negedge vif.clk);
  wait_cycles(50);
endtask

function int ul_frames_of(int unsigned label, bit killed = 0);
  int n = 0;
  foreach (tx_log[i]) if (tx_log[i].hdr.symbol == 16'(label) && tx_log[i].killed == killed) n++;
  return n;
endfunction

// First offer of the symbol's first frame to the last take of its last, both included
function int ul_drain_of(int unsigned label);
  int first, last;
  first = NEVER;
  last  = -1;
  foreach (tx_log[i]) begin
    if (tx_log[i].hdr.symbol != 16'(label)) continue;
    if (tx_log[i].o_first < first) first = tx_log[i].o_first;
    if (tx_log[i].last_take > last) last = tx_log[i].last_take;
  end
  if (last < 0) return -1;
  return last - first + 1;
endfunction

// Streams and entries of the symbol's frames in the order they left
function string ul_order_of(int unsigned label);
  string text = "";
  foreach (tx_log[i])
  if (tx_log[i].hdr.symbol == 16'(label))
    text = {text, $sformatf(" %0d.%0d", tx_log[i].hdr.stream, tx_log[i].hdr.section % 16)};
  return text;
endfunction

// Drain time of a full symbol under the pacer rules alone, starting with a full
// bucket, each packet after the previous one's last read, tready high
function int pacer_drain_estimate(tb_cfg c, int unsigned layers, int unsigned prbs);
  longint rate, overhead, cap, level;
  int unsigned counts[$];
  int t, last_start, last_beats, first_start, n;
  rate = longint'(c.w[W_PACER_RATE][15:0]);
  overhead = longint'(c.w[W_PACER_OVERHEAD][7:0]);
  cap = 16 * (32 + 48 * longint'(c.max_pkt_prbs()) + overhead);
  for (int l = 0; l < int'(layers); l++)
  for (int unsigned p = 0; p < prbs; p += c.max_pkt_prbs())
  counts.push_back(prbs - p > c.max_pkt_prbs() ? c.max_pkt_prbs() : prbs - p);
  level = cap;
  last_start = -NEVER;
  last_beats = 0;
  first_start = 0;
  n = 0;
  for (t = 0; n < counts.size(); t++) begin
    longint charge;
    charge = 16 * (32 + 48 * longint'(counts[n]) + overhead);
    if (level + rate >= charge && t >= last_start + last_beats) begin
      level = level + rate - charge;
      if (n == 0) first_start = t;
      last_start = t;
      last_beats = (32 + 48 * counts[n] + 63) / 64;
      n++;
    end else begin
      level = level + rate;
    end
    if (level > cap) level = cap;
  end
  return last_start + last_beats - first_start;
endfunction

// Waits for the first beat of the next UL frame, lets some beats go, then stalls the port
task ul_stall_first_frame(int beats_taken = 10);
  int seen;
  seen = tx_log.size();
  while (tx_cur == null && tx_log.size() == seen) @(negedge vif.clk);
  wait_cycles(beats_taken);
  tready_hold = 1;
endtask

// UPLINK TESTS

// A full symbol of 16 layers by 275 PRBs, and its drain time
task t_ul_full(int unsigned mtu);
  tb_cfg c;
  tb_sym s;
  int drain, packets, idle;
  c = ul_cfg(275, 16, 20000);
  idle = 0;
  c.w[W_RX_EARLY] = 15000;
  c.w[W_MTU] = mtu;
  c.w[W_PACER_RATE] = 625;
  set_deadlines(c, 40000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe_all(s, 16);
  comb_send(s, cycle_at(s.s_ns) + 8);
  ul_wait_done(s);
  drain   = ul_drain_of(s.label);
  packets = 16 * ((275 + c.max_pkt_prbs() - 1) / c.max_pkt_prbs());
  for (int i = 1; i < tx_log.size(); i++) idle += tx_log[i].o_first - tx_log[i-1].last_take - 1;
  $display("FIGURE ul_drain_mtu%0d %0d", mtu, drain);
  $display(
      "INFO %s %0d packets in %0d cycles with %0d idle cycles between them, target at most 5677",
      test_name, packets, drain, idle);
  $display("INFO %s the pacer rules alone give %0d cycles", test_name, pacer_drain_estimate(c, 16,
                                                                                            275));
  if (drain < 0 || drain > 5677)
    bench_error($sformatf("full UL symbol drained in %0d cycles, target at most 5677", drain));
  read_counters();
  expect_counter(C_UL_PACKETS, packets);
  expect_counter(C_UL_BYTES, 211200 + 32 * packets);
  expect_counter(C_UL_LATE, 0);
endtask

// Traffic, an idle gap that fills the bucket, then a burst
task t_ul_pacer(int unsigned mtu);
  tb_cfg c;
  tb_sym s;
  c = ul_cfg(100, 8, 8000);
  c.w[W_MTU] = mtu;
  c.w[W_PACER_RATE] = 625;
  set_deadlines(c, 20000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 7; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    // symbols 2 to 4 stay idle
    if (n < 2 || n > 4) begin
      ul_describe_all(s, 8, n == 6 ? 3 : 1);
      comb_send(s, cycle_at(s.s_ns) + 8);
    end
    if (n < 6) s = sym_after(s);
  end
  ul_wait_done(s);
  read_counters();
  expect_counter(C_UL_LATE, 0);
  // the check must meet full windows to mean anything
  if (pw_worst_permille < 700)
    bench_error($sformatf("fullest pacer window only %0d per mille of the limit", pw_worst_permille
                ));
endtask

// Classes of one symbol leave in deadline order, entries in index order
task ul_edf_one(int unsigned deadline_step, string expected, int unsigned tx_open = 0);
  tb_cfg c;
  tb_sym s, first;
  tb_sym check [2];
  string order;
  c = ul_cfg(24, 4, 12000);
  c.w[W_PACER_RATE] = 100;
  for (int l = 0; l < 16; l++) c.w[W_UL_DEADLINE+l] = 30000 - deadline_step * (l < 4 ? l : 3);
  c.w[W_UL_TX_OPEN] = tx_open;
  tready_mode = TREADY_HIGH;
  bring_up(c);
  first = sym(enable_q, enable_i);
  s = first;
  for (int n = 0; n < 2; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    ul_describe_all(s, 4, 2);
    comb_send(s, cycle_at(s.s_ns) + 8);
    if (n == 0) s = sym_after(s);
  end
  ul_wait_done(s);
  check[0] = first;
  check[1] = s;
  foreach (check[n]) begin
    order = ul_order_of(check[n].label);
    if (order != expected)
      bench_error($sformatf(
                  "symbol %0d left in order%s, expected%s", check[n].label, order, expected));
  end
  // no frame before S + UL_TX_OPEN, and the first one soon after
  foreach (tx_log[i]) begin
    tb_sym x;
    x = (tx_log[i].hdr.symbol == 16'(first.label)) ? first : s;
    if (tx_log[i].o_first < cycle_at(x.s_ns + tx_open) + int'(UL_START_LAT))
      bench_error($sformatf(
                  "frame of symbol %0d offered in cycle %0d, before S + UL_TX_OPEN",
                  x.label,
                  tx_log[i].o_first
                  ));
  end
  read_counters();
  expect_counter(C_UL_PACKETS, 16);
endtask

task t_ul_edf_distinct();
  ul_edf_one(5000, " 3.0 3.1 2.0 2.1 1.0 1.1 0.0 0.1");
endtask

task t_ul_edf_equal();
  ul_edf_one(0, " 0.0 0.1 1.0 1.1 2.0 2.1 3.0 3.1", 1500);
endtask

// Two pending symbols: stream 0 of the newer one has an earlier deadline
// than streams 1 to 3 of the older one
task t_ul_edf_two_pending();
  tb_cfg c;
  tb_sym s0, s1;
  int last_old, first_new;
  c = ul_cfg(24, 4, 8000);
  c.w[W_MTU] = 18 + 48 * 6;
  c.w[W_PACER_RATE] = 36;
  c.w[W_UL_DEADLINE] = 9000;
  for (int l = 1; l < 16; l++) c.w[W_UL_DEADLINE+l] = 20000;
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s0 = sym(enable_q, enable_i);
  s1 = sym_after(s0);
  wait_cycle(cycle_at(s0.w_ns) - 4);
  ul_describe_all(s0, 4, 4);
  wait_cycle(cycle_at(s1.w_ns) - 4);
  ul_describe_all(s1, 4, 4);
  comb_send(s0, cycle_at(s0.s_ns) + 1500);
  comb_send(s1, cycle_at(s1.s_ns) + 10);
  ul_wait_done(s1);
  last_old  = -1;
  first_new = NEVER;
  foreach (tx_log[i]) begin
    if (tx_log[i].hdr.symbol == 16'(s0.label)) last_old = i;
    if (tx_log[i].hdr.symbol == 16'(s1.label) && first_new == NEVER) first_new = i;
  end
  $display("INFO %s order of %0d:%s", test_name, s0.label, ul_order_of(s0.label));
  $display("INFO %s order of %0d:%s", test_name, s1.label, ul_order_of(s1.label));
  if (!(first_new < last_old))
    bench_error("stream 0 of the newer symbol did not overtake the older symbol's later streams");
  read_counters();
  expect_counter(C_UL_PACKETS, 32);
  expect_counter(C_UL_LATE, 0);
endtask

// Deadline table reversed by a commit while symbols drain
task t_ul_edf_commit();
  tb_cfg c, c2;
  tb_sym s, first, last;
  c = ul_cfg(24, 4, 8000);
  c.w[W_MTU] = 18 + 48 * 6;
  c.w[W_PACER_RATE] = 100;
  for (int l = 0; l < 16; l++) c.w[W_UL_DEADLINE+l] = 10000 + 400 * l;
  c2 = c.copy();
  for (int l = 0; l < 16; l++) c2.w[W_UL_DEADLINE+l] = 16000 - 400 * l;
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  first = s;
  fork
    begin
      for (int n = 0; n < 12; n++) begin
        wait_cycle(cycle_at(s.w_ns) - 4);
        ul_describe_all(s, 4, 4);
        comb_send(s, cycle_at(s.s_ns) + 8);
        last = s;
        s = sym_after(s);
      end
    end
    begin
      wait_cycle(cycle_at(first.s_ns) + 4 * 2560);
      commit_ok(c2);
    end
  join
  ul_wait_done(last);
  $display("INFO %s first symbol%s", test_name, ul_order_of(first.label));
  $display("INFO %s last symbol%s", test_name, ul_order_of(last.label));
  if (tx_log.size() == 0 || ul_order_of(
          first.label
      ).substr(
          0, 3
      ) != " 0.0" || ul_order_of(
          last.label
      ).substr(
          0, 3
      ) != " 3.0")
    bench_error("the deadline table change did not reverse the stream order");
  read_counters();
  expect_counter(C_UL_LATE, 0);
endtask

// A 275-PRB section split at the MTU's packet limit
task t_ul_split(int unsigned mtu);
  tb_cfg c;
  tb_sym s;
  string got, want;
  int unsigned mpp, p;
  c = full_cfg(2);
  c.w[W_MTU] = mtu;
  set_deadlines(c, 30000);
  tready_mode = TREADY_RANDOM;
  tready_pct  = 80;
  bring_up(c);
  mpp = c.max_pkt_prbs();
  s   = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe_all(s, 2);
  comb_send(s, cycle_at(s.s_ns) + 8);
  ul_wait_done(s);
  want = "";
  p = 0;
  while (p < 275) begin
    int unsigned n = (275 - p > mpp) ? mpp : 275 - p;
    want = {want, $sformatf(" %0d+%0d", p, n)};
    p += n;
  end
  got = "";
  foreach (tx_log[i])
    if (tx_log[i].hdr.stream == 0)
      got = {got, $sformatf(" %0d+%0d", tx_log[i].hdr.start_prb, tx_log[i].hdr.prb_count)};
  if (got != want) bench_error($sformatf("stream 0 packets%s, expected%s", got, want));
  read_counters();
  expect_counter(C_UL_PACKETS, 2 * ((275 + mpp - 1) / mpp));
endtask

// Sections ending mid-row in PRB 274, starting mid-row, and one PRB at 274
task t_ul_prb274_midrow();
  tb_cfg c;
  tb_sym s;
  c = full_cfg(4);
  set_deadlines(c, 30000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe(s, 0, 0, 270, 5);
  ul_describe(s, 0, 1, 0, 3);
  ul_describe(s, 1, 0, 274, 1);
  ul_describe(s, 2, 0, 137, 138);
  ul_describe(s, 3, 2, 1, 273);
  ul_describe(s, 3, 3, 273, 2);
  comb_send(s, cycle_at(s.s_ns) + 8);
  ul_wait_done(s);
  read_counters();
  expect_counter(C_UL_PACKETS, 7);
endtask

// The combiner starts n + 2 while a frame of n waits on a stalled port
task t_ul_overrun_killed();
  tb_cfg c;
  tb_sym s [3];
  c = ul_cfg(100, 4, 8000);
  set_deadlines(c, 25000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s[0] = sym(enable_q, enable_i);
  s[1] = sym_after(s[0]);
  s[2] = sym_after(s[1]);
  for (int n = 0; n < 3; n++) begin
    wait_cycle(cycle_at(s[n].w_ns) - 4);
    ul_describe_all(s[n], 4);
    comb_send(s[n], cycle_at(s[n].s_ns) + 8);
    if (n == 0)
      fork
        ul_stall_first_frame(10);
      join_none
  end
  wait_cycle(cycle_at(s[2].s_ns) + 8 + 1200 + 100);
  tready_hold = 0;
  ul_wait_done(s[2]);
  if (ul_frames_of(s[0].label, 1) != 1 || ul_frames_of(s[0].label, 0) != 0)
    bench_error("the frame on the wire at the overrun did not end killed");
  read_counters();
  expect_counter(C_UL_KILLED, 1);
  expect_counter(C_UL_OVERRUN, 3);
  expect_counter(C_UL_PACKETS, 8);
  expect_counter(C_UL_LATE, 0);
  expect_counter(C_UL_INCOMPLETE, 0);
endtask

// Descriptors for five symbols the combiner never sends, then traffic that must drain
task t_ul_expiry();
  tb_cfg c;
  tb_sym s;
  c = ul_cfg(16, 4, 8000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 7; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    ul_describe_all(s, 4);
    if (n >= 5) comb_send(s, cycle_at(s.s_ns) + 8);
    if (n < 6) s = sym_after(s);
  end
  ul_wait_done(s);
  read_counters();
  expect_counter(C_UL_LATE, 20);
  expect_counter(C_UL_PACKETS, 8);
endtask

// The second section of a class cannot finish by the deadline, the third can
task t_ul_deadline_late();
  tb_cfg c;
  tb_sym s;
  int last_column;
  c = full_cfg(1);
  set_deadlines(c, 10000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe(s, 0, 0, 0, 130);
  ul_describe(s, 0, 1, 130, 130);
  ul_describe(s, 0, 2, 260, 1);
  // the last column lands 600 ns before the deadline
  last_column = cycle_at(s.s_ns + 10000 - 600);
  comb_send(s, last_column - 3299);
  ul_wait_done(s);
  $display("INFO %s order%s", test_name, ul_order_of(s.label));
  if (ul_order_of(s.label) != " 0.0 0.2") bench_error("expected sections 0 and 2 only");
  read_counters();
  expect_counter(C_UL_LATE, 1);
  expect_counter(C_UL_PACKETS, 2);
endtask

// Short, long and unfinished combiner symbols
task t_ul_short_long();
  tb_cfg c;
  tb_sym s [4];
  c = ul_cfg(16, 4, 8000);
  tready_mode = TREADY_RANDOM;
  tready_pct = 70;
  bring_up(c);
  s[0] = sym(enable_q, enable_i);
  for (int n = 1; n < 4; n++) s[n] = sym_after(s[n-1]);
  for (int n = 0; n < 4; n++) begin
    wait_cycle(cycle_at(s[n].w_ns) - 4);
    ul_describe_all(s[n], 4);
    case (n)
      0: comb_send(s[n], cycle_at(s[n].s_ns) + 8, 100);
      2: comb_send(s[n], cycle_at(s[n].s_ns) + 8, 192 + 5);
      3: comb_send(s[n], cycle_at(s[n].s_ns) + 8, 50);
      default: comb_send(s[n], cycle_at(s[n].s_ns) + 8);
    endcase
  end
  ul_wait_done(s[3]);
  read_counters();
  expect_counter(C_UL_INCOMPLETE, 3);
  expect_counter(C_UL_LATE, 4);
  expect_counter(C_UL_PACKETS, 8);
  expect_counter(C_UL_OVERRUN, 0);
endtask

// Combiner symbols without a live context, and UL descriptors that are refused
task t_ul_no_context();
  tb_cfg c;
  tb_sym s [7];
  c = ul_cfg(16, 4, 8000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s[0] = sym(enable_q, enable_i);
  for (int n = 1; n < 7; n++) s[n] = sym_after(s[n-1]);
  // normal symbol, and a second descriptor for one of its entries
  wait_cycle(cycle_at(s[0].w_ns) - 4);
  ul_describe_all(s[0], 4);
  ul_describe(s[0], 2, 0, 3, 4);
  comb_send(s[0], cycle_at(s[0].s_ns) + 8);
  // a symbol number never scheduled
  begin
    comb_job j = new();
    j.label = s[0].label ^ 16'h5555;
    j.start_cycle = cycle_at(s[1].s_ns) + 8;
    j.beats = 192;
    j.first = 1;
    comb_q.push_back(j);
  end
  // the first symbol again after it drained
  comb_send(s[0], cycle_at(s[2].s_ns) + 8);
  // a symbol whose window has not opened yet
  comb_send(s[6], cycle_at(s[3].s_ns) + 8);
  // a symbol sent inside its window keeps a descriptor stored after it completed
  wait_cycle(cycle_at(s[3].w_ns) - 4);
  ul_describe(s[3], 0, 0, 0, 16);
  comb_send(s[3], cycle_at(s[3].w_ns) + 50);
  comb_q.sort(j) with (j.start_cycle);
  ul_describe(s[3], 1, 0, 4, 8, cycle_at(s[3].w_ns) + 400);
  // one sent inside its window without descriptors drains at once, so a
  // descriptor after it is refused
  wait_cycle(cycle_at(s[4].w_ns) - 4);
  comb_send(s[4], cycle_at(s[4].w_ns) + 50);
  ul_describe(s[4], 1, 0, 0, 16, cycle_at(s[4].w_ns) + 400);
  wait_cycle(cycle_at(s[5].w_ns) - 4);
  ul_describe_all(s[5], 4);
  comb_send(s[5], cycle_at(s[5].s_ns) + 8);
  ul_wait_done(s[5]);
  read_counters();
  expect_counter(C_UL_INCOMPLETE, 3);
  expect_counter(C_UL_PACKETS, 10);
  expect_counter(C_RX_CONFLICT, 2);
  if (ul_frames_of(s[3].label) != 2)
    bench_error("the descriptor stored after completion was not sent");
endtask

// Layer count 4 to 8 to 2 under UL traffic
tb_cfg ul_safe;

function tb_cfg ul_cfg_of_slot(longint unsigned q);
  tb_cfg cfg;
  cfg = null;
  if (model.commit_pending && ul_safe != null) return ul_safe;
  for (int e = 0; e < model.epoch_slot_q.size(); e++)
  if (model.epoch_slot_q[e] <= q) cfg = model.epoch_cfg_q[e];
  return cfg;
endfunction

task t_ul_layers_change();
  tb_cfg c4, c8, c2;
  tb_sym s, last;
  bit stop;
  c4 = ul_cfg(16, 4, 4800);
  c8 = ul_cfg(16, 8, 4800);
  c2 = ul_cfg(16, 2, 4800);
  tready_mode = TREADY_RANDOM;
  tready_pct = 90;
  bring_up(c4);
  s = sym(enable_q, enable_i);
  stop = 0;
  fork
    begin
      while (!stop) begin
        tb_cfg cfg;
        wait_cycle(cycle_at(s.w_ns) - 4);
        cfg = ul_cfg_of_slot(s.q);
        s   = sym(s.q, s.i, cfg);
        ul_describe_all(s, cfg.layers());
        comb_send(s, cycle_at(s.s_ns) + 8);
        last = s;
        s = sym_after(s, cfg);
      end
    end
    begin
      wait_cycles(20000);
      ul_safe = c2;
      commit_ok(c8);
      wait_cycles(20000);
      commit_ok(c2);
      wait_cycles(20000);
      stop = 1;
    end
  join
  ul_safe = null;
  ul_wait_done(last);
  read_counters();
  expect_counter(C_UL_LATE, 0);
  expect_counter(C_UL_INCOMPLETE, 0);
endtask

// A time step with a frame on the stalled port and a symbol filling. The
// port stalls after ten beats of the first frame, or on its first beat.
task t_ul_step_midframe(bit on_first = 0);
  tb_cfg c;
  tb_sym s, n2;
  int cs;
  c = ul_cfg(100, 4, 8000);
  set_deadlines(c, 25000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe_all(s, 4);
  comb_send(s, cycle_at(s.s_ns) + 8);
  if (on_first) begin
    stall_on = 1;
    stall_len = 1 << 20;
    stall_times = 1;
  end else begin
    fork
      ul_stall_first_frame(10);
    join_none
  end
  s = sym_after(s);
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe_all(s, 4);
  comb_send(s, cycle_at(s.s_ns) + 8);
  // the step comes while the second symbol fills
  cs = cycle_at(s.s_ns) + 8 + 300 - int'(TIME_LATENCY);
  n2 = sym(s.q + 40, 3);
  wait_cycle(cs - 2);
  timeline_step(cs, n2.w_ns - HOLDOFF_NS - 2);
  wait_cycles(100);
  if (on_first && stall_seen_cycle < 0) bench_error("the first beat was never held");
  tready_hold = 0;
  stall_left = 0;
  s = n2;
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe_all(s, 4);
  comb_send(s, cycle_at(s.s_ns) + 8);
  ul_wait_done(s);
  if (tx_log.size() == 0 || !tx_log[0].killed)
    bench_error("the frame on the wire at the step did not end killed");
  read_counters();
  expect_counter(C_UL_KILLED, 1);
  expect_counter(C_UL_INCOMPLETE, 1);
  expect_counter(C_UL_PACKETS, 4);
  // every section of both symbols but the one on the wire
  expect_counter(C_UL_LATE, 2 * 4 - 1);
  expect_counter(C_TIME_STEPS, 1);
endtask

// Reset with traffic on both directions, then a combiner beat, a MAC frame
// and an APB access in the first cycle after reset
task t_ul_reset_both();
  tb_cfg c;
  tb_sym s;
  logic [31:0] v;
  c = ul_cfg(32, 4, 8000);
  set_deadlines(c, 20000);
  tready_mode = TREADY_RANDOM;
  tready_pct  = 60;
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 3; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    send_symbol(s);
    ul_describe_all(s, 4, 2);
    comb_send(s, cycle_at(s.s_ns) + 8);
    if (n < 2) s = sym_after(s);
  end
  // UL frames leave and the combiner is mid-symbol
  wait_cycle(cycle_at(s.s_ns) + 8 + 200);
  send(cplane(2, 0, s.label, 0, 0, 32, next_seq(2, 0)), vif.cyc + 1);
  send(uplane(0, s.label, 0, 0, 32, next_seq(1, 0)), vif.cyc + 1);
  wait_cycles(6);
  tx_queue.delete();
  comb_q.delete();
  comb_cur = null;
  apply_reset(3);
  begin
    comb_job j = new();
    j.label = s.label;
    j.start_cycle = rst_release;
    j.exact = 1;
    j.beats = 20;
    j.first = 1;
    comb_q.push_back(j);
  end
  // the held beat of the cut frame is taken first, then this descriptor
  send(cplane(3, 0, s.label, 0, 0, 4, 0), rst_release);
  wait_cycle(rst_release - 1);
  reg_read(A_ID, v);
  read_counters();
  wait_ready();
  commit_ok(c);
  enable_schedule();
  s = sym(enable_q, enable_i);
  void'(next_seq(3, 0));
  for (int n = 0; n < 3; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    send_symbol(s);
    ul_describe_all(s, 4, 2);
    comb_send(s, cycle_at(s.s_ns) + 8);
    if (n < 2) s = sym_after(s);
  end
  ul_wait_done(s);
  wait_played(s);
  read_counters();
  expect_counter(C_UL_PACKETS, 24);
  expect_counter(C_UL_INCOMPLETE, 1);
endtask

// Each symbol's only sections hold the last column, so the first frame after
// completion reads the column that arrived last
task t_ul_last_column();
  tb_cfg c;
  tb_sym s;
  c = ul_cfg(16, 4, 8000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 6; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    for (int l = 0; l < 4; l++) ul_describe(s, l, 0, 15, 1);
    comb_send(s, cycle_at(s.s_ns) + 8);
    if (n < 5) s = sym_after(s);
  end
  ul_wait_done(s);
  read_counters();
  expect_counter(C_UL_PACKETS, 24);
endtask

// A frame waits on a stalled port, its context expires and a later symbol
// refills the slot before the frame's next read
task t_ul_release_under_stalled_frame();
  tb_cfg c;
  tb_sym s [3];
  c = ul_cfg(100, 4, 8000);
  set_deadlines(c, 12000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s[0] = sym(enable_q, enable_i);
  s[1] = sym_after(s[0]);
  s[2] = sym_after(s[1]);
  wait_cycle(cycle_at(s[0].w_ns) - 4);
  ul_describe(s[0], 0, 0, 0, 100);
  comb_send(s[0], cycle_at(s[0].s_ns) + 8);
  comb_send(s[1], cycle_at(s[1].s_ns) + 8);
  comb_send(s[2], cycle_at(s[2].s_ns) + 8);
  ul_stall_first_frame(10);
  wait_cycle(cycle_at(s[2].w_ns) - 4);
  ul_describe(s[2], 0, 0, 0, 100);
  wait_cycle(cycle_at(s[2].s_ns) + 8 + 1200 + 100);
  tready_hold = 0;
  ul_wait_done(s[2]);
  if (ul_frames_of(s[0].label, 1) != 1) bench_error("the stalled frame did not end killed");
  read_counters();
  expect_counter(C_UL_KILLED, 1);
  expect_counter(C_UL_PACKETS, 1);
  expect_counter(C_UL_LATE, 0);
  expect_counter(C_UL_OVERRUN, 0);
endtask

// Random UL traffic with random or bursty tready
task t_ul_random();
  tb_cfg c;
  tb_sym s, last;
  int unsigned prbs, layers, mtus[4] = '{114, 306, 1500, 9000};
  prbs   = $urandom_range(8, 48);
  layers = $urandom_range(1, 16);
  do begin
    c = ul_cfg(prbs, layers, 8000);
    c.w[W_MTU] = mtus[$urandom_range(0, 3)];
    c.w[W_PACER_RATE] = $urandom_range(100, 625);
    c.w[W_UL_TX_OPEN] = $urandom_range(0, 3) == 0 ? $urandom_range(0, 2000) : 0;
    for (int l = 0; l < 16; l++) c.w[W_UL_DEADLINE+l] = $urandom_range(4000, 20000);
  end while (c.check_code() != 0);
  if ($urandom_range(1)) begin
    tready_mode = TREADY_BURSTY;
  end else begin
    tready_mode = TREADY_RANDOM;
    tready_pct  = $urandom_range(30, 95);
  end
  // the stall variant also holds the port on the first or last beat of every frame
  if (test_name.substr(0, 18) == "top_ul_random_stall") begin
    stall_on = $urandom_range(1, 2);
    stall_len = $urandom_range(1, 120);
    stall_times = 1 << 30;
  end
  $display("INFO %s carrier %0d PRBs, %0d layers, MTU %0d, pacer %0d, tready %s %0d, stall on %0d for %0d",
           test_name, prbs, layers, c.mtu(), c.w[W_PACER_RATE], tready_mode.name(), tready_pct,
           stall_on, stall_len);
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 14; n++) begin
    int kind, cw;
    wait_cycle(cycle_at(s.w_ns) - 4);
    cw = cycle_at(s.w_ns) + 1;
    for (int l = 0; l < int'(layers); l++) begin
      int unsigned sections = $urandom_range(0, 4);
      for (int j = 0; j < int'(sections); j++) begin
        int unsigned st, cnt;
        st  = $urandom_range(0, prbs - 1);
        cnt = $urandom_range(1, prbs - st);
        ul_describe(s, l, j, st, cnt, cw);
      end
    end
    kind = $urandom_range(0, 99);
    if (kind < 75) comb_send(s, cycle_at(s.s_ns) + $urandom_range(0, 400));
    else if (kind < 82) comb_send(s, cycle_at(s.s_ns) + 8, $urandom_range(1, 12 * prbs - 1));
    else if (kind < 89) comb_send(s, cycle_at(s.s_ns) + 8, 12 * prbs + $urandom_range(1, 20));
    else if (kind < 95) begin
      comb_job j = new();
      j.label = (s.label + 16'h4000) & 16'hFFFF;
      j.start_cycle = cycle_at(s.s_ns) + 8;
      j.beats = 12 * prbs;
      j.first = 1;
      comb_q.push_back(j);
    end
    // now and then the MAC stalls long enough for overruns and expiries
    if ($urandom_range(0, 99) < 15) begin
      int unsigned hold_at, hold_for;
      hold_at  = $urandom_range(0, 2000);
      hold_for = $urandom_range(1500, 5000);
      fork
        begin
          wait_cycles(hold_at);
          tready_hold = 1;
          if (ul.trace) $display("UL TRACE cycle %0d MAC holds tready low", vif.cyc);
          wait_cycles(hold_for);
          tready_hold = 0;
          if (ul.trace) $display("UL TRACE cycle %0d MAC releases tready", vif.cyc);
        end
      join_none
    end
    last = s;
    s = sym_after(s);
  end
  ul_wait_done(last);
  tready_hold = 0;
  tready_mode = TREADY_HIGH;
  stall_times = 0;
  wait_cycles(2000);
  read_counters();
endtask

// BACKPRESSURE TESTS

// A stall from beat 10 of the first frame past the deadline of the next
// class. No packet starts while more than 8 beats of earlier frames wait, so
// the next class can only start after the stall, too late, and counts late.
task t_ul_stall_deadline();
  tb_cfg c;
  tb_sym s;
  c = ul_cfg(100, 4, 10000);
  c.w[W_UL_DEADLINE] = 9000;
  c.w[W_UL_DEADLINE+1] = 9000;
  for (int l = 2; l < 16; l++) c.w[W_UL_DEADLINE+l] = 30000;
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe_all(s, 4);
  comb_send(s, cycle_at(s.s_ns) + 8);
  ul_stall_first_frame(10);
  hold_until = cycle_at(s.s_ns + 14000);
  ul_wait_done(s);
  $display("INFO %s order%s", test_name, ul_order_of(s.label));
  if (ul_order_of(s.label) != " 0.0 2.0 3.0")
    bench_error($sformatf("frames left in order%s, expected 0.0 2.0 3.0", ul_order_of(s.label)));
  read_counters();
  expect_counter(C_UL_PACKETS, 3);
  expect_counter(C_UL_LATE, 1);
  expect_counter(C_UL_KILLED, 0);
endtask

// Two symbols of split sections, the port stalled on the first or the last
// beat of every frame. The model follows the pacer through every start.
task t_ul_stall_on_beat(int on, int unsigned rate);
  tb_cfg c;
  tb_sym s, last;
  c = ul_cfg(48, 4, 10000);
  c.w[W_MTU] = 18 + 48 * 10;
  c.w[W_PACER_RATE] = rate;
  set_deadlines(c, 30000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  stall_on = on;
  // stalls shorter than the bucket's refill, and frames of exactly 8 beats,
  // so each start waits on the bucket and may fall inside a stall
  stall_len = on == 1 ? 30 : 20;
  stall_times = 1000;
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 2; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    ul_describe_all(s, 4, 2);
    comb_send(s, cycle_at(s.s_ns) + 8);
    last = s;
    s = sym_after(s);
  end
  ul_wait_done(last);
  stall_times = 0;
  read_counters();
  // 24 PRBs a section, 10 a packet
  expect_counter(C_UL_PACKETS, 2 * 8 * 3);
  expect_counter(C_UL_LATE, 0);
  expect_counter(C_UL_KILLED, 0);
endtask

// Reset while a frame waits on the held port and more sections are pending.
// After reset the frame is gone, each stream's sequence starts at 0 and the
// bucket is empty.
task t_ul_reset_under_stall();
  tb_cfg c;
  tb_sym s;
  c = ul_cfg(48, 4, 10000);
  c.w[W_PACER_RATE] = 300;
  set_deadlines(c, 30000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe_all(s, 4, 2);
  comb_send(s, cycle_at(s.s_ns) + 8);
  ul_stall_first_frame(3);
  wait_cycles(500);
  tx_queue.delete();
  comb_q.delete();
  comb_cur = null;
  apply_reset(3);
  tready_hold = 0;
  wait_ready();
  commit_ok(c);
  enable_schedule();
  s = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe_all(s, 4, 2);
  comb_send(s, cycle_at(s.s_ns) + 8);
  ul_wait_done(s);
  read_counters();
  expect_counter(C_UL_PACKETS, 8);
  expect_counter(C_UL_KILLED, 0);
  expect_counter(C_UL_LATE, 0);
  foreach (tx_log[i])
  if (tx_log[i].hdr.symbol == 16'(s.label) && tx_log[i].hdr.seq > 1)
    bench_error($sformatf("stream %0d frame after reset has sequence %0d", tx_log[i].hdr.stream,
                          tx_log[i].hdr.seq));
endtask

// UL_LATE, UL_INCOMPLETE and UL_OVERRUN raise their IRQ_STATUS bits, which
// drive irq_o when enabled and clear on a write of 1
task ul_expect_irq(logic [31:0] want, string when);
  logic [31:0] v;
  reg_read(A_IRQ_STATUS, v);
  if ((v & 32'h38) !== want)
    bench_error($sformatf("IRQ_STATUS 0x%0x %s, expected UL bits 0x%0x", v, when, want));
  if (vif.irq_o !== |(want & irq_enable_shadow))
    bench_error($sformatf("irq_o %0b %s with UL bits 0x%0x", vif.irq_o, when, want));
endtask

task t_ul_irq_bits();
  tb_cfg c;
  tb_sym s [5];
  c = ul_cfg(100, 4, 10000);
  set_deadlines(c, 25000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  wr(A_IRQ_STATUS, 32'h3F);
  wr(A_IRQ_ENABLE, 32'h38);
  ul_expect_irq(0, "before any UL event");
  s[0] = sym(enable_q, enable_i);
  for (int n = 1; n < 5; n++) s[n] = sym_after(s[n-1]);

  // symbol 0 expires without data, symbol 1 is cut short by the first beat
  // of symbol 2, and symbol 4 overruns symbol 2, whose first frame waits on
  // the held port
  ul_describe(s[0], 0, 0, 0, 8);
  ul_describe(s[1], 0, 0, 0, 8);
  for (int n = 2; n < 5; n++) ul_describe_all(s[n], 4);
  comb_send(s[1], cycle_at(s[1].s_ns) + 8, 100);
  for (int n = 2; n < 5; n++) comb_send(s[n], cycle_at(s[n].s_ns) + 8);
  fork
    ul_stall_first_frame(10);
  join_none

  wait_cycle(cycle_at(s[1].s_ns) + 8 + 200);
  ul_expect_irq(0, "while the short symbol fills");
  wait_cycle(cycle_at(s[2].s_ns) + 8 + 40);
  ul_expect_irq(32'h20, "after the short symbol ended");
  wr(A_IRQ_STATUS, 32'h20);
  ul_expect_irq(0, "after clearing UL_INCOMPLETE");

  wait_cycle(cycle_at(s[0].s_ns + 25000) - 30);
  ul_expect_irq(0, "before the expiry");
  wait_cycle(cycle_at(s[0].s_ns + 25000) + 40);
  ul_expect_irq(32'h08, "after the expiry");
  wr(A_IRQ_STATUS, 32'h08);

  wait_cycle(cycle_at(s[4].s_ns) - 30);
  ul_expect_irq(0, "before the overrun");
  wait_cycle(cycle_at(s[4].s_ns) + 8 + 40);
  ul_expect_irq(32'h10, "after the overrun");
  wr(A_IRQ_ENABLE, 32'h08);
  ul_expect_irq(32'h10, "with only UL_LATE enabled");
  wr(A_IRQ_STATUS, 32'h10);
  ul_expect_irq(0, "after clearing UL_OVERRUN");
  tready_hold = 0;
  ul_wait_done(s[4]);
  read_counters();
  expect_counter(C_UL_INCOMPLETE, 1);
  expect_counter(C_UL_LATE, 1);
  expect_counter(C_UL_OVERRUN, 3);
  expect_counter(C_UL_KILLED, 1);
  expect_counter(C_UL_PACKETS, 8);
endtask

// A clearing write of UL_PACKETS and UL_BYTES d cycles after the cycle X in
// which a frame's last beat is taken. The take cycle is fixed by releasing a
// held port in a known cycle. The frame counts in X, so a write in X or
// before keeps the count and one in X + 1 or later clears it.
task t_ul_counter_clear_at_take();
  tb_cfg c;
  tb_sym s;
  int offsets[5] = '{-2, -1, 0, 1, 2};
  c = ul_cfg(8, 1, 10000);
  set_deadlines(c, 30000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  foreach (offsets[n]) begin
    int x, access, d;
    logic [31:0] v, b;
    d = offsets[n];
    wait_cycle(cycle_at(s.w_ns) - 4);
    ul_describe(s, 0, 0, 2, 4);
    comb_send(s, cycle_at(s.s_ns) + 8);
    tready_hold = 1;
    while (vif.m_axis_tvalid_o !== 1'b1) @(negedge vif.clk);
    // four beats from the release, the last taken in x
    hold_until = vif.cyc + 20;
    x = hold_until + 3;
    wait_cycle(x + d - 2);
    reg_write(A_COUNTER + 4 * C_UL_PACKETS, 0, 4'hF, access);
    if (access != x + d)
      bench_error($sformatf("clearing write landed in cycle %0d, meant for %0d", access, x + d));
    wait_cycles(40);
    reg_read(A_COUNTER + 4 * C_UL_PACKETS, v);
    $display("INFO %s clear %0d cycles after the last take: UL_PACKETS reads %0d", test_name, d,
             v);
    if (d <= 0 && v !== 1) bench_error($sformatf("clear %0d cycles after the last take lost the frame's count", d));
    if (d >= 1 && v !== 0) bench_error($sformatf("clear %0d cycles after the last take kept the frame's count", d));
    reg_read(A_COUNTER + 4 * C_UL_BYTES, b);
    if (b !== 224) bench_error($sformatf("UL_BYTES reads %0d, expected 224", b));
    wr(A_COUNTER + 4 * C_UL_PACKETS, 0);
    wr(A_COUNTER + 4 * C_UL_BYTES, 0);
    s = sym_after(s);
  end
  ul_wait_done(s);
endtask

// The last beat of a frame waits on the stalled port while its context is
// released by expiry or by an overrun. Its reads reached the banks long
// before, so it must end good. The next section either started and is
// killed, or never started and counts late or overrun.
task t_ul_release_on_held_last_beat(bit by_overrun);
  tb_cfg c;
  tb_sym s [3];
  int dropped;
  c = ul_cfg(100, 4, 10000);
  set_deadlines(c, by_overrun ? 30000 : 12000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s[0] = sym(enable_q, enable_i);
  s[1] = sym_after(s[0]);
  s[2] = sym_after(s[1]);
  ul_describe(s[0], 0, 0, 0, 100);
  ul_describe(s[0], 1, 0, 0, 100);
  comb_send(s[0], cycle_at(s[0].s_ns) + 8);
  if (by_overrun) begin
    comb_send(s[1], cycle_at(s[1].s_ns) + 8);
    comb_send(s[2], cycle_at(s[2].s_ns) + 8);
  end
  stall_on = 2;
  stall_times = 1;
  stall_len = by_overrun ? cycle_at(s[2].s_ns) - cycle_at(s[0].s_ns) : 3200;
  ul_wait_done(by_overrun ? s[2] : s[0]);
  if (stall_seen_cycle < 0) bench_error("the last beat was never held");
  $display("INFO %s last beat held from cycle %0d for %0d cycles, frames%s", test_name,
           stall_seen_cycle, stall_len, ul_order_of(s[0].label));
  if (ul_frames_of(s[0].label) != 1 || tx_log.size() == 0 || tx_log[0].killed ||
      tx_log[0].hdr.stream != 0)
    bench_error("the frame whose last beat was held did not end good");
  read_counters();
  expect_counter(C_UL_PACKETS, 1);
  dropped = ul_frames_of(s[0].label, 1);
  if (by_overrun) begin
    expect_counter(C_UL_OVERRUN, 1 - dropped);
    expect_counter(C_UL_LATE, 0);
  end else begin
    expect_counter(C_UL_LATE, 1 - dropped);
    expect_counter(C_UL_OVERRUN, 0);
  end
  expect_counter(C_UL_KILLED, dropped);
endtask

// A commit lowers PACER_RATE and the MTU while frames wait on a port that
// is ready half the time
task t_ul_pacer_commit_under_stall();
  tb_cfg c, c2;
  tb_sym s, first, last;
  c = ul_cfg(48, 4, 10000);
  set_deadlines(c, 30000);
  c2 = c.copy();
  c2.w[W_PACER_RATE] = 150;
  c2.w[W_MTU] = 18 + 48 * 10;
  tready_mode = TREADY_RANDOM;
  tready_pct = 50;
  bring_up(c);
  s = sym(enable_q, enable_i);
  first = s;
  fork
    for (int n = 0; n < 8; n++) begin
      wait_cycle(cycle_at(s.w_ns) - 4);
      ul_describe_all(s, 4, 2);
      comb_send(s, cycle_at(s.s_ns) + 8);
      last = s;
      s = sym_after(s);
    end
    begin
      wait_cycle(cycle_at(first.s_ns + 3 * 10000) + 1300);
      commit_ok(c2);
    end
  join
  ul_wait_done(last);
  read_counters();
  expect_counter(C_UL_LATE, 0);
  expect_counter(C_UL_KILLED, 0);
endtask

// SHORT SECTIONS BACK TO BACK

// Idle cycles between the frames of tx_log from index first on, where the
// next frame could have left right behind the one before. With tready high a
// start lies 8 cycles before its offer, so a frame of beats beats started in
// t is followed back to back by a start in t + beats, which the scheduler may
// make when the bucket holds the charge then and some frame not yet started
// belongs to a symbol eligible by then. The bucket is full at the first start
// and is followed from the starts seen. Returns the idle cycles between the
// frames, and reports every gap the rules did not call for.
function int ul_idle_checked(int first, int eligible_from[int], output int missed);
  tb_cfg c;
  longint rate, overhead, cap, level, charge;
  int idle, prev_start, prev_beats, start, next;
  c = cfg_active;
  rate = longint'(c.w[W_PACER_RATE][15:0]);
  overhead = longint'(c.w[W_PACER_OVERHEAD][7:0]);
  cap = 16 * (32 + 48 * longint'(c.max_pkt_prbs()) + overhead);
  level = cap;
  idle = 0;
  missed = 0;
  for (int i = first; i < tx_log.size(); i++) begin
    start  = tx_log[i].o_first - int'(UL_START_LAT);
    charge = 16 * (longint'(tx_log[i].bytes) + overhead);
    if (i > first) begin
      bit waiting;
      prev_start = tx_log[i-1].o_first - int'(UL_START_LAT);
      prev_beats = (tx_log[i-1].bytes + 63) / 64;
      next = prev_start + prev_beats;
      // bucket from the cycle after the previous start to the back-to-back start
      for (int t = prev_start + 1; t < next; t++) level = (level + rate > cap) ? cap : level + rate;
      waiting = 0;
      for (int j = i; j < tx_log.size(); j++)
      if (eligible_from.exists(int'(tx_log[j].hdr.symbol)) &&
          eligible_from[int'(tx_log[j].hdr.symbol)] <= next)
        waiting = 1;
      if (start != next && waiting && level + rate >= charge) begin
        missed++;
        if (missed <= 5)
          bench_error($sformatf(
                      "UL frame of symbol %0d stream %0d section %0d started in cycle %0d, %0d cycles after the start the pacer and the start rules allowed back to back",
                      tx_log[i].hdr.symbol, tx_log[i].hdr.stream, tx_log[i].hdr.section % 16,
                      start, start - next));
      end
      for (int t = next; t < start; t++) level = (level + rate > cap) ? cap : level + rate;
      idle += tx_log[i].o_first - tx_log[i-1].last_take - 1;
    end
    if (level + rate < charge)
      bench_error($sformatf("UL frame started in cycle %0d without its charge in the bucket", start));
    level = (level + rate - charge > cap) ? cap : level + rate - charge;
  end
  return idle;
endfunction

// Section order stream by stream, entries 0 to 3, streams as listed
function string ul_short_order(int unsigned streams[$]);
  string text = "";
  foreach (streams[n]) for (int e = 0; e < 4; e++) text = {text, $sformatf(" %0d.%0d", streams[n], e)};
  return text;
endfunction

// Four one-PRB sections on every stream of a 16-layer by 8-PRB symbol, 64
// frames of two beats, which leave back to back from a full bucket
task t_ul_short_back_to_back();
  tb_cfg c;
  tb_sym s;
  int idle, missed;
  int eligible_from[int];
  int unsigned streams[$];
  c = ul_cfg(8, 16, 8000);
  c.w[W_MTU] = 9000;
  c.w[W_PACER_RATE] = 625;
  c.w[W_PACER_OVERHEAD] = 24;
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  for (int l = 0; l < 16; l++) for (int e = 0; e < 4; e++) ul_describe(s, l, e, 2 * e, 1);
  comb_send(s, cycle_at(s.s_ns) + 8, -1, 1);
  eligible_from[s.label] = cycle_at(s.s_ns) + 8 + int'(c.k_res()) - 1 + 32;
  ul_wait_done(s);
  for (int l = 0; l < 16; l++) streams.push_back(l);
  if (ul_order_of(s.label) != ul_short_order(streams))
    bench_error($sformatf("sections left in order%s", ul_order_of(s.label)));
  idle = ul_idle_checked(0, eligible_from, missed);
  $display("INFO %s %0d frames, first offered in cycle %0d, %0d idle cycles between them",
           test_name, tx_log.size(), tx_log.size() > 0 ? tx_log[0].o_first : -1, idle);
  if (idle != 0)
    bench_error($sformatf("%0d idle cycles between 64 frames that the full bucket let go back to back", idle));
  read_counters();
  expect_counter(C_UL_PACKETS, 64);
  expect_counter(C_UL_BYTES, 64 * 80);
  expect_counter(C_UL_LATE, 0);
endtask

// Short sections of two pending symbols, the newer one completed first, with
// deadlines falling with the stream. The newer symbol drains until the older
// one completes and goes ahead of it, then the newer one ends, so the class
// changes within a symbol and the symbol changes twice, all back to back.
task t_ul_short_symbol_change();
  tb_cfg c;
  tb_sym s0, s1;
  int idle, missed, x;
  int eligible_from[int];
  int unsigned streams[$];
  c = ul_cfg(8, 16, 8000);
  c.w[W_PACER_RATE] = 625;
  for (int l = 0; l < 16; l++) c.w[W_UL_DEADLINE+l] = 20000 - 100 * l;
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s0 = sym(enable_q, enable_i);
  s1 = sym_after(s0);
  wait_cycle(cycle_at(s0.w_ns) - 4);
  for (int l = 0; l < 16; l++) for (int e = 0; e < 4; e++) ul_describe(s0, l, e, 2 * e + (l % 2), 1);
  wait_cycle(cycle_at(s1.w_ns) - 4);
  for (int l = 0; l < 16; l++) for (int e = 0; e < 4; e++) ul_describe(s1, l, e, 7 - 2 * e, 1);
  x = cycle_at(s1.s_ns) + 8;
  comb_send(s1, x, -1, 1);
  comb_send(s0, x + int'(c.k_res()), -1, 1);
  eligible_from[s1.label] = x + int'(c.k_res()) - 1 + 32;
  eligible_from[s0.label] = x + 2 * int'(c.k_res()) - 1 + 32;
  ul_wait_done(s1);
  for (int l = 15; l >= 0; l--) streams.push_back(l);
  $display("INFO %s symbol %0d:%s", test_name, s0.label, ul_order_of(s0.label));
  $display("INFO %s symbol %0d:%s", test_name, s1.label, ul_order_of(s1.label));
  if (ul_order_of(s0.label) != ul_short_order(streams))
    bench_error($sformatf("symbol %0d left in order%s", s0.label, ul_order_of(s0.label)));
  if (ul_order_of(s1.label) != ul_short_order(streams))
    bench_error($sformatf("symbol %0d left in order%s", s1.label, ul_order_of(s1.label)));
  begin
    int changes = 0;
    for (int i = 1; i < tx_log.size(); i++) if (tx_log[i].hdr.symbol != tx_log[i-1].hdr.symbol) changes++;
    if (changes != 2)
      bench_error($sformatf("the frames changed symbol %0d times, expected twice", changes));
  end
  idle = ul_idle_checked(0, eligible_from, missed);
  $display("INFO %s %0d frames, %0d idle cycles between them, %0d where a start was allowed",
           test_name, tx_log.size(), idle, missed);
  read_counters();
  expect_counter(C_UL_PACKETS, 128);
  expect_counter(C_UL_LATE, 0);
endtask

// Three symbols 550 ns apart in each slot, each with four one-PRB sections
// on all 16 streams at MTU 66, so the pacer alone paces 64 frames of one
// PRB per symbol. Every frame must leave, three slots in a row.
task t_ul_short_no_loss();
  tb_cfg c;
  tb_sym s, t, last;
  int idle, missed;
  int eligible_from[int];
  c = ul_cfg(4, 16, 8000);
  for (int i = 0; i < 14; i++)
  c.w[W_SYM_OFFSET+i] = (i < 3) ? 32'(550 * i) : 32'(11000 + 4000 * (i - 3));
  c.w[W_SLOT_PERIOD] = 62000;
  c.w[W_MTU] = 66;
  c.w[W_PACER_RATE] = 625;
  c.w[W_PACER_OVERHEAD] = 24;
  c.w[W_PLAYOUT_ADVANCE] = 2000;
  c.w[W_RX_EARLY] = 400;
  c.w[W_RX_LATE] = 100;
  c.w[W_PREFETCH_LEAD] = 40;
  set_deadlines(c, 10000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  while (s.i != 0) s = sym_after(s);
  for (int q = 0; q < 3; q++) begin
    for (int i = 0; i < 3; i++) begin
      t = sym(s.q + q, i);
      wait_cycle(cycle_at(t.w_ns) - 4);
      for (int l = 0; l < 16; l++) for (int e = 0; e < 4; e++) ul_describe(t, l, e, e, 1);
      comb_send(t, cycle_at(t.s_ns) + 2, -1, 1);
      eligible_from[t.label] = cycle_at(t.s_ns) + 2 + int'(c.k_res()) - 1 + 32;
      last = t;
    end
  end
  ul_wait_done(last);
  idle = ul_idle_checked(0, eligible_from, missed);
  $display("INFO %s %0d frames, %0d idle cycles between them, %0d where a start was allowed back to back",
           test_name, tx_log.size(), idle, missed);
  read_counters();
  expect_counter(C_UL_OVERRUN, 0);
  expect_counter(C_UL_LATE, 0);
  expect_counter(C_UL_KILLED, 0);
  expect_counter(C_UL_PACKETS, 9 * 64);
  expect_counter(C_UL_BYTES, 9 * 64 * 80);
endtask

// Uplink tests
task run_ul_test(string name);
  case (name)
    "top_ul_full_mtu9000": t_ul_full(9000);
    "top_ul_full_mtu1500": t_ul_full(1500);
    "top_ul_pacer_mtu1500": t_ul_pacer(1500);
    "top_ul_pacer_mtu9000": t_ul_pacer(9000);
    "top_ul_edf_distinct": t_ul_edf_distinct();
    "top_ul_edf_equal": t_ul_edf_equal();
    "top_ul_edf_two_pending": t_ul_edf_two_pending();
    "top_ul_edf_commit": t_ul_edf_commit();
    "top_ul_split_mtu9000": t_ul_split(9000);
    "top_ul_split_mtu1500": t_ul_split(1500);
    "top_ul_prb274_midrow": t_ul_prb274_midrow();
    "top_ul_overrun_killed": t_ul_overrun_killed();
    "top_ul_expiry": t_ul_expiry();
    "top_ul_deadline_late": t_ul_deadline_late();
    "top_ul_short_long": t_ul_short_long();
    "top_ul_no_context": t_ul_no_context();
    "top_ul_layers_change": t_ul_layers_change();
    "top_ul_step_midframe": t_ul_step_midframe();
    "top_ul_step_on_held_first_beat": t_ul_step_midframe(1);
    "top_ul_reset_both": t_ul_reset_both();
    "top_ul_full_after_last_column": t_ul_last_column();
    "top_ul_release_under_stalled_frame": t_ul_release_under_stalled_frame();
    "top_ul_random_1", "top_ul_random_2", "top_ul_random_3": t_ul_random();
    "top_ul_random_stall_1", "top_ul_random_stall_2", "top_ul_random_stall_3": t_ul_random();
    "top_ul_stall_deadline": t_ul_stall_deadline();
    "top_ul_stall_first_beats": t_ul_stall_on_beat(1, 100);
    "top_ul_stall_last_beats": t_ul_stall_on_beat(2, 120);
    "top_ul_reset_under_stall": t_ul_reset_under_stall();
    "top_ul_irq_bits": t_ul_irq_bits();
    "top_ul_counter_clear_at_take": t_ul_counter_clear_at_take();
    "top_ul_expiry_on_held_last_beat": t_ul_release_on_held_last_beat(0);
    "top_ul_overrun_on_held_last_beat": t_ul_release_on_held_last_beat(1);
    "top_ul_pacer_commit_under_stall": t_ul_pacer_commit_under_stall();
    "top_ul_short_back_to_back": t_ul_short_back_to_back();
    "top_ul_short_symbol_change": t_ul_short_symbol_change();
    "top_ul_short_no_loss": t_ul_short_no_loss();
    default: run_concurrent_test(name);
  endcase
endtask
