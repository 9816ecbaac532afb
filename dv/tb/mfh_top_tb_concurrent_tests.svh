// REQUESTS THAT MEET ON ONE RESOURCE

// APB transfers back to back, an access phase every second cycle
bit burst_write[$];
int unsigned burst_addr[$];
logic [31:0] burst_data[$];
logic [31:0] burst_rdata[$];
logic burst_err[$];
int burst_cycle[$];

function void burst_add(bit write, int unsigned addr, logic [31:0] data = '0);
  burst_write.push_back(write);
  burst_addr.push_back(addr);
  burst_data.push_back(data);
endfunction

// Runs the queued transfers with the first access phase in cycle w
task burst_run(int w);
  if (vif.cyc > w - 2) bench_error($sformatf("APB burst meant for cycle %0d asked in %0d", w, vif.cyc));
  wait_cycle(w - 2);
  burst_rdata.delete();
  burst_err.delete();
  burst_cycle.delete();
  @(negedge vif.clk);
  foreach (burst_addr[k]) begin
    vif.psel_i = 1;
    vif.penable_i = 0;
    vif.pwrite_i = burst_write[k];
    vif.paddr_i = APB_AW'(burst_addr[k]);
    vif.pwdata_i = burst_data[k];
    vif.pstrb_i = burst_write[k] ? 4'hF : 4'h0;
    vif.pprot_i = 3'b000;
    @(negedge vif.clk);
    vif.penable_i = 1;
    burst_cycle.push_back(vif.cyc);
    @(negedge vif.clk);
    burst_rdata.push_back(apb_rdata_seen);
    burst_err.push_back(apb_err_seen);
    if (apb_ready_seen !== 1'b1)
      bench_error($sformatf("pready_o low in the access phase at 0x%03x", burst_addr[k]));
  end
  vif.psel_i = 0;
  vif.penable_i = 0;
  vif.pwrite_i = 0;
  if (burst_cycle[0] != w)
    bench_error($sformatf("APB burst started in cycle %0d, meant for %0d", burst_cycle[0], w));
  burst_write.delete();
  burst_addr.delete();
  burst_data.delete();
endtask

// PSLVERR of every transfer of the last burst, transfer 0 in bit 0
function void burst_expect_errors(string what, int unsigned expected);
  foreach (burst_err[k])
  if (burst_err[k] !== expected[k])
    bench_error($sformatf(
                "%s: transfer %0d in cycle %0d gave PSLVERR %0b, expected %0b",
                what,
                k,
                burst_cycle[k],
                burst_err[k],
                expected[k]
                ));
endfunction

// Sends a one-beat descriptor on exactly cycle c
task descriptor_at(int unsigned msg, int unsigned stream, tb_sym s, int unsigned section,
                   int unsigned start, int unsigned count, int c);
  send(cplane(msg, stream, s.label, section, start, count, next_seq(msg, stream)), c, 1);
endtask

// Start cycle of the UL frame of a symbol, stream and start PRB, with the
// port ready throughout. Returns -1 when there is none and sets killed.
function int ul_start_of(int unsigned label, int unsigned stream, int unsigned start_prb,
                         output bit killed);
  killed = 0;
  foreach (tx_log[i])
  if (tx_log[i].hdr.symbol == 16'(label) && tx_log[i].hdr.stream == 8'(stream) &&
      tx_log[i].hdr.start_prb == 16'(start_prb)) begin
    killed = tx_log[i].killed;
    return tx_log[i].o_first - int'(UL_START_LAT_CYCLES);
  end
  return -1;
endfunction

// COUNTERS AND REGISTERS

// Clearing writes to DL_UNDERRUN around the cycle that counts an underrun.
// The underrun of a tail held past the prefetch belongs to the prefetch cycle
// X and is counted at the end of X + 1.
task t_counter_clear_same_cycle();
  tb_cfg c;
  tb_sym s;
  tb_frame f;
  int cw, cf, w;
  int clear_at[4] = '{-1, 1, 0, 2};  // clearing write after the prefetch, -1 for none
  int reads[4] = '{1, 1, 1, 0};
  c = small_cfg(16, 2);
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 2);
  foreach (clear_at[n]) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    wait_tx_idle();
    cw = cycle_at(s.w_ns) + 1;
    cf = cycle_at(s.f_ns);
    send_section(1, s, 1, 0, 16, 187, cw);
    send(cplane(2, 0, s.label, 0, 0, 16, next_seq(2, 0)), cw);
    f = uplane(0, s.label, 0, 0, 16, next_seq(1, 0));
    f.pause_beat = 6;
    f.pause_cycles = cycle_at(s.p_ns) + int'(c.k_res()) + 100 - cw;
    send(f, cw);
    if (clear_at[n] >= 0) begin
      wait_cycle(cf + clear_at[n] - 2);
      reg_write(A_COUNTER + 4 * C_DL_UNDERRUN, 32'hFFFF_FFFF, 4'hF, w);
      if (w != cf + clear_at[n])
        bench_error($sformatf(
                    "clearing write in cycle %0d, meant for %0d", w, cf + clear_at[n]));
    end
    wait_cycle(cf + 40);
    expect_counter(C_DL_UNDERRUN, reads[n]);
    wait_tx_idle();
    s = sym_after(sym_after(s));
  end
  wait_played(s);
  read_counters();
endtask

// COMMIT and shadow writes while a commit is checked and while the checked
// set waits for its slot boundary
task t_busy_writes();
  tb_cfg c, c2;
  tb_sym s, slot_start;
  logic [31:0] v, applied;
  int w, limit, check_span;
  c = small_cfg(8, 4);
  bring_up(c);
  check_span = commit_idle_seen - commit_cycle;
  s = sym(enable_q, enable_i);
  run_symbols(s, 2);

  // The generator is inside slot q from its first symbol start on, and
  // cannot reach slot q + 1 before S(q, 5).
  slot_start = sym(s.q + 1, 0);
  limit = cycle_at(sym(s.q + 1, 5).s_ns) - 100;
  c2 = c.copy();
  c2.set_carrier(12, 4);
  write_shadows(c2);
  wr(A_IRQ_STATUS, IRQ_APPLIED | IRQ_REFUSED);
  wait_cycle(cycle_at(slot_start.s_ns));
  model.commit_pending = 1;

  // COMMIT, a shadow write, a COMMIT that clears ENABLE and a STATUS read, back to back
  burst_add(1, A_CTRL, CTRL_ENABLE | CTRL_COMMIT);
  burst_add(1, A_SHADOW + 4 * W_CARRIER, 32'h0004_0010);
  burst_add(1, A_CTRL, CTRL_COMMIT);
  burst_add(0, A_STATUS);
  w = vif.cyc + 4;
  burst_run(w);
  commit_cycle = w;
  burst_expect_errors("writes during the check", 4'b0110);
  if (burst_rdata[3][1:0] !== 2'b11)
    bench_error($sformatf("STATUS 0x%0x six cycles after COMMIT, expected RUNNING and BUSY",
                          burst_rdata[3]));
  busy_expected = 1;
  model.hit("pslverr_shadow_while_busy");
  model.hit("pslverr_commit_while_busy");

  // the same once the check is over, framed by two STATUS reads
  for (int k = 1; k <= 3; k++) begin
    burst_add(0, A_STATUS);
    burst_add(1, A_CTRL, CTRL_COMMIT);
    burst_add(1, A_SHADOW + 4 * W_RX_EARLY, 32'd9999);
    burst_add(1, A_CTRL, CTRL_ENABLE | CTRL_COMMIT);
    burst_add(0, A_STATUS);
    burst_run(w + 2000 * k);
    burst_expect_errors("writes while the set waits", 5'b01110);
    if (burst_rdata[0][1:0] !== 2'b11 || burst_rdata[4][1:0] !== 2'b11)
      bench_error($sformatf("STATUS 0x%0x and 0x%0x around the writes, expected RUNNING and BUSY",
                            burst_rdata[0], burst_rdata[4]));
  end
  if (vif.cyc > limit) bench_error("the writes ran past the earliest slot boundary");
  if (check_span >= 2000)
    bench_error($sformatf("a stopped check took %0d cycles, so the writes may meet the check",
                          check_span));

  // the checked set applies, the refused writes left nothing behind
  commit_busy_seen = vif.cyc;
  do begin
    commit_busy_seen = vif.cyc;
    reg_read(A_STATUS, v);
  end while (v[1]);
  commit_idle_seen = vif.cyc;
  busy_expected = 0;
  reg_read(A_IRQ_STATUS, v);
  if (v[1:0] !== 2'b01) bench_error($sformatf("IRQ_STATUS 0x%0x after the commit", v));
  reg_read(A_APPLIED_SLOT, applied);
  begin
    tb_ev ev = new();
    ev.cycle = commit_busy_seen;
    ev.index = commit_idle_seen;
    ev.kind  = EV_FORMAT;
    ev.cfg   = c2.copy();
    model.events.push_back(ev);
  end
  model.apply_slot_q.push_back(applied);
  model.apply_cfg_q.push_back(c2.copy());
  model.epoch_slot_q.push_back(applied);
  model.epoch_cfg_q.push_back(c2.copy());
  model.commit_pending = 0;
  cfg_active = c2.copy();
  reg_read(A_ACTIVE + 4 * W_CARRIER, v);
  if (v !== c2.w[W_CARRIER]) bench_error($sformatf("active CARRIER 0x%0x, expected the checked set", v));
  reg_read(A_ACTIVE + 4 * W_RX_EARLY, v);
  if (v !== c2.w[W_RX_EARLY]) bench_error($sformatf("active RX_EARLY %0d, expected the checked set", v));
  reg_read(A_SHADOW + 4 * W_CARRIER, v);
  reg_read(A_SHADOW + 4 * W_RX_EARLY, v);
  reg_read(A_CTRL, v);
  if (v[0] !== 1'b1) bench_error("a refused COMMIT that cleared ENABLE stopped the schedule");

  // no second check and no second apply
  wr(A_IRQ_STATUS, IRQ_APPLIED | IRQ_REFUSED);
  wait_cycles(int'(c.period() * 8 / 25) + 2000);
  reg_read(A_IRQ_STATUS, v);
  if (v[1:0] !== 2'b00) bench_error($sformatf("IRQ_STATUS 0x%0x a slot after the commit", v));
  reg_read(A_STATUS, v);
  if (v[1:0] !== 2'b01) bench_error($sformatf("STATUS 0x%0x a slot after the commit", v));
  reg_read(A_APPLIED_SLOT, v);
  if (v !== applied) bench_error($sformatf("APPLIED_SLOT moved from %0d to %0d", applied, v));

  s = sym(longint'(v) + 1, 0, c2);
  run_symbols(s, 3);
  wait_played(s);
  read_counters();
endtask

// A time step once the check is over and the set waits for its boundary
task t_step_commit_waiting();
  tb_cfg c, c2;
  tb_sym s, n2, slot_start;
  longint unsigned first_q;
  int check_span, step_at, limit;
  c = small_cfg(8, 4);
  bring_up(c);
  check_span = commit_idle_seen - commit_cycle;
  s = sym(enable_q, enable_i);
  run_symbols(s, 3);
  c2 = c.copy();
  c2.set_carrier(8, 8);
  n2 = sym(s.q + 9, 5);
  first_q = n2.q;
  slot_start = sym(s.q + 1, 0);
  limit = cycle_at(sym(s.q + 1, 5).s_ns) - 100;
  wait_cycle(cycle_at(slot_start.s_ns));
  commit_cycle = -1;
  fork
    begin
      traffic_safe = c;
      commit_ok(c2);
    end
    begin
      while (commit_cycle < 0) @(negedge vif.clk);
      step_at = commit_cycle + 3000;
      wait_cycle(step_at - 2);
      timeline_step(step_at, n2.w_ns - HOLDOFF_NS - 2);
    end
  join
  traffic_safe = null;
  if (3000 <= check_span)
    bench_error($sformatf("a stopped check took %0d cycles, so the step may meet the check",
                          check_span));
  if (step_at + int'(TIME_LATENCY) > limit) bench_error("the step came after the earliest slot boundary");
  if (commit_busy_seen - 4 <= step_at + int'(TIME_LATENCY))
    bench_error("the set was no longer pending at the step");
  if (last_applied_slot != first_q + 1)
    bench_error($sformatf(
                "set applied at slot %0d, expected %0d, the first boundary after the step",
                last_applied_slot,
                first_q + 1
                ));
  s = sym(first_q + 1, 0, c2);
  run_symbols(s, 4);
  wait_played(s);
  read_counters();
  expect_counter(C_TIME_STEPS, 1);
endtask

// DOWNLINK

// Time steps right after a last beat and in the middle of clears. The
// symbols after each step find every slot cleared, although they write only
// a few REs of two layers.
task t_step_during_clear();
  tb_cfg c;
  tb_sym s, played, n2;
  int cs;
  int after_last[2] = '{0, 1500};  // cycles from the end of a play-out to the step
  c = small_cfg(8, 16);
  bring_up(c);
  s = sym(enable_q, enable_i);
  foreach (after_last[n]) begin
    played = sym_after(s);
    run_symbols(s, 2);
    if (n == 1) run_symbols(s, 1);
    cs = cycle_at(played.p_ns) + int'(c.k_res()) + after_last[n] - int'(TIME_LATENCY);
    n2 = sym(s.q + 5, 3 + n);
    wait_cycle(cs - 2);
    timeline_step(cs, n2.w_ns - HOLDOFF_NS - 2);
    s = n2;
    for (int k = 0; k < 3; k++) begin
      wait_cycle(cycle_at(s.w_ns) - 4);
      send(cplane(2, k % 2, s.label, 0, 0, 8, next_seq(2, k % 2)), cycle_at(s.w_ns) + 1);
      send(uplane(k % 2, s.label, 0, 1, 3, next_seq(1, k % 2)), cycle_at(s.w_ns) + 1);
      s = sym_after(s);
    end
  end
  run_symbols(s, 2);
  wait_played(s);
  read_counters();
  expect_counter(C_TIME_STEPS, 2);
  expect_counter(C_DL_MISSING, 6);
endtask

// A descriptor and a packet of its entry in consecutive cycles, and packets
// of one section back to back in every order
task t_section_back_to_back();
  tb_cfg c;
  tb_sym s;
  int cw, t;
  c = small_cfg(8, 4);
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 3; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    wait_tx_idle();
    cw = cycle_at(s.w_ns) + 2;
    for (int l = 1; l < 4; l++) descriptor_at(2, l, s, l, 0, 8, cw + l - 1);
    t = cw + 3;
    // descriptor, then a packet of its entry in the next cycle (four beats each)
    descriptor_at(2, 0, s, 0, 0, 8, t);
    send(uplane(0, s.label, 0, 0, 4, next_seq(1, 0)), t + 1, 1);
    send(uplane(0, s.label, 0, 4, 4, next_seq(1, 0)), t + 5, 1);
    // an overlap right behind is a duplicate by PRB, and the rest follows
    send(uplane(1, s.label, 1, 0, 4, next_seq(1, 1)), t + 9, 1);
    send(uplane(1, s.label, 1, 2, 4, next_seq(1, 1)), t + 13, 1);
    send(uplane(1, s.label, 1, 4, 4, next_seq(1, 1)), t + 17, 1);
    // a gap right behind is accepted and leaves the section incomplete
    send(uplane(2, s.label, 2, 0, 4, next_seq(1, 2)), t + 21, 1);
    send(uplane(2, s.label, 2, 6, 2, next_seq(1, 2)), t + 25, 1);
    // the lower half right behind the upper one is a duplicate
    send(uplane(3, s.label, 3, 4, 4, next_seq(1, 3)), t + 27, 1);
    send(uplane(3, s.label, 3, 0, 4, next_seq(1, 3)), t + 31, 1);
    s = sym_after(s);
  end
  wait_played(s);
  read_counters();
  expect_counter(C_RX_ACCEPT_U, 3 * 7);
  expect_counter(C_RX_ACCEPT_C, 3 * 4);
  expect_counter(C_RX_DUPLICATE, 3 * 2);
  expect_counter(C_DL_MISSING, 3 * 2);
endtask

// UPLINK

// The first beat of a symbol in the cycle after the K-th column of the one
// filling, and in the cycle the K-th column would have come
task t_ul_first_after_last_column();
  tb_cfg c;
  tb_sym s [6];
  int x, k;
  c = ul_cfg(16, 4, 8000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  k = int'(c.k_res());
  s[0] = sym(enable_q, enable_i);
  for (int n = 1; n < 6; n++) s[n] = sym_after(s[n-1]);
  for (int n = 0; n < 6; n += 2) begin
    wait_cycle(cycle_at(s[n].w_ns) - 4);
    ul_describe_all(s[n], 4);
    x = cycle_at(s[n+1].w_ns) + 20;
    comb_send(s[n], x - k + 1, n == 2 ? k - 1 : k, 1);
    comb_send(s[n+1], n == 2 ? x : x + 1, -1, 1);
    wait_cycle(cycle_at(s[n+1].w_ns) - 4);
    ul_describe_all(s[n+1], 4);
  end
  ul_wait_done(s[5]);
  foreach (s[n])
  if (ul_frames_of(s[n].label) != (n == 2 ? 0 : 4))
    bench_error($sformatf("symbol %0d sent %0d frames, expected %0d", s[n].label,
                          ul_frames_of(s[n].label), n == 2 ? 0 : 4));
  read_counters();
  expect_counter(C_UL_INCOMPLETE, 1);
  expect_counter(C_UL_PACKETS, 20);
  expect_counter(C_UL_LATE, 0);
  expect_counter(C_UL_OVERRUN, 0);
endtask

// A packet placed to start in the cycle its context is freed at expiry, one
// cycle before and one after. The context is freed in the cycle before E(n)
// is reached. The deadlines are raised by a commit after the contexts were
// allocated, so the deadline still lets the packet start.
task t_ul_expiry_at_start();
  tb_cfg c, c2;
  tb_sym s, t, targets[$], described[$];
  int k, x, lambda, late, killed_total, packets;
  int shift[3] = '{0, -1, 1};  // packet start relative to the free cycle
  int old_deadline = 12000;
  bit stop;
  c = ul_cfg(16, 4, 4800);
  set_deadlines(c, old_deadline);
  c2 = c.copy();
  set_deadlines(c2, 14000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  k = int'(c.k_res());
  s = sym(enable_q, enable_i);

  // completion to start, measured on a one-PRB section
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe(s, 0, 0, 0, 1);
  x = cycle_at(s.s_ns) + 400;
  comb_send(s, x - k + 1, -1, 1);
  wait_cycle(x + 300);
  begin
    bit killed;
    int start = ul_start_of(s.label, 0, 0, killed);
    if (start < 0) bench_error("no frame for the measuring symbol");
    lambda = start - x;
  end
  $display("INFO %s packet start %0d cycles after the K-th column", test_name, lambda);

  // descriptors for every symbol while the later deadlines are committed
  t = sym_after(s);
  while (cycle_at(t.w_ns) - 4 <= vif.cyc) t = sym_after(t);
  stop = 0;
  fork
    while (!stop) begin
      wait_cycle(cycle_at(t.w_ns) - 4);
      ul_describe(t, 0, 0, 0, 1);
      described.push_back(t);
      t = sym_after(t);
    end
    begin
      wait_cycles(2000);
      commit_ok(c2);
      stop = 1;
    end
  join

  // symbols allocated under the first set whose expiry comes under the second
  foreach (described[n]) begin
    int e;
    e = cycle_at(described[n].s_ns + old_deadline);
    if (targets.size() < 3 && cycle_at(described[n].w_ns) < commit_busy_seen - 8 &&
        e > commit_idle_seen + 20 && e - lambda - k > vif.cyc + 20)
      targets.push_back(described[n]);
  end
  if (targets.size() < 3) bench_error("fewer than three symbols expire under the second set");
  foreach (targets[j]) begin
    x = cycle_at(targets[j].s_ns + old_deadline) - 1 - lambda + shift[j];
    comb_send(targets[j], x - k + 1, -1, 1);
  end
  ul_wait_done(described[$]);

  // Packets that start up to the free cycle are killed and not late. The one
  // placed after it cannot start, and its section is late.
  late = described.size();
  killed_total = 0;
  packets = 1;
  foreach (targets[j]) begin
    bit killed;
    int f, start;
    f = cycle_at(targets[j].s_ns + old_deadline) - 1;
    start = ul_start_of(targets[j].label, 0, 0, killed);
    $display("INFO %s symbol %0d is freed in cycle %0d, its packet was placed for cycle %0d and %s",
             test_name, targets[j].label, f, f + shift[j],
             start < 0 ? "did not start" : $sformatf("started in cycle %0d%s", start,
                                                    killed ? ", killed" : ""));
    if (start >= 0) begin
      late--;
      if (killed) killed_total++;
      else packets++;
    end
    if (shift[j] <= 0 && start != f + shift[j])
      bench_error($sformatf("the packet of symbol %0d started in cycle %0d, placed for %0d",
                            targets[j].label, start, f + shift[j]));
    if (shift[j] <= 0 && !killed)
      bench_error($sformatf("the packet of symbol %0d started by the free cycle and was not killed",
                            targets[j].label));
    if (shift[j] > 0 && start >= 0)
      bench_error($sformatf("symbol %0d sent a packet in cycle %0d after its context was freed in %0d",
                            targets[j].label, start, f));
  end
  read_counters();
  expect_counter(C_UL_LATE, late);
  expect_counter(C_UL_KILLED, killed_total);
  expect_counter(C_UL_PACKETS, packets);
endtask

// Symbol n + 2 starts in the cycle before a packet of pending symbol n
// would start, so the overrun releases n's slot in that packet's start cycle.
// A first pass without the overrun gives the start cycles.
task t_ul_overrun_at_start();
  tb_cfg c;
  tb_sym n0, m;
  int k, x0, x1, hit_start, start, first_beat;
  bit killed;
  c = ul_cfg(16, 16, 8000);
  c.w[W_MTU] = 18 + 48 * 8;
  c.w[W_PACER_RATE] = 150;
  set_deadlines(c, 25000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  k = int'(c.k_res());
  n0 = sym(enable_q, enable_i);

  // measuring pass: n0 completes, n0 + 1 fills right behind it
  wait_cycle(cycle_at(n0.w_ns) - 4);
  ul_describe_all(n0, 16);
  wait_cycle(cycle_at(sym_after(n0).w_ns) - 4);
  ul_describe_all(sym_after(n0), 16);
  x0 = cycle_at(n0.s_ns) + 3400;
  comb_send(n0, x0 - k + 1, -1, 1);
  comb_send(sym_after(n0), x0 + 1, -1, 1);
  wait_cycle(x0 + 4000);
  // packet 6 is the first of stream 3, which keeps its second packet unstarted
  hit_start = ul_start_of(n0.label, 3, 0, killed);
  $display("INFO %s first packet of stream 3 started %0d cycles after the K-th column",
           test_name, hit_start - x0);
  if (hit_start < 0 || hit_start - x0 < k + 10)
    bench_error("the measuring pass gives no packet late enough to meet the overrun");

  // the same four symbols later, with n + 2 starting one cycle before that packet
  m = sym_after(sym_after(sym_after(sym_after(n0))));
  wait_cycle(cycle_at(m.w_ns) - 4);
  ul_describe_all(m, 16);
  wait_cycle(cycle_at(sym_after(m).w_ns) - 4);
  ul_describe_all(sym_after(m), 16);
  x1 = cycle_at(m.s_ns) + 3400;
  first_beat = x1 + (hit_start - x0) - 1;
  comb_send(m, x1 - k + 1, -1, 1);
  comb_send(sym_after(m), x1 + 1, -1, 1);
  wait_cycle(cycle_at(sym_after(sym_after(m)).w_ns) - 4);
  ul_describe_all(sym_after(sym_after(m)), 16);
  comb_send(sym_after(sym_after(m)), first_beat, -1, 1);
  ul_wait_done(sym_after(sym_after(m)));

  start = ul_start_of(m.label, 3, 0, killed);
  if (start != first_beat + 1)
    bench_error($sformatf("the packet started in cycle %0d, not in the release cycle %0d", start,
                          first_beat + 1));
  if (!killed) bench_error("the packet that started with the overrun was not killed");
  if (ul_frames_of(m.label, 0) != 6 || ul_frames_of(m.label, 1) != 1)
    bench_error($sformatf("symbol %0d sent %0d good and %0d killed frames, expected 6 and 1",
                          m.label, ul_frames_of(m.label, 0), ul_frames_of(m.label, 1)));
  read_counters();
  expect_counter(C_UL_OVERRUN, 13);
  expect_counter(C_UL_KILLED, 1);
  expect_counter(C_UL_PACKETS, 32 * 4 + 6);
  expect_counter(C_UL_LATE, 0);
endtask

// The combiner starts symbol n + 2 in cycle b = f + gap, where f is the cycle
// in which pending symbol n is freed at expiry, so that n + 2 falls on n's
// slot. A commit raises the deadlines and UL_TX_OPEN after n was allocated,
// so n's sections still fit their deadline but cannot start before f, and
// the symbols after n send late in their own symbol. Up to f - 1 the first
// beat finds n in the slot and drops it as an overrun. From f on expiry comes
// first and n's sections count late.
task t_ul_first_beat_at_expiry(int gap);
  tb_cfg a, b;
  tb_sym t, n0, m;
  tb_sym described[$], sent[$];
  int k, f, j0, late, overrun;
  int old_deadline = 12000;
  int comb_ns = 11000;  // combiner start after S, a symbol completes before UL_TX_OPEN
  bit stop;
  a = ul_cfg(16, 4, 4800);
  set_deadlines(a, old_deadline);
  b = a.copy();
  set_deadlines(b, 14000);
  b.w[W_UL_TX_OPEN] = 12600;
  if (a.check_code() != 0 || b.check_code(a) != 0)
    bench_error($sformatf("sets refused by the check, codes %0d and %0d", a.check_code(),
                          b.check_code(a)));
  tready_mode = TREADY_HIGH;
  bring_up(a);
  k = int'(a.k_res());
  t = sym(enable_q, enable_i);
  while (cycle_at(t.w_ns) - 4 <= vif.cyc) t = sym_after(t);

  // two sections per symbol while the second set is committed
  stop = 0;
  fork
    while (!stop) begin
      wait_cycle(cycle_at(t.w_ns) - 4);
      ul_describe(t, 0, 0, 0, 4);
      ul_describe(t, 1, 0, 4, 4);
      described.push_back(t);
      t = sym_after(t);
    end
    begin
      wait_cycles(2000);
      commit_ok(b);
      stop = 1;
    end
  join

  // n is the last symbol whose context was allocated under the first set
  j0 = -1;
  foreach (described[j]) begin
    int w = cycle_at(described[j].w_ns);
    if (w >= commit_busy_seen - 8 && w <= commit_idle_seen + 8)
      bench_error($sformatf("the window of symbol %0d opened while the commit resolved",
                            described[j].label));
    if (w < commit_busy_seen - 8) j0 = j;
  end
  if (j0 < 0) begin
    bench_error("no symbol was allocated under the first set");
    return;
  end
  while (described.size() < j0 + 3) begin
    wait_cycle(cycle_at(t.w_ns) - 4);
    ul_describe(t, 0, 0, 0, 4);
    ul_describe(t, 1, 0, 4, 4);
    described.push_back(t);
    t = sym_after(t);
  end
  n0 = described[j0];
  f = cycle_at(n0.s_ns + old_deadline) - 1;
  $display("INFO %s symbol %0d is freed at expiry in cycle %0d, symbol %0d starts in cycle %0d",
           test_name, n0.label, f, described[j0+2].label, f + gap);
  if (f + gap - 2 * k <= vif.cyc + 4) bench_error("the combiner cannot start n in time");

  // n, n + 1 and n + 2 back to back, n + 2 on n's slot
  comb_send(n0, f + gap - 2 * k, -1, 1);
  comb_send(described[j0+1], f + gap - k, -1, 1);
  comb_send(described[j0+2], f + gap, -1, 1);
  sent.push_back(described[j0+1]);
  sent.push_back(described[j0+2]);

  // four more symbols show that every context and slot turns over
  m = described[j0+2];
  for (int i = 0; i < 4; i++) begin
    bit seen = 0;
    m = sym_after(m);
    foreach (described[j]) if (described[j].label == m.label) seen = 1;
    if (!seen) begin
      wait_cycle(cycle_at(m.w_ns) - 4);
      ul_describe(m, 0, 0, 0, 4);
      ul_describe(m, 1, 0, 4, 4);
      described.push_back(m);
    end
    comb_send(m, cycle_at(m.s_ns + comb_ns));
    sent.push_back(m);
  end
  ul_wait_done(m);

  if (ul_frames_of(n0.label) != 0 || ul_frames_of(n0.label, 1) != 0)
    bench_error($sformatf("symbol %0d sent %0d good and %0d killed frames, expected none",
                          n0.label, ul_frames_of(n0.label), ul_frames_of(n0.label, 1)));
  foreach (sent[j])
  if (ul_frames_of(sent[j].label) != 2 || ul_frames_of(sent[j].label, 1) != 0)
    bench_error($sformatf("symbol %0d sent %0d good and %0d killed frames, expected 2 and 0",
                          sent[j].label, ul_frames_of(sent[j].label),
                          ul_frames_of(sent[j].label, 1)));

  // every described symbol without combiner data counts its two sections late
  overrun = (gap < 0) ? 2 : 0;
  late = 2 * (described.size() - sent.size()) - overrun;
  read_counters();
  expect_counter(C_UL_OVERRUN, overrun);
  expect_counter(C_UL_LATE, late);
  expect_counter(C_UL_PACKETS, 2 * sent.size());
  expect_counter(C_UL_KILLED, 0);
  expect_counter(C_UL_INCOMPLETE, 0);
  expect_counter(C_RX_CONFLICT, 0);
endtask

// UL descriptors around a repeated first beat in cycle b, which frees the
// context of the filling symbol in b + 1. A descriptor is decided three
// cycles after its beat, so the one at b - 3 is stored and every one from
// b - 2 on is a conflict.
task t_ul_descriptor_at_free();
  tb_cfg c;
  tb_sym s;
  int cw, b, k;
  c = ul_cfg(16, 4, 8000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  k = int'(c.k_res());
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 2; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    wait_tx_idle();
    cw = cycle_at(s.w_ns) + 1;
    b  = cw + 120;
    descriptor_at(3, 0, s, 0, 0, 16, cw);
    comb_send(s, cw + 20, b - cw - 20, 1);
    comb_send(s, b, -1, 1);
    descriptor_at(3, 0, s, 1, 0, 16, b - 3);
    descriptor_at(3, 0, s, 2, 0, 16, b - 2);
    descriptor_at(3, 1, s, 16, 0, 16, b + 1);
    descriptor_at(3, 2, s, 32, 0, 16, b + 2);
    descriptor_at(3, 3, s, 48, 0, 16, b + 10);
    wait_cycle(b + 40);
    expect_counter(C_RX_CONFLICT, 4 * (n + 1));
    expect_counter(C_RX_ACCEPT_C, 2 * (n + 1));
    s = sym_after(sym_after(s));
  end
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe_all(s, 4);
  comb_send(s, cycle_at(s.s_ns) + 8);
  ul_wait_done(s);
  read_counters();
  expect_counter(C_RX_CONFLICT, 2 * 4);
  expect_counter(C_RX_ACCEPT_C, 2 * 2 + 4);
  expect_counter(C_UL_INCOMPLETE, 2 * 2);
  expect_counter(C_UL_PACKETS, 4);
  expect_counter(C_UL_LATE, 0);
endtask

// UL descriptors around a time step in cycle A, which frees every UL context
// in A - 1. The one at A - 5 is decided before the free, stored and then
// counted late. Those at A - 4 and A - 1 are decided after it, while the DL
// slot leaves RECEIVING 4 and 1 cycles after their beats, and are conflicts.
task t_ul_descriptor_at_step();
  tb_cfg c;
  tb_sym s, n2;
  int a;
  c = ul_cfg(16, 4, 8000);
  tready_mode = TREADY_HIGH;
  bring_up(c);
  s = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  a = cycle_at(s.w_ns) + 100;
  descriptor_at(3, 0, s, 0, 0, 16, a - 5);
  descriptor_at(3, 1, s, 16, 0, 16, a - 4);
  descriptor_at(3, 2, s, 32, 0, 16, a - 1);
  n2 = sym(s.q + 40, 3);
  wait_cycle(a - int'(TIME_LATENCY) - 2);
  timeline_step(a - int'(TIME_LATENCY), n2.w_ns - HOLDOFF_NS - 2);
  wait_cycles(100);
  expect_counter(C_RX_CONFLICT, 2);
  expect_counter(C_RX_ACCEPT_C, 1);
  expect_counter(C_UL_LATE, 1);
  s = n2;
  wait_cycle(cycle_at(s.w_ns) - 4);
  ul_describe_all(s, 4);
  comb_send(s, cycle_at(s.s_ns) + 8);
  ul_wait_done(s);
  read_counters();
  expect_counter(C_RX_CONFLICT, 2);
  expect_counter(C_RX_ACCEPT_C, 1 + 4);
  expect_counter(C_UL_LATE, 1);
  expect_counter(C_UL_PACKETS, 4);
  expect_counter(C_TIME_STEPS, 1);
endtask

// Sets that check 9 passes on their own, but against the active set an
// expiry would come at or less than 10 ns before the window open four symbols
// later. Two shorten PLAYOUT_ADVANCE and RX_EARLY and lengthen the UL
// deadlines. The third moves symbols 1 to 3 and 10 to 13 earlier, so that
// only the span from symbol 13 of the active set to symbol 3 of the next slot
// (26,000 ns) is short enough. While the schedule runs the check refuses
// each with code 14, and the traffic goes on under the active set.
task t_ul_changeover_refused();
  tb_cfg a, b;
  tb_cfg sets[3];
  tb_sym t;
  tb_sym sent[$];
  logic [31:0] slot_before, v;
  longint unsigned slot;
  int code;
  bit stop;
  int unsigned moved[14] = '{0, 6000, 12000, 18000, 32000, 40000, 48000, 56000, 64000, 72000,
                             78000, 86000, 94000, 102000};
  a = ul_cfg(16, 4, 8000);
  b = a.copy();
  b.w[W_PLAYOUT_ADVANCE] = 1000;
  b.w[W_RX_EARLY] = 2500;
  set_deadlines(b, 27000);
  sets[0] = b;
  sets[1] = b.copy();
  set_deadlines(sets[1], 26990);
  sets[2] = a.copy();
  foreach (moved[i]) sets[2].w[W_SYM_OFFSET+i] = moved[i];
  set_deadlines(sets[2], 20990);
  if (sets[2].tmin(4) <= 26000 || a.tmin(4) <= 26000)
    bench_error("the moved offsets leave another span as short as the changeover");
  tready_mode = TREADY_HIGH;
  bring_up(a);
  wr(A_IRQ_ENABLE, IRQ_REFUSED);
  t = sym(enable_q, enable_i);
  stop = 0;
  traffic_safe = a;
  fork
    while (!stop) begin
      changeover_symbol(t, 1);
      sent.push_back(t);
      t = sym_after(t);
    end
    begin
      wait_cycle(cycle_at(sym(t.q + 1, 0).s_ns));
      foreach (sets[n]) begin
        b = sets[n];
        if (b.check_code() != 0 || b.check_code(a) != 14)
          bench_error($sformatf("set %0d: check codes %0d alone, %0d after the active set", n,
                                b.check_code(), b.check_code(a)));
        reg_read(A_APPLIED_SLOT, slot_before);
        commit(b, code, slot);
        if (code != 14) bench_error($sformatf("commit of set %0d gave code %0d, expected 14", n, code));
        wait_cycles(2);
        if (vif.irq_o !== 1'b1) bench_error("irq_o low with REFUSED pending and enabled");
        wr(A_IRQ_STATUS, IRQ_REFUSED);
        wait_cycles(2);
        if (vif.irq_o !== 1'b0) bench_error("irq_o high after REFUSED was cleared");
        reg_read(A_APPLIED_SLOT, v);
        if (v !== slot_before)
          bench_error($sformatf("APPLIED_SLOT moved from %0d to %0d on a refusal", slot_before, v));
        for (int w = 0; w < int'(CFG_WORDS); w++) begin
          if (cfg_word(4 * w) < 0) continue;
          reg_read(A_ACTIVE + 4 * w, v);
          if (v !== (a.w[w] & cfg_mask(w)))
            bench_error($sformatf("active word 0x%03x reads 0x%08x after a refusal, expected 0x%08x",
                                  4 * w, v, a.w[w] & cfg_mask(w)));
        end
        wait_cycles(4000);
      end
      stop = 1;
    end
  join
  traffic_safe = null;
  for (int n = 0; n < 6; n++) begin
    changeover_symbol(t, 1);
    sent.push_back(t);
    t = sym_after(t);
  end
  ul_wait_done(sent[$]);
  wait_played(sent[$]);
  foreach (sent[n])
  if (ul_frames_of(sent[n].label) != 1)
    bench_error($sformatf("symbol %0d sent %0d frames, expected 1", sent[n].label,
                          ul_frames_of(sent[n].label)));
  read_counters();
  expect_counter(C_UL_PACKETS, sent.size());
  expect_counter(C_RX_CONFLICT, 0);
  expect_counter(C_UL_INCOMPLETE, 0);
  expect_counter(C_UL_LATE, 0);
  expect_counter(C_ABANDONED, 0);
endtask

// A commit at the margin of check 14. Contexts allocated under the new set
// for symbols of the old slot expire early_ns before the window open four
// symbols later, 3 or 4 cycles at 11 ns, and that window gets the freed
// context.
task t_ul_changeover_expiry(int unsigned early_ns);
  tb_cfg a, b;
  tb_sym s, t, first, victim;
  tb_sym sent[$];
  int e_cycle, w_cycle;
  bit stop;
  a = ul_cfg(16, 4, 8000);
  b = a.copy();
  b.w[W_PLAYOUT_ADVANCE] = 1000;
  b.w[W_RX_EARLY] = 2500;
  set_deadlines(b, 4 * 8000 - 2000 - 3000 - early_ns);
  if (a.check_code() != 0 || b.check_code(a) != 0)
    bench_error($sformatf("sets refused by the check, codes %0d and %0d", a.check_code(),
                          b.check_code(a)));
  tready_mode = TREADY_HIGH;
  bring_up(a);
  s = sym(enable_q, enable_i);

  // normal traffic up to the start of slot q, then the commit
  t = s;
  while (t.q == s.q || t.i != 0) begin
    changeover_symbol(t, 1);
    t = sym_after(t);
  end
  first = t;
  stop = 0;
  traffic_safe = a;
  fork
    while (!stop) begin
      changeover_symbol(t, 0);
      sent.push_back(t);
      t = sym_after(t);
    end
    begin
      wait_cycle(cycle_at(first.s_ns));
      commit_ok(b);
      stop = 1;
    end
  join
  traffic_safe = null;

  // the first symbol of slot q whose window opens under the new set
  victim = null;
  foreach (sent[n]) begin
    if (victim == null && cycle_at(sent[n].w_ns) > commit_idle_seen + 2) begin
      if (sent[n].q == first.q && sent[n].i + 4 <= 13) victim = sym(sent[n].q, sent[n].i + 4, a);
      if (n > 0 && cycle_at(sent[n-1].w_ns) >= commit_busy_seen - 2)
        bench_error("a window opened while the commit became active");
      e_cycle = cycle_at(sent[n].s_ns + 4 * 8000 - 5000 - early_ns);
    end
  end
  if (victim == null) begin
    bench_error("no expiry of the new set meets a window of the old slot");
  end else begin
    w_cycle = cycle_at(victim.w_ns);
    $display("INFO %s context expiry in cycle %0d, window open of symbol %0d in cycle %0d",
             test_name, e_cycle, victim.label, w_cycle);
    if (w_cycle - e_cycle < 3 || w_cycle - e_cycle > 4)
      bench_error("the expiry did not land 11 ns before the window open");
  end

  // contexts stay live up to the victim, then every symbol drains
  while (victim != null && !(t.q == victim.q && t.i == victim.i)) begin
    changeover_symbol(t, 0);
    t = sym_after(t);
  end
  for (int n = 0; n < 10; n++) begin
    changeover_symbol(t, 1);
    sent.push_back(t);
    t = sym_after(t);
  end
  ul_wait_done(sent[$]);
  wait_played(sent[$]);

  if (victim != null && ul_frames_of(victim.label) != 1)
    bench_error($sformatf("symbol %0d sent %0d frames, expected 1", victim.label,
                          ul_frames_of(victim.label)));
  for (int n = sent.size() - 9; n < sent.size(); n++)
  if (ul_frames_of(sent[n].label) != 1)
    bench_error($sformatf("symbol %0d after the changeover sent %0d frames", sent[n].label,
                          ul_frames_of(sent[n].label)));
  read_counters();
  expect_counter(C_RX_CONFLICT, 0);
  expect_counter(C_UL_INCOMPLETE, 0);
  expect_counter(C_ABANDONED, 0);
endtask

// Within one set a context can be freed at expiry in the cycle the window
// three symbols later opens. At most three contexts are live then, so that
// window gets a free one. The offsets put the free of symbols 1, 5 and 9 one
// cycle before, on and one cycle after the window open of symbols 4, 8 and
// 12. Each expiring symbol is still filling, so its slot is freed with it.
task t_ul_expiry_at_window_open();
  tb_cfg c;
  tb_sym s, n, m, last;
  int w, f, k;
  int expiring[3] = '{1, 5, 9};
  int delta[3] = '{0, -1, 1};  // free cycle minus window-open cycle
  c = ul_cfg(16, 4, 8000);
  c.w[W_SYM_OFFSET+8] = 8 * 8000 + 3;
  c.w[W_SYM_OFFSET+12] = 12 * 8000 - 5;
  set_deadlines(c, 19001);
  if (c.check_code() != 0) bench_error($sformatf("set refused with code %0d", c.check_code()));
  tready_mode = TREADY_HIGH;
  bring_up(c);
  k = int'(c.k_res());
  s = sym(enable_q, enable_i);
  while (s.i != 0 || cycle_at(s.w_ns) - 4 <= vif.cyc) s = sym_after(s);

  foreach (expiring[j]) begin
    n = sym(s.q, expiring[j]);
    m = sym(s.q, expiring[j] + 3);
    w = cycle_at(m.w_ns);
    f = cycle_at(n.s_ns + 19001) - 1;
    $display("INFO %s symbol %0d is freed in cycle %0d, the window of symbol %0d opens in cycle %0d",
             test_name, n.label, f, m.label, w);
    if (f - w != delta[j])
      bench_error($sformatf("free cycle %0d lies %0d cycles from the window open %0d, meant %0d", f,
                            f - w, w, delta[j]));
    wait_cycle(cycle_at(n.w_ns) - 4);
    ul_describe_all(n, 4);
    comb_send(n, f - k / 2, -1, 1);
    wait_cycle(w - 4);
    ul_describe_all(m, 4);
    comb_send(m, cycle_at(m.s_ns) + 8);
  end

  // the contexts and slots keep turning over
  last = sym(s.q + 1, 0);
  for (int i = 0; i < 4; i++) begin
    last = sym(s.q + 1, i);
    wait_cycle(cycle_at(last.w_ns) - 4);
    ul_describe_all(last, 4);
    comb_send(last, cycle_at(last.s_ns) + 8);
  end
  ul_wait_done(last);

  foreach (expiring[j]) begin
    n = sym(s.q, expiring[j]);
    m = sym(s.q, expiring[j] + 3);
    if (ul_frames_of(n.label) != 0 || ul_frames_of(n.label, 1) != 0)
      bench_error($sformatf("expired symbol %0d sent frames", n.label));
    if (ul_frames_of(m.label) != 4)
      bench_error($sformatf("symbol %0d, whose window opened with the free, sent %0d frames, expected 4",
                            m.label, ul_frames_of(m.label)));
  end
  for (int i = 0; i < 4; i++)
  if (ul_frames_of(sym(s.q + 1, i).label) != 4)
    bench_error($sformatf("symbol %0d of the next slot sent %0d frames, expected 4",
                          sym(s.q + 1, i).label, ul_frames_of(sym(s.q + 1, i).label)));
  read_counters();
  expect_counter(C_RX_ACCEPT_C, 3 * 8 + 4 * 4);
  expect_counter(C_RX_CONFLICT, 0);
  expect_counter(C_UL_LATE, 3 * 4);
  expect_counter(C_UL_INCOMPLETE, 3);
  expect_counter(C_UL_OVERRUN, 0);
  expect_counter(C_UL_KILLED, 0);
  expect_counter(C_UL_PACKETS, 3 * 4 + 4 * 4);
endtask

// A commit shortens every UL deadline by two symbol spacings, so a context
// allocated under the old table expires in the same cycle as the one two
// symbols later allocated under the new table: n - 1 with n + 1, then n with
// n + 2, where n is the last symbol whose window opens under the old set.
// Four contexts are live at the first such expiry. The margin of check 14 is
// chosen so that the window four symbols after each pair opens gap cycles
// after the free. Both contexts of a pair are freed in that cycle, the
// window gets one of them and its symbol is sent. The symbols around the
// commit get no combiner data, and their sections count late.
task t_ul_expiries_together(int gap);
  tb_cfg a, b;
  tb_sym t, n0, first;
  tb_sym sent[$], held[$], all[$];
  int margin_ns, old_deadline, new_deadline, after, f, w;
  bit committing, resolved, stop;
  margin_ns = 11;
  while ((8 * margin_ns) / 25 + 1 < gap) margin_ns++;
  a = ul_cfg(16, 4, 4800);
  old_deadline = 4 * 4800 - int'(a.rx_early() + a.pa()) - margin_ns;
  new_deadline = old_deadline - 2 * 4800;
  set_deadlines(a, old_deadline);
  b = a.copy();
  set_deadlines(b, new_deadline);
  if (a.check_code() != 0 || b.check_code(a) != 0)
    bench_error($sformatf("sets refused by the check, codes %0d and %0d", a.check_code(),
                          b.check_code(a)));
  tready_mode = TREADY_HIGH;
  bring_up(a);
  t = sym(enable_q, enable_i);
  while (t.i != 0 || cycle_at(t.w_ns) - 4 <= vif.cyc) t = sym_after(t);
  first = t;

  // Symbols whose window opens between the commit and its resolution are
  // held, and so are the first two whose window opens after it
  committing = 0;
  resolved = 0;
  stop = 0;
  after = 0;
  fork
    while (!stop) begin
      bit hold;
      wait_cycle(cycle_at(t.w_ns) - 4);
      ul_describe_all(t, 4);
      if (resolved && cycle_at(t.w_ns) > commit_idle_seen) after++;
      hold = (committing && !resolved) || (resolved && after <= 2);
      if (hold) begin
        held.push_back(t);
      end else begin
        comb_send(t, cycle_at(t.s_ns) + 8);
        sent.push_back(t);
      end
      all.push_back(t);
      if (after >= 8) stop = 1;
      t = sym_after(t);
    end
    begin
      wait_cycle(cycle_at(first.s_ns));
      committing = 1;
      commit_ok(b);
      foreach (held[k]) if (cycle_at(held[k].w_ns) > commit_idle_seen) after++;
      resolved = 1;
    end
  join
  ul_wait_done(all[$]);
  wait_played(all[$]);

  // n is the last symbol whose window opened before the commit became active
  n0 = null;
  foreach (all[k]) begin
    int c_w = cycle_at(all[k].w_ns);
    if (c_w >= commit_busy_seen - 8 && c_w <= commit_idle_seen + 8)
      bench_error($sformatf("the window of symbol %0d opened while the commit resolved",
                            all[k].label));
    if (c_w < commit_busy_seen && k >= 1 && k + 4 < all.size()) n0 = all[k];
  end
  if (n0 == null) begin
    bench_error("no symbol before the commit with four after it");
  end else begin
    int k0;
    k0 = -1;
    foreach (all[k]) if (all[k] == n0) k0 = k;
    for (int p = 0; p < 2; p++) begin
      tb_sym older, newer, opener;
      older  = all[k0-1+p];
      newer  = all[k0+1+p];
      opener = all[k0+3+p];
      f = cycle_at(older.s_ns + old_deadline) - 1;
      w = cycle_at(opener.w_ns);
      $display("INFO %s symbols %0d and %0d are freed in cycle %0d, the window of %0d opens in %0d",
               test_name, older.label, newer.label, f, opener.label, w);
      if (cycle_at(newer.s_ns + new_deadline) - 1 != f)
        bench_error($sformatf("symbols %0d and %0d do not expire in one cycle", older.label,
                              newer.label));
      if (w - f != gap)
        bench_error($sformatf("the window of symbol %0d opens %0d cycles after the free, meant %0d",
                              opener.label, w - f, gap));
      foreach (held[k])
      if (held[k] == opener) bench_error($sformatf("symbol %0d was held", opener.label));
      if (ul_frames_of(older.label) != 0 || ul_frames_of(newer.label) != 0)
        bench_error($sformatf("symbols %0d and %0d sent frames", older.label, newer.label));
    end
  end
  foreach (sent[k])
  if (ul_frames_of(sent[k].label) != 4)
    bench_error($sformatf("symbol %0d sent %0d frames, expected 4", sent[k].label,
                          ul_frames_of(sent[k].label)));
  read_counters();
  expect_counter(C_RX_ACCEPT_C, 4 * all.size());
  expect_counter(C_RX_CONFLICT, 0);
  expect_counter(C_UL_LATE, 4 * held.size());
  expect_counter(C_UL_PACKETS, 4 * sent.size());
  expect_counter(C_UL_INCOMPLETE, 0);
  expect_counter(C_UL_OVERRUN, 0);
  expect_counter(C_UL_KILLED, 0);
endtask

// One symbol of the changeover tests: a DL section on layer 0, a UL
// descriptor on stream 0, and the combiner's symbol if asked
task changeover_symbol(inout tb_sym t, input bit with_combiner);
  tb_cfg cfg;
  // a commit that resolves while we wait can move the window later
  for (int pass = 0; pass < 2; pass++) begin
    cfg = cfg_of_slot(t.q);
    t = sym(t.q, t.i, cfg);
    wait_cycle(cycle_at(t.w_ns) - 4);
  end
  send_section(0, t, 0, 0, cfg.prbs(), cfg.max_pkt_prbs(), cycle_at(t.w_ns) + 1);
  ul_describe(t, 0, 0, 0, cfg.prbs());
  if (with_combiner) comb_send(t, cycle_at(t.s_ns) + 8);
endtask

task run_concurrent_test(string name);
  case (name)
    "top_counter_clear_same_cycle": t_counter_clear_same_cycle();
    "top_busy_writes": t_busy_writes();
    "top_step_commit_waiting": t_step_commit_waiting();
    "top_step_during_clear": t_step_during_clear();
    "top_section_back_to_back": t_section_back_to_back();
    "top_ul_first_after_last_column": t_ul_first_after_last_column();
    "top_ul_expiry_at_start": t_ul_expiry_at_start();
    "top_ul_overrun_at_start": t_ul_overrun_at_start();
    "top_ul_first_beat_at_expiry_m3": t_ul_first_beat_at_expiry(-3);
    "top_ul_first_beat_at_expiry_m2": t_ul_first_beat_at_expiry(-2);
    "top_ul_first_beat_at_expiry_m1": t_ul_first_beat_at_expiry(-1);
    "top_ul_first_beat_at_expiry_0": t_ul_first_beat_at_expiry(0);
    "top_ul_first_beat_at_expiry_p1": t_ul_first_beat_at_expiry(1);
    "top_ul_first_beat_at_expiry_p2": t_ul_first_beat_at_expiry(2);
    "top_ul_first_beat_at_expiry_p3": t_ul_first_beat_at_expiry(3);
    "top_ul_descriptor_at_free": t_ul_descriptor_at_free();
    "top_ul_descriptor_at_step": t_ul_descriptor_at_step();
    "top_ul_expiry_window_changeover": t_ul_changeover_refused();
    "top_ul_expiry_before_window_changeover": t_ul_changeover_expiry(11);
    "top_ul_expiry_at_window_open": t_ul_expiry_at_window_open();
    "top_ul_expiries_together_4": t_ul_expiries_together(4);
    "top_ul_expiries_together_5": t_ul_expiries_together(5);
    default: bench_error($sformatf("unknown test %s", name));
  endcase
endtask
