// COMMON STEPS

// Reset, initial clear, configuration and enable
task bring_up(tb_cfg cfg, longint unsigned start_ns = 64'd1_000_000_000);
  timeline_start(vif.cyc + 2, start_ns);
  apply_reset();
  wait_ready();
  commit_ok(cfg);
  enable_schedule();
endtask

// Whole-carrier traffic for count symbols from s on, returns the symbol after
task run_symbols(inout tb_sym s, input int count, input int gap_pct = 0,
                 input int unsigned layer_mask = 16'hFFFF);
  for (int n = 0; n < count; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    send_symbol(s, gap_pct, layer_mask);
    s = sym_after(s, s.cfg);
  end
endtask

// Waits until symbol s has played
task wait_played(tb_sym s);
  wait_cycle(cycle_at(s.p_ns) + int'(s.cfg.k_res()) + 40);
endtask

// Background traffic with a configuration per slot. While a commit is
// unresolved it sends only what both sets accept.
tb_cfg traffic_safe;
int unsigned traffic_data_mask;
int unsigned traffic_desc_mask;
int traffic_gap;
bit traffic_stop;

function tb_cfg cfg_of_slot(longint unsigned q);
  tb_cfg cfg;
  cfg = null;
  if (model.commit_pending && traffic_safe != null) return traffic_safe;
  for (int e = 0; e < model.epoch_slot_q.size(); e++)
  if (model.epoch_slot_q[e] <= q) cfg = model.epoch_cfg_q[e];
  return cfg;
endfunction

task traffic_loop(tb_sym first, int stop_cycle);
  tb_sym s;
  s = first;
  while (!traffic_stop && cycle_at(
      s.w_ns
  ) < stop_cycle) begin
    tb_cfg cfg;
    int c;
    wait_cycle(cycle_at(s.w_ns) - 4);
    cfg = cfg_of_slot(s.q);
    s   = sym(s.q, s.i, cfg);
    c   = cycle_at(s.w_ns) + 1;
    for (int l = 0; l < int'(cfg.layers()); l++)
    if (traffic_desc_mask[l])
      send_section(l, s, l, 0, cfg.prbs(), cfg.max_pkt_prbs(), c, traffic_gap,
                   traffic_data_mask[l]);
    s = sym_after(s, cfg);
  end
endtask

// TESTS

// Register map, reset values, PSLVERR, and an access in the first cycle after reset
task t_reset_values();
  int unsigned unmapped[11] = '{
      'h020,
      'h0FC,
      'h13C,
      'h178,
      'h17C,
      'h1C0,
      'h23C,
      'h2C0,
      'h34C,
      'h400,
      'hFFC
  };
  int unsigned read_only[7] = '{
      A_ID,
      A_STATUS,
      A_APPLIED_SLOT,
      A_CHECK_CODE,
      A_MAX_PKT_PRBS,
      A_ACTIVE,
      A_ACTIVE + 4
  };
  logic [31:0] v;
  tb_cfg bad;
  int c;
  timeline_start(vif.cyc + 2, 64'd5_000_000_000);
  apply_reset(6);
  // AXIS beat and APB setup in the first cycle after reset
  send(cplane(2, 0, 0, 0, 0, 1, 7), rst_release, 1);
  wait_cycle(rst_release - 1);
  reg_read(A_ID, v);
  reg_read(A_STATUS, v);
  if (v !== 0) bench_error($sformatf("STATUS reads 0x%0x right after reset, expected 0", v));
  reg_read(A_CTRL, v);
  if (v !== 0) bench_error($sformatf("CTRL reads 0x%0x after reset", v));
  reg_read(A_APPLIED_SLOT, v);
  if (v !== 0) bench_error($sformatf("APPLIED_SLOT reads 0x%0x after reset", v));
  reg_read(A_IRQ_STATUS, v);
  if (v !== 0) bench_error($sformatf("IRQ_STATUS reads 0x%0x after reset", v));
  reg_read(A_IRQ_ENABLE, v);
  if (v !== 0) bench_error($sformatf("IRQ_ENABLE reads 0x%0x after reset", v));
  reg_read(A_CHECK_CODE, v);
  if (v !== 0) bench_error($sformatf("CHECK_CODE reads 0x%0x after reset", v));
  reg_read(A_MAX_PKT_PRBS, v);
  if (v !== 187) bench_error($sformatf("MAX_PKT_PRBS reads %0d after reset", v));
  for (int w = 0; w < int'(CFG_WORDS); w++) begin
    if (cfg_word(4 * w) < 0) continue;
    reg_read(A_SHADOW + 4 * w, v);
    reg_read(A_ACTIVE + 4 * w, v);
    if ((v & cfg_mask(w)) !== shadow.w[w])
      bench_error($sformatf(
                  "active 0x%03x reads 0x%08x after reset, expected 0x%08x",
                  A_ACTIVE + 4 * w,
                  v,
                  shadow.w[w]
                  ));
  end
  read_counters();

  // unmapped addresses and read-only registers
  foreach (unmapped[n]) begin
    reg_read(unmapped[n], v);
    wr(unmapped[n], 32'hFFFF_FFFF);
  end
  foreach (read_only[n]) wr(read_only[n], 32'h1234_5678);
  reg_read(A_ID, v);
  reg_read(A_ACTIVE + 4, v);
  if (v !== 500000) bench_error($sformatf("active SLOT_PERIOD changed by a refused write: %0d", v));
  reg_read(A_MAX_PKT_PRBS, v);
  if (v !== 187) bench_error("MAX_PKT_PRBS changed by a refused write");
  // address bits 1:0 are ignored
  reg_read(A_ID + 1, v);
  reg_read(A_ID + 3, v);

  // byte strobes on a read-write register
  reg_write(A_SHADOW + 4 * W_SLOT_PERIOD, 32'hAABB_CCDD, 4'b0010, c);
  reg_read(A_SHADOW + 4 * W_SLOT_PERIOD, v);
  reg_write(A_SHADOW + 4 * W_SLOT_PERIOD, 32'd500000, 4'hF, c);
  reg_write(A_IRQ_ENABLE, 32'h0000_0007, 4'b0001, c);
  reg_read(A_IRQ_ENABLE, v);
  if (v[2:0] !== 3'b111) bench_error($sformatf("IRQ_ENABLE reads 0x%0x", v));

  // the initial clear ends and READY rises
  wait_ready();

  // a refused set raises REFUSED and vif.irq_o, the active set stays
  bad = shadow.copy();
  bad.set_carrier(8, 0);
  begin
    int code;
    longint unsigned slot;
    commit(bad, code, slot);
  end
  wait_cycles(2);
  if (vif.irq_o !== 1'b1) bench_error("irq_o low with REFUSED pending and enabled");
  wr(A_IRQ_STATUS, IRQ_REFUSED);
  wait_cycles(2);
  if (vif.irq_o !== 1'b0) bench_error("irq_o high after REFUSED was cleared");
  reg_read(A_ACTIVE, v);
  if (v !== 32'h0010_0113) bench_error($sformatf("active CARRIER 0x%0x after a refused commit", v));
  wr(A_SHADOW, 32'h0010_0113);

  // a time step while stopped is counted and flagged
  timeline_step(vif.cyc + 4, 64'd7_000_000_000);
  wait_cycles(40);
  reg_read(A_IRQ_STATUS, v);
  if (!v[2]) bench_error("IRQ_STATUS.TIME_STEP not set by a step");
  wr(A_IRQ_STATUS, IRQ_TIME_STEP);
  expect_counter(C_TIME_STEPS, 1);
  expect_counter(C_RX_FRAMES, 1);
  expect_counter(C_RX_EARLY, 1);
  wr(A_COUNTER + 4 * C_RX_FRAMES, 0);
  expect_counter(C_RX_FRAMES, 0);
  read_counters();
endtask

// Default slot with the reset offset table, first beats across two slots
task t_normal_cp();
  tb_cfg c;
  tb_sym s;
  longint unsigned start;
  c = small_cfg();
  for (int i = 0; i < 14; i++) c.w[W_SYM_OFFSET+i] = 32'(normal_cp_offset(i));
  c.w[W_SLOT_PERIOD] = 500000;
  c.w[W_RX_EARLY] = 3000;
  // start late in a slot so two slot boundaries are crossed
  start = 64'd2_000_000_000 + 400000;
  bring_up(c, start);
  s = sym(enable_q, enable_i);
  run_symbols(s, 22, 20);
  wait_played(s);
  read_counters();
endtask

// Unequal symbol lengths, first beats across two slots
task t_unequal_offsets();
  tb_cfg c;
  tb_sym s;
  c = small_cfg();
  unequal_offsets(c);
  bring_up(c, 64'd3_000_000_000 + 40000);
  s = sym(enable_q, enable_i);
  run_symbols(s, 30, 0);
  wait_played(s);
  read_counters();
endtask

// Every layer count from 1 to 16
task t_layers_1_to_16();
  tb_cfg c;
  tb_sym s;
  timeline_start(vif.cyc + 2, 64'd4_000_000_000);
  apply_reset();
  wait_ready();
  for (int l = 1; l <= 16; l++) begin
    c = small_cfg(8, l);
    commit_ok(c);
    enable_schedule();
    s = sym(enable_q, enable_i);
    run_symbols(s, 2, (l % 2) ? 0 : 25);
    wait_played(s);
    disable_schedule();
    read_counters();
  end
endtask

// Every rotation: start PRBs giving each k_s mod 16, on every stream
task t_rotation_all();
  tb_cfg c;
  tb_sym s;
  int starts[4] = '{0, 1, 3, 6};
  int counts[4] = '{1, 2, 3, 10};
  c = small_cfg(16, 16);
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 6; n++) begin
    int cw;
    wait_cycle(cycle_at(s.w_ns) - 4);
    cw = cycle_at(s.w_ns) + 1;
    for (int l = 0; l < 16; l++) begin
      for (int e = 0; e < 4; e++) begin
        int st = (starts[e] + n) % 6;
        send_section(l, s, 4 * n + e, st, counts[e], (n % 2) ? 2 : 30, cw, (n >= 3) ? 20 : 0);
      end
    end
    s = sym_after(s);
  end
  wait_played(s);
  read_counters();
endtask

// Sections ending mid-row in PRB 274
task t_prb274_midrow();
  tb_cfg c;
  tb_sym s;
  c = full_cfg(3);
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 3; n++) begin
    int cw;
    wait_cycle(cycle_at(s.w_ns) - 4);
    cw = cycle_at(s.w_ns) + 1;
    send_section(0, s, 0, 0, 275, 187, cw);
    send_section(1, s, 1, 270, 5, 187, cw);
    send_section(1, s, 2, 274, 1, 187, cw);
    send_section(1, s, 3, 100 + n, 7, 3, cw);
    send_section(2, s, 0, 273 - n, 2 + n, 1, cw);
    s = sym_after(s);
  end
  wait_played(s);
  read_counters();
endtask

// A 275-PRB section in several packets at one MTU, descriptors over the MTU
task split_at_mtu(int unsigned mtu);
  tb_cfg c;
  tb_sym s;
  c = full_cfg(4);
  c.w[W_MTU] = mtu;
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 3; n++) begin
    int cw;
    wait_cycle(cycle_at(s.w_ns) - 4);
    cw = cycle_at(s.w_ns) + 1;
    for (int l = 0; l < 4; l++)
    send_section(l, s, l, 0, 275, c.max_pkt_prbs(), cw, n == 1 ? 15 : 0);
    // UL descriptor of the whole carrier
    send(cplane(3, 0, s.label, 0, 0, 275, next_seq(3, 0)), cw);
    // one PRB over the packet limit is malformed, and does not use a sequence number
    send(uplane(3, s.label, 3, 0, c.max_pkt_prbs() + 1, seq_next[0][3]), cw);
    s = sym_after(s);
  end
  wait_played(s);
  read_counters();
endtask

task t_split_mtu9000();
  split_at_mtu(9000);
endtask

task t_split_mtu1500();
  split_at_mtu(1500);
endtask

// Packets on the first and last cycle of a window, and the next packet in
// sequence after a late one
task t_window_edges();
  tb_cfg c;
  tb_sym s, t;
  c = small_cfg(8, 4);
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 4; n++) begin
    int cw, cc;
    t  = sym_after(s);
    cw = cycle_at(s.w_ns);
    cc = cycle_at(s.c_ns);
    wait_cycle(cw - 30);
    wait_tx_idle();
    // one cycle early, then on the opening cycle
    send(cplane(2, 0, s.label, 0, 0, 8, next_seq(2, 0)), cw - 1, 1);
    send(cplane(2, 0, s.label, 0, 0, 8, next_seq(2, 0)), cw, 1);
    send(uplane(0, s.label, 0, 0, 8, next_seq(1, 0)), cw + 1, 1);
    send(cplane(2, 1, s.label, 1, 0, 8, next_seq(2, 1)), cw + 3, 0);
    send(cplane(2, 2, s.label, 2, 0, 8, next_seq(2, 2)), cw + 3, 0);
    send(uplane(1, s.label, 1, 0, 4, next_seq(1, 1)), cw + 3, 0);
    wait_cycle(cc - 40);
    wait_tx_idle();
    // on the last cycle of the window, then on or just after the closing cycle
    if (n % 2 == 0) begin
      send(cplane(2, 3, s.label, 3, 0, 8, next_seq(2, 3)), cc - 1, 1);
      send(uplane(2, s.label, 2, 0, 8, next_seq(1, 2)), cc, 1);
    end else begin
      send(uplane(1, s.label, 1, 4, 4, next_seq(1, 1)), cc - 1, 1);
      send(uplane(2, s.label, 2, 0, 8, next_seq(1, 2)), cc + 3, 1);
    end
    // the next symbol's packet of stream 2 follows the late one in sequence
    wait_cycle(cycle_at(t.w_ns) - 4);
    send(cplane(2, 2, t.label, 2, 0, 8, next_seq(2, 2)), cycle_at(t.w_ns) + 1);
    send(uplane(2, t.label, 2, 0, 8, next_seq(1, 2)), cycle_at(t.w_ns) + 1);
    s = sym_after(t);
  end
  wait_played(s);
  read_counters();
  expect_counter(C_RX_LATE, 4);
  expect_counter(C_RX_EARLY, 4);
endtask

// Missing and duplicated sections, and a repeated packet inside a section
task t_missing_duplicate();
  tb_cfg c;
  tb_sym s;
  int cw;
  int unsigned q;
  c = small_cfg(8, 4);
  bring_up(c);
  s = sym(enable_q, enable_i);
  wait_cycle(cycle_at(s.w_ns) - 4);
  cw = cycle_at(s.w_ns) + 1;
  // stream 0: descriptor without data, missing
  send(cplane(2, 0, s.label, 0, 0, 8, next_seq(2, 0)), cw);
  // stream 1: the same packet twice, the second a duplicate by sequence
  send(cplane(2, 1, s.label, 1, 0, 8, next_seq(2, 1)), cw);
  q = next_seq(1, 1);
  send(uplane(1, s.label, 1, 0, 8, q), cw);
  send(uplane(1, s.label, 1, 0, 8, q), cw);
  // stream 2: a repeated packet with a new number is a duplicate by PRB, then the rest
  send(cplane(2, 2, s.label, 2, 0, 8, next_seq(2, 2)), cw);
  send(uplane(2, s.label, 2, 0, 4, next_seq(1, 2)), cw);
  send(uplane(2, s.label, 2, 0, 4, next_seq(1, 2)), cw);
  send(uplane(2, s.label, 2, 4, 4, next_seq(1, 2)), cw);
  // stream 3: a gap leaves the section incomplete, a second descriptor conflicts
  send(cplane(2, 3, s.label, 3, 0, 8, next_seq(2, 3)), cw);
  send(cplane(2, 3, s.label, 7, 0, 8, next_seq(2, 3)), cw);
  send(uplane(3, s.label, 3, 0, 4, next_seq(1, 3)), cw);
  send(uplane(3, s.label, 3, 6, 2, next_seq(1, 3)), cw);
  // unmatched: no descriptor, another section id, outside the section
  send(uplane(3, s.label, 2, 0, 2, next_seq(1, 3)), cw);
  send(uplane(3, s.label, 7, 0, 2, next_seq(1, 3)), cw);
  send(cplane(2, 0, s.label, 1, 2, 2, next_seq(2, 0)), cw);
  send(uplane(0, s.label, 1, 3, 2, next_seq(1, 0)), cw);
  // sequence 64 behind is a duplicate, 65 behind is out of sequence
  send(uplane(1, s.label, 1, 0, 8, (seq_next[0][1] - 64) & 16'hFFFF), cw);
  send(uplane(1, s.label, 1, 0, 8, (seq_next[0][1] - 65) & 16'hFFFF), cw);
  seq_next[0][1] = (seq_next[0][1] - 64) & 16'hFFFF;
  s = sym_after(s);
  run_symbols(s, 3);
  wait_played(s);
  read_counters();
  expect_counter(C_DL_MISSING, 3);
  expect_counter(C_RX_CONFLICT, 1);
  expect_counter(C_RX_UNMATCHED, 3);
  expect_counter(C_RX_OUT_OF_SEQ, 1);
  expect_counter(C_RX_DUPLICATE, 3);
endtask

// Layer count and carrier size changed under traffic, sections missing on the high layers
task t_layers_change();
  tb_cfg c16, c4, c16b, c_prb;
  tb_sym s;
  int until_cycle;
  c16 = small_cfg(8, 16);
  bring_up(c16);
  s = sym(enable_q, enable_i);
  traffic_stop = 0;
  traffic_gap = 0;
  traffic_desc_mask = 16'hFFFF;
  traffic_data_mask = 16'hFFFF;
  until_cycle = cycle_at(s.w_ns) + 4 * 21504;
  fork
    traffic_loop(s, until_cycle);
    begin
      wait_cycles(6000);
      c4 = small_cfg(8, 4);
      traffic_safe = c4;
      commit_ok(c4);
      wait_cycles(22000);
      // back to 16 layers: data on layers 0 to 3, descriptors without data on 4 to 7
      c16b = small_cfg(8, 16);
      traffic_desc_mask = 16'h00FF;
      traffic_data_mask = 16'h000F;
      traffic_safe = c4;
      commit_ok(c16b);
      wait_cycles(22000);
      c_prb = small_cfg(16, 16);
      traffic_safe = small_cfg(8, 16);
      commit_ok(c_prb);
    end
  join
  traffic_safe = null;
  wait_cycles(2000);
  read_counters();
endtask

// Time step during receive, next window right after the hold-off
task t_step_receive();
  tb_cfg c;
  tb_sym s, n2;
  int cp, cs;
  longint unsigned t_new;
  logic [31:0] v;
  c = small_cfg(64, 2);
  c.w[W_RX_EARLY] = 1560;
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 3);
  // a long packet of stream 1 is on the wire when the step comes
  wait_cycle(cycle_at(s.w_ns) - 4);
  wait_tx_idle();
  cp = cycle_at(s.w_ns) + 2;
  send(cplane(2, 1, s.label, 1, 0, 64, next_seq(2, 1)), cp - 1, 1);
  send(uplane(1, s.label, 1, 0, 64, next_seq(1, 1)), cp, 1);
  // the first symbol after the step opens its window 2 ns after the hold-off
  n2 = sym(s.q + 40, 3);
  t_new = n2.w_ns - HOLDOFF_NS - 2;
  cs = cp + 20 - int'(TIME_LATENCY);
  wait_cycle(cs - 2);
  timeline_step(cs, t_new);
  wait_cycle(cycle_at(n2.w_ns) - 4);
  if (cycle_at(n2.w_ns) - (cs + int'(TIME_LATENCY)) > 3530)
    bench_error("step test: the next window is not right after the hold-off");
  s = n2;
  wait_tx_idle();
  send(cplane(2, 0, s.label, 0, 0, 64, next_seq(2, 0)), cycle_at(s.w_ns), 1);
  send(uplane(0, s.label, 0, 0, 64, next_seq(1, 0)), cycle_at(s.w_ns) + 1, 1);
  s = sym_after(s);
  run_symbols(s, 3);
  wait_played(s);
  reg_read(A_IRQ_STATUS, v);
  if (!v[2]) bench_error("IRQ_STATUS.TIME_STEP not set");
  read_counters();
  expect_counter(C_DL_UNDERRUN, 1);
  expect_counter(C_TIME_STEPS, 1);
endtask

// Time step during play-out, forward and then back, and between prefetch and play-out
task t_step_playout();
  tb_cfg c;
  tb_sym s, n2;
  int cs;
  c = small_cfg(64, 2);
  c.w[W_RX_EARLY] = 1560;
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 2);
  // forward, in the middle of a play-out
  cs = cycle_at(s.p_ns) + 300 - int'(TIME_LATENCY);
  n2 = sym(s.q + 3, 9);
  wait_cycle(cs - 2);
  timeline_step(cs, n2.w_ns - HOLDOFF_NS - 1);
  s = n2;
  run_symbols(s, 2);
  // back, in the middle of the next play-out
  cs = cycle_at(s.p_ns) + 500 - int'(TIME_LATENCY);
  n2 = sym(s.q - 2, 5);
  wait_cycle(cs - 2);
  timeline_step(cs, n2.w_ns - HOLDOFF_NS - 3);
  s = n2;
  run_symbols(s, 2);
  // forward again, after the prefetch and before the first beat
  cs = cycle_at(s.p_ns) - 10 - int'(TIME_LATENCY);
  n2 = sym(s.q + 7, 0);
  wait_cycle(cs - 2);
  timeline_step(cs, n2.w_ns - HOLDOFF_NS - 2);
  s = n2;
  run_symbols(s, 3);
  wait_played(s);
  read_counters();
  expect_counter(C_TIME_STEPS, 3);
endtask

// A packet held by the MAC past its prefetch until its slot serves a later
// symbol, then the same across a time step
task t_stalled_packet_reuse();
  tb_cfg c;
  tb_sym s, later, n2;
  tb_frame f;
  int cw, cs;
  c = small_cfg(16, 2);
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 2);
  wait_cycle(cycle_at(s.w_ns) - 4);
  wait_tx_idle();
  cw = cycle_at(s.w_ns) + 1;
  later = sym_after(sym_after(sym_after(s)));
  send_section(1, s, 1, 0, 16, 187, cw);
  send(cplane(2, 0, s.label, 0, 0, 16, next_seq(2, 0)), cw);
  f = uplane(0, s.label, 0, 0, 16, next_seq(1, 0));
  f.pause_beat = 5;
  f.pause_cycles = cycle_at(later.w_ns) + 60 - cw;
  send(f, cw);
  $display(
      "INFO %s packet of symbol %0d held until after the window of symbol %0d opens (cycle %0d)",
      test_name, s.label, later.label, cycle_at(later.w_ns));
  s = sym_after(later);
  run_symbols(s, 3);

  // the same stall across a time step
  wait_cycle(cycle_at(s.w_ns) - 4);
  wait_tx_idle();
  cw = cycle_at(s.w_ns) + 1;
  n2 = sym(s.q + 5, 2);
  f  = uplane(1, s.label, 1, 0, 16, next_seq(1, 1));
  send(cplane(2, 1, s.label, 1, 0, 16, next_seq(2, 1)), cw);
  f.pause_beat   = 3;
  f.pause_cycles = 3600 + 200;
  send(f, cw);
  cs = cw + 40;
  wait_cycle(cs - 2);
  timeline_step(cs, n2.w_ns - HOLDOFF_NS - 2);
  $display(
      "INFO %s packet of symbol %0d held across a step in cycle %0d, first symbol after it %0d",
      test_name, s.label, cs + int'(TIME_LATENCY), n2.label);
  s = sym_after(n2);
  run_symbols(s, 3);
  wait_played(s);
  read_counters();
  expect_counter(C_DL_UNDERRUN, 2);
endtask

// The 152-PRB set of the play-out tests, on the limit of rule 11 with its
// lead of 288 ns
function tb_cfg long_cfg();
  tb_cfg c;
  c = small_cfg(152, 1);
  c.set_even(6000);
  c.w[W_PREFETCH_LEAD] = 288;
  c.w[W_RX_LATE] = 800;
  c.w[W_RX_EARLY] = 1800;
  return c;
endfunction

// The 8-PRB set whose first symbol after a changeover from the long set at
// slot q has its prefetch offset cycles after the last long beat, or null
function tb_cfg short_cfg_at(tb_cfg c_long, longint unsigned q, int offset);
  for (int lead = 280; lead <= 330; lead++) begin
    tb_cfg g;
    tb_sym n0, n1;
    g = c_long.copy();
    g.set_carrier(8, 1);
    g.w[W_PREFETCH_LEAD] = 32'(lead);
    n0 = sym(q - 1, 13, c_long);
    n1 = sym(q, 0, g);
    if (cycle_at(n1.f_ns) == cycle_at(n0.p_ns) + int'(c_long.k_res()) - 1 + offset &&
        g.check_code(c_long) == 0)
      return g;
  end
  return null;
endfunction

// Changeovers from 152-PRB to 8-PRB symbols. The lead of the short set puts
// the prefetch of its first symbol one cycle before the last beat of the long
// symbol ahead of it, on that beat, and one cycle after it. The play-out rule
// abandons the short symbol in the first two cases and plays it in the third.
task t_prefetch_on_last_beat();
  tb_cfg c_long, c_short;
  tb_sym n0, n1;
  int k, cp, lb, pn, end_cycle;
  int abandoned, played, missing;
  bit plays;
  logic [31:0] v;
  string probe;
  c_long = long_cfg();
  k = int'(c_long.k_res());
  timeline_start(vif.cyc + 2, 64'd1_000_000_000);
  apply_reset();
  wait_ready();
  commit_ok(c_long);
  enable_schedule();
  expect_rules = 3'b001;

  for (int offset = -1; offset <= 1; offset++) begin
    plays = (offset > 0);
    if (offset > -1) commit_ok(c_long);
    c_short = short_cfg_at(c_long, enable_q + 8, offset);
    if (c_short == null) begin
      bench_error($sformatf("no prefetch lead puts the prefetch %0d cycles after the last beat",
                            offset));
      return;
    end
    commit_ok(c_short);
    n0 = sym(last_applied_slot - 1, 13, c_long);
    n1 = sym(last_applied_slot, 0, c_short);
    cp = cycle_at(n0.p_ns);
    lb = cp + k - 1;
    pn = cycle_at(n1.p_ns);
    probe = $sformatf("prefetch at the last beat %s%0d", offset < 0 ? "- " : "+ ",
                      offset < 0 ? -offset : offset);
    if (cycle_at(n0.w_ns) < vif.cyc + 8)
      bench_error($sformatf("%s: new set applies from slot %0d, too early", probe,
                            last_applied_slot));
    if (cycle_at(n1.f_ns) != lb + offset)
      bench_error($sformatf("%s: prefetch of symbol %0d in cycle %0d, last beat in %0d", probe,
                            n1.label, cycle_at(n1.f_ns), lb));
    $display("INFO %s %s: symbol %0d plays from cycle %0d to %0d, symbol %0d prefetch lead %0d",
             test_name, probe, n0.label, cp, lb, n1.label, c_short.lead());

    // data for the long symbol, a section without data for the short one
    wait_cycle(cycle_at(n0.w_ns) - 4);
    send_symbol(n0);
    send(cplane(2, 0, n1.label, 1, 0, 8, next_seq(2, 0)), cycle_at(n1.w_ns) + 1);
    end_cycle = pn + 96 + 40;
    fork
      watch_precoder(cp - 4, end_cycle);
      begin
        wait_cycle(cp + 100);
        reg_read(A_COUNTER + 4 * C_ABANDONED, v);
        abandoned = int'(v);
        reg_read(A_COUNTER + 4 * C_DL_PLAYED, v);
        played = int'(v);
        reg_read(A_COUNTER + 4 * C_DL_MISSING, v);
        missing = int'(v);
      end
    join

    // the long symbol whole, the short one whole or not at all
    for (int c = cp - 4; c <= end_cycle; c++) begin
      if (c >= cp && c <= lb) expect_precoder(probe, c, 1, c == cp, c == lb, 0, n0.label);
      else if (plays && c >= pn && c < pn + 96)
        expect_precoder(probe, c, 1, c == pn, c == pn + 95, 0, n1.label);
      else expect_precoder(probe, c, 0, 0, 0, 0, 0);
    end
    expect_counter(C_ABANDONED, abandoned + (plays ? 0 : 1));
    expect_counter(C_DL_PLAYED, played + 1 + (plays ? 1 : 0));
    expect_counter(C_DL_MISSING, missing + (plays ? 1 : 0));
    read_counters();
  end
endtask

// The long set on the limit of rule 11 with PTP time ppm fast, beyond the
// check's margin, so that the prefetch of a symbol falls on the last beat of
// the one before it or one cycle after, as the phase of block time decides.
// The test works out each symbol's fate from the cycles of its instants.
task t_prefetch_fast(int ppm);
  tb_cfg c;
  tb_sym s, n, last;
  int k, last_end, cf, on_beat, after_beat, refused, played, v0;
  logic [31:0] v;
  c = long_cfg();
  k = int'(c.k_res());
  bring_up_rate(c, ppm);
  expect_rules = 3'b001;
  s = sym(enable_q, enable_i);
  reg_read(A_COUNTER + 4 * C_ABANDONED, v);
  v0 = int'(v);

  // symbols whose prefetch comes at or before the previous play-out's last
  // beat, up to the one after the last with traffic, whose prefetch comes
  // before the final read
  last_end = -NEVER;
  on_beat = 0;
  after_beat = 0;
  refused = 0;
  played = 0;
  n = s;
  for (int j = 0; j < 29; j++) begin
    cf = cycle_at(n.f_ns);
    if (cf == last_end) on_beat++;
    if (cf == last_end + 1) after_beat++;
    if (cf <= last_end) refused++;
    else begin
      played++;
      last_end = cycle_at(n.p_ns) + k - 1;
    end
    n = sym_after(n);
  end
  $display("INFO %s %0d ppm: %0d of 29 symbols refused, %0d prefetches on a last beat, %0d one after",
           test_name, ppm, refused, on_beat, after_beat);
  if (on_beat == 0 || after_beat == 0)
    bench_error("the prefetches do not fall both on and one cycle after a last beat");
  for (int j = 0; j < 28; j++) begin
    last = s;
    run_symbols(s, 1, 0, 16'h0001);
  end
  wait_played(last);
  if (vif.cyc < cf + 30 || vif.cyc > cycle_at(n.f_ns) - 30)
    bench_error("the final read is not clear of the prefetches");
  expect_counter(C_ABANDONED, v0 + refused);
  read_counters();
endtask

// Start above 2^62 ns and run across a symbol-number wrap
task t_wrap_high_time();
  tb_cfg c;
  tb_sym s;
  longint unsigned q;
  bit wrapped;
  c = small_cfg(8, 4);
  q = (64'd1 << 62) / c.period() + 1;
  while (((14 * q) & 16'hFFFF) < 65536 - 14 + 2) q++;
  bring_up(c, (q - 1) * c.period() + 5000);
  s = sym(enable_q, enable_i);
  wrapped = 0;
  for (int n = 0; n < 30; n++) begin
    if (s.label < 20) wrapped = 1;
    run_symbols(s, 1);
  end
  if (!wrapped) bench_error("symbol number did not wrap");
  wait_played(s);
  read_counters();
endtask

// Reset in mid-traffic and during a play-out, then an APB access and an AXIS beat
// in the first cycle after reset
task t_reset_traffic();
  tb_cfg c;
  tb_sym s;
  logic [31:0] v;
  c = small_cfg(32, 4);
  c.w[W_RX_EARLY] = 2400;
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 3, 10);
  // reset while a packet is on the wire
  wait_cycle(cycle_at(s.w_ns) + 8);
  wait_tx_idle();
  send(cplane(2, 0, s.label, 0, 0, 32, next_seq(2, 0)), vif.cyc + 2);
  send(uplane(0, s.label, 0, 0, 32, next_seq(1, 0)), vif.cyc + 2);
  wait_cycles(12);
  tx_queue.delete();
  apply_reset(3);
  // the held beat goes in the first cycle after reset, with an APB read
  wait_cycle(rst_release - 1);
  reg_read(A_ID, v);
  read_counters();
  wait_ready();
  commit_ok(c);
  enable_schedule();
  s = sym(enable_q, enable_i);
  run_symbols(s, 4);
  wait_played(s);
  read_counters();
  // reset again in the middle of a play-out, then the same set once more
  wait_cycle(cycle_at(s.p_ns) + 100);
  apply_reset(2);
  wait_cycle(rst_release - 1);
  reg_read(A_STATUS, v);
  wait_ready();
  commit_ok(c);
  enable_schedule();
  s = sym(enable_q, enable_i);
  run_symbols(s, 2);
  wait_played(s);
  read_counters();
endtask

// Random traffic on a fixed seed
task t_random();
  tb_cfg c;
  tb_sym s;
  int unsigned prbs, layers;
  prbs = $urandom_range(4, 24);
  layers = $urandom_range(1, 16);
  c = small_cfg(prbs, layers);
  if ($urandom_range(1)) c.w[W_MTU] = 600;
  if ($urandom_range(1)) c.w[W_ETHERTYPE] = 'hAEFE;
  frame_ethertype = c.ethertype();
  $display("INFO %s carrier %0d PRBs, %0d layers, MTU %0d, EtherType %04x", test_name, prbs,
           layers, c.mtu(), c.ethertype());
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 28; n++) begin
    int cw, gap;
    wait_cycle(cycle_at(s.w_ns) - 4);
    cw  = cycle_at(s.w_ns) + 1;
    gap = $urandom_range(0, 30);
    for (int l = 0; l < int'(layers); l++) begin
      int unsigned st, cnt, sec, kind;
      st   = $urandom_range(0, prbs - 1);
      cnt  = $urandom_range(1, prbs - st);
      sec  = $urandom_range(0, 255);
      kind = $urandom_range(0, 99);
      if (kind < 55) begin
        send_section(l, s, sec, st, cnt, $urandom_range(1, c.max_pkt_prbs()), cw, gap);
      end else if (kind < 58) begin
        // a packet sent twice with one number, then again with a new one
        tb_frame f;
        send(cplane(2, l, s.label, sec, st, cnt, next_seq(2, l)), cw, 0, gap);
        f = uplane(l, s.label, sec, st, cnt, next_seq(1, l));
        send(f, cw, 0, gap);
        send(f, cw, 0, gap);
        send(uplane(l, s.label, sec, st, cnt, next_seq(1, l)), cw, 0, gap);
      end else if (kind < 60) begin
        // two descriptors for one entry
        send(cplane(2, l, s.label, sec, st, cnt, next_seq(2, l)), cw, 0, gap);
        send(cplane(2, l, s.label, sec ^ 8'h40, st, cnt, next_seq(2, l)), cw, 0, gap);
      end else if (kind < 63) begin
        send_section(l, s, sec, st, cnt, c.max_pkt_prbs(), cw, gap, 0);
      end else if (kind < 65) begin
        // outside the symbol's snapshot: a stream at or above L, or PRBs past the carrier
        if (layers < 16) begin
          int unsigned hi = $urandom_range(layers, 15);
          send(cplane(2, hi, s.label, sec, st, cnt, next_seq(2, hi)), cw, 0, gap);
        end
        send(uplane(l, s.label, sec, st, prbs - st + 1, next_seq(1, l)), cw, 0, gap);
      end else if (kind < 70) begin
        send(uplane(l, s.label, sec, st, cnt, next_seq(1, l)), cw, 0, gap);
      end else if (kind < 75) begin
        send(uplane(l, s.label, sec, st, cnt, seq_next[0][l], $urandom_range(0, 1) ? 4 : -48), cw,
             0, gap);
        void'(next_seq(1, l));
      end else if (kind < 80) begin
        send(cplane(2, l, s.label, sec, st, cnt, next_seq(2, l), $urandom_range(28, 70)), cw, 0,
             gap);
      end else if (kind < 84) begin
        send(cplane(2, l, (s.label + $urandom_range(2, 30)) & 16'hFFFF, sec, st, cnt, next_seq(2, l)
             ), cw, 0, gap);
      end else if (kind < 88) begin
        send(cplane(2, l, (s.label - $urandom_range(1, 30)) & 16'hFFFF, sec, st, cnt, next_seq(2, l)
             ), cw, 0, gap);
      end else if (kind < 91) begin
        send(cplane(
             2, l, s.label, sec, st, cnt, (next_seq(2, l) + $urandom_range(100, 60000)) & 16'hFFFF),
             cw, 0, gap);
      end else if (kind < 94) begin
        send(cplane(3, l, s.label, sec, st, cnt, next_seq(3, l)), cw, 0, gap);
      end else if (kind < 96) begin
        send(cplane(2, l, s.label, sec, st, cnt, next_seq(2, l), 60, 'h88B6), cw, 0, gap);
      end else if (kind < 98) begin
        send(cplane($urandom_range(4, 9), l, s.label, sec, st, cnt, 0), cw, 0, gap);
      end else begin
        send(cplane(2, 16 + l, s.label, sec, st, cnt, 0), cw, 0, gap);
        send(cplane(2, l, s.label, sec, st, 0, next_seq(2, l)), cw, 0, gap);
      end
    end
    // a descriptor that may meet the closing cycle of the window
    begin
      int unsigned l = $urandom_range(0, layers - 1);
      send(cplane(2, l, s.label, $urandom_range(0, 255), 0, 1, next_seq(2, l)), cycle_at(s.c_ns
           ) + $urandom_range(0, 4) - 2);
    end
    s = sym_after(s);
  end
  wait_played(s);
  read_counters();
  frame_ethertype = 'h88B5;
endtask

// Every descriptor of a symbol in consecutive cycles, then one-PRB packets
// back to back, some right behind their own descriptor
task t_descriptor_burst();
  tb_cfg c;
  tb_sym s;
  int cw;
  c = small_cfg(8, 16);
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 3; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    wait_tx_idle();
    cw = cycle_at(s.w_ns);
    for (int l = 0; l < 16; l++)
    for (int e = 0; e < 4; e++)
    send(cplane(2, l, s.label, e, 2 * e, 2, next_seq(2, l)), cw + 4 * l + e, 1);
    for (int l = 0; l < 16; l++)
    for (int e = 0; e < 4; e++) begin
      send(uplane(l, s.label, e, 2 * e, 1, next_seq(1, l)));
      send(uplane(l, s.label, e, 2 * e + 1, 1, next_seq(1, l)));
    end
    // a descriptor and its packet in consecutive cycles on the opening of the next symbol
    s = sym_after(s);
    wait_cycle(cycle_at(s.w_ns) - 4);
    wait_tx_idle();
    cw = cycle_at(s.w_ns);
    for (int l = 0; l < 16; l++) begin
      send(cplane(2, l, s.label, 1, 0, 8, next_seq(2, l)), cw + 9 * l, 1);
      send(uplane(l, s.label, 1, 0, 8, next_seq(1, l)), cw + 9 * l + 1, 1);
    end
    s = sym_after(s);
  end
  wait_played(s);
  read_counters();
  expect_counter(C_RX_ACCEPT_U, 3 * (128 + 16));
  expect_counter(C_RX_ACCEPT_C, 3 * (64 + 16));
endtask

// A time step while a committed set waits for its slot boundary
task t_step_pending_commit();
  tb_cfg c, c2;
  tb_sym s, n2;
  longint unsigned first_q;
  c = small_cfg(8, 4);
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 3);
  c2 = c.copy();
  c2.set_carrier(8, 8);
  n2 = sym(s.q + 9, 5);
  first_q = n2.q;
  fork
    begin
      traffic_safe = c;
      commit_ok(c2);
    end
    begin
      wait_cycles(60);
      timeline_step(vif.cyc + 2, n2.w_ns - HOLDOFF_NS - 2);
    end
  join
  traffic_safe = null;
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

// Random time steps forward and back and random stops and enables under
// random traffic, with frames for symbols around each alignment
task t_random_steps();
  tb_cfg c;
  tb_sym s, n2;
  int unsigned prbs, layers;
  prbs            = $urandom_range(4, 40);
  layers          = $urandom_range(1, 16);
  c               = small_cfg(prbs, layers);
  c.w[W_RX_EARLY] = 2200;
  $display("INFO %s carrier %0d PRBs, %0d layers", test_name, prbs, layers);
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int episode = 0; episode < 10; episode++) begin
    int cs;
    longint signed jump_slots;
    run_symbols(s, $urandom_range(1, 4), $urandom_range(0, 20));
    wait_cycles($urandom_range(0, 4000));
    if ($urandom_range(0, 2) == 0) begin
      stop_schedule_at(vif.cyc + 4 + $urandom_range(0, 3));
      wait_cycles($urandom_range(0, 3000));
      enable_at(vif.cyc + 2 + $urandom_range(0, 40));
      s = sym(enable_q, enable_i);
    end else begin
      cs = vif.cyc + 4;
      jump_slots = longint'($urandom_range(0, 12)) - 3;
      n2 = sym(longint'(s.q) + jump_slots, $urandom_range(0, 13));
      timeline_step(cs, n2.w_ns - HOLDOFF_NS - $urandom_range(1, 5000));
      s = n2;
      while (cycle_at(s.w_ns) < cs + int'(TIME_LATENCY) + 3530) s = sym_after(s);
    end
    // descriptors for the first symbol and those just before it
    for (int k = 0; k < 4; k++) begin
      int unsigned l, label, section;
      l = $urandom_range(0, layers - 1);
      label = (s.label - $urandom_range(0, 3)) & 16'hFFFF;
      section = $urandom_range(0, 255);
      send(cplane(2, l, label, section, 0, 1, next_seq(2, l)), vif.cyc + $urandom_range(0, 300));
    end
  end
  run_symbols(s, 3);
  wait_played(s);
  read_counters();
endtask

// Random carrier, layer count and MTU committed under traffic, some refused
task t_random_commits();
  tb_cfg c, next;
  tb_sym s;
  int stop;
  c = small_cfg($urandom_range(4, 24), $urandom_range(1, 16));
  bring_up(c);
  s = sym(enable_q, enable_i);
  traffic_stop = 0;
  traffic_gap = 10;
  traffic_desc_mask = 16'hFFFF;
  traffic_data_mask = 16'h7FFF;
  stop = cycle_at(s.w_ns) + 7 * 21504;
  fork
    traffic_loop(s, stop);
    begin
      for (int k = 0; k < 5; k++) begin
        int code;
        longint unsigned slot;
        wait_cycles($urandom_range(2000, 12000));
        next = small_cfg($urandom_range(4, 24), $urandom_range(1, 16));
        if ($urandom_range(3) == 0) next.w[W_MTU] = $urandom_range(300, 1500);
        if ($urandom_range(4) == 0) next.set_carrier(300, 4);
        if (test_name == "top_random_timing") begin
          next.w[W_PLAYOUT_ADVANCE] = $urandom_range(1000, 6000);
          next.w[W_RX_EARLY] = $urandom_range(800, 3000);
          next.w[W_PREFETCH_LEAD] = $urandom_range(40, 200);
        end
        traffic_safe = small_cfg(
            next.prbs() < c.prbs() ? next.prbs() : c.prbs(),
            next.layers() < c.layers() ? next.layers() : c.layers()
        );
        traffic_safe.w[W_MTU] = next.mtu() < c.mtu() ? next.mtu() : c.mtu();
        $display("INFO %s commit %0d PRBs, %0d layers, MTU %0d", test_name, next.prbs(),
                 next.layers(), next.mtu());
        commit(next, code, slot);
        if (code == 0) c = next;
        else write_shadows(c);
      end
    end
  join
  traffic_safe = null;
  wait_cycles(2000);
  read_counters();
endtask

// One CTRL write that sets COMMIT and changes ENABLE, both ways
task t_ctrl_enable_commit();
  tb_cfg a, b, c3;
  tb_sym s;
  int code;
  longint unsigned slot;
  logic [31:0] v;
  a = small_cfg(8, 4);
  bring_up(a);
  s = sym(enable_q, enable_i);
  run_symbols(s, 3);
  wait_played(s);
  // ENABLE cleared with COMMIT: the schedule stops, then the set applies at once
  b = small_cfg(12, 6);
  commit(b, code, slot, 0);
  if (code != 0) bench_error($sformatf("set refused with code %0d", code));
  reg_read(A_STATUS, v);
  if (v[0]) bench_error("STATUS.RUNNING high after ENABLE was cleared");
  reg_read(A_ACTIVE + 4 * W_CARRIER, v);
  if (v !== b.w[W_CARRIER])
    bench_error($sformatf("active CARRIER 0x%0x after a commit while stopping", v));
  // ENABLE set with COMMIT: the enable comes first, the set waits for a slot boundary
  c3 = small_cfg(8, 16);
  traffic_safe = small_cfg(8, 6);
  commit(c3, code, slot, 1);
  if (code != 0) bench_error($sformatf("set refused with code %0d", code));
  if (slot <= enable_q)
    bench_error($sformatf(
                "set applied at slot %0d, not after the first scheduled slot %0d", slot, enable_q));
  traffic_safe = null;
  s = sym(slot, 0, c3);
  run_symbols(s, 4);
  wait_played(s);
  read_counters();
endtask

// Whole carrier with random sections and packet sizes on every layer
task t_random_full();
  tb_cfg c;
  tb_sym s;
  c = full_cfg(16);
  if ($urandom_range(1)) c.w[W_MTU] = $urandom_range(1500, 9000);
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 5; n++) begin
    int cw, gap;
    wait_cycle(cycle_at(s.w_ns) - 4);
    cw  = cycle_at(s.w_ns) + 1;
    gap = $urandom_range(0, 8);
    for (int l = 0; l < 16; l++) begin
      int unsigned st;
      st = 0;
      for (int e = 0; e < 4 && st < 275; e++) begin
        int unsigned cnt;
        cnt = (e == 3) ? 275 - st : $urandom_range(1, 275 - st);
        send_section(l, s, 4 * n + e, st, cnt, $urandom_range(1, c.max_pkt_prbs()), cw, gap,
                     $urandom_range(0, 15) != 0);
        st += cnt;
      end
    end
    s = sym_after(s);
  end
  wait_played(s);
  read_counters();
endtask

// Header-only frames of 32 to 60 bytes are stored, other lengths are malformed
task t_cplane_padding();
  tb_cfg c;
  tb_sym s;
  int cw;
  int lengths[10] = '{32, 33, 44, 59, 60, 31, 61, 64, 65, 100};
  c = small_cfg(8, 16);
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 3; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    cw = cycle_at(s.w_ns) + 1;
    for (int k = 0; k < 10; k++) begin
      int unsigned st = (k < 5) ? k : k + 4;
      send(cplane(
           2 + (k % 2), st, s.label, 0, 0, 8, (k < 5) ? next_seq(2 + (k % 2), st) : 0, lengths[k]),
           cw);
      if (k < 5 && (k % 2) == 0) send(uplane(st, s.label, 0, 0, 8, next_seq(1, st)), cw);
    end
    s = sym_after(s);
  end
  wait_played(s);
  read_counters();
  expect_counter(C_RX_MALFORMED, 15);
  expect_counter(C_RX_ACCEPT_C, 15);
endtask

// Play-outs back to back at the tightest spacing rule 11 allows, every first
// beat on its instant
task t_back_to_back();
  tb_cfg c, outside;
  tb_sym s;
  int code;
  longint unsigned slot;
  c = long_cfg();
  c.set_carrier(152, 2);
  outside = c.copy();
  outside.w[W_PREFETCH_LEAD] = 289;
  timeline_start(vif.cyc + 2, 64'd6_000_000_000);
  apply_reset();
  wait_ready();
  commit(outside, code, slot);
  if (code != 11)
    bench_error($sformatf("play-out spacing one ns over the limit gave code %0d, expected 11", code
                ));
  commit_ok(c);
  enable_schedule();
  s = sym(enable_q, enable_i);
  run_symbols(s, 30, 0, 16'h0001);
  wait_played(s);
  read_counters();
  expect_counter(C_ABANDONED, 0);
  if (first_exact_pass < 30 || first_exact_fail != 0)
    bench_error($sformatf("first beats on their instant %0d, missed %0d", first_exact_pass,
                          first_exact_fail));
endtask

// A committed slot-period change, symbol numbers follow floor(T / period)
task t_period_change();
  tb_cfg c, c2;
  tb_sym s;
  int until_cycle;
  c = small_cfg(8, 2);
  c.w[W_RX_EARLY] = 2400;
  bring_up(c);
  s = sym(enable_q, enable_i);
  traffic_stop = 0;
  traffic_gap = 0;
  traffic_desc_mask = 16'h0003;
  traffic_data_mask = 16'h0003;
  until_cycle = cycle_at(s.w_ns) + 3 * 21504;
  fork
    traffic_loop(s, cycle_at(s.w_ns) + 12000);
    begin
      wait_cycles(4000);
      c2 = c.copy();
      c2.set_even(4400);
      commit_ok(c2);
    end
  join
  // traffic again under the new period
  begin
    tb_sym t;
    longint unsigned q_new;
    q_new = last_applied_slot;
    t = sym(q_new + 1, 0, c2);
    wait_cycle(cycle_at(t.w_ns) - 200);
    run_symbols(t, 16);
    wait_played(t);
  end
  read_counters();
endtask

// Shadow writes and a second COMMIT while BUSY, and every check code
task t_shadow_busy();
  tb_cfg c, c2, bad;
  tb_sym s;
  logic [31:0] v;
  int cyc_w, code;
  longint unsigned slot;
  c = small_cfg(8, 4);
  timeline_start(vif.cyc + 2, 64'd1_000_000_000);
  apply_reset();
  wait_ready();

  // one refused set per rule, each keeps the active set
  for (int rule = 1; rule <= 11; rule++) begin
    bad = c.copy();
    case (rule)
      1: bad.set_carrier(8, 17);
      2: bad.set_carrier(276, 4);
      3: bad.w[W_MTU] = 65;
      4: bad.w[W_SYM_OFFSET+5] = bad.w[W_SYM_OFFSET+4];
      5: bad.w[W_PREFETCH_LEAD] = 39;
      6: bad.w[W_RX_LATE] = 590;
      7: bad.w[W_RX_EARLY] = 700;
      8: bad.w[W_RX_EARLY] = 3800;
      9: bad.w[W_UL_DEADLINE+7] = 14200;
      10: bad.w[W_PACER_RATE] = 10;
      11: begin
        bad.set_even(6000);
        bad.set_carrier(152, 2);
        bad.w[W_PREFETCH_LEAD] = 301;
        bad.w[W_RX_LATE] = 800;
        bad.w[W_RX_EARLY] = 1800;
      end
      default: ;
    endcase
    commit(bad, code, slot);
    if (code != rule) bench_error($sformatf("check rule %0d: code %0d", rule, code));
  end
  reg_read(A_ACTIVE, v);
  if (v !== 32'h0010_0113) bench_error("a refused set changed the active CARRIER");
  commit_ok(c);
  reg_read(A_CHECK_CODE, v);
  if (v !== 11)
    bench_error($sformatf("CHECK_CODE %0d after a passed set, expected the last refusal 11", v));
  enable_schedule();
  s = sym(enable_q, enable_i);
  run_symbols(s, 2);

  // commit under a running schedule, then writes while BUSY
  wait_cycles(500);
  c2 = c.copy();
  c2.set_carrier(12, 4);
  write_shadows(c2);
  wr(A_IRQ_STATUS, IRQ_APPLIED | IRQ_REFUSED);
  model.commit_pending = 1;
  reg_write(A_CTRL, CTRL_ENABLE | CTRL_COMMIT, 4'hF, cyc_w);
  busy_expected = 1;
  reg_read(A_STATUS, v);
  if (!v[1]) bench_error("STATUS.BUSY low right after COMMIT under a running schedule");
  wr(A_SHADOW + 4 * W_CARRIER, 32'h0010_0010);
  wr(A_SHADOW + 4 * W_RX_EARLY, 32'd9999);
  wr(A_CTRL, CTRL_ENABLE | CTRL_COMMIT);
  wr(A_CTRL, CTRL_ENABLE);
  reg_read(A_SHADOW + 4 * W_CARRIER, v);
  do reg_read(A_STATUS, v); while (v[1]);
  busy_expected = 0;
  reg_read(A_IRQ_STATUS, v);
  if (v[1:0] !== 2'b01) bench_error($sformatf("IRQ_STATUS 0x%0x after the commit", v));
  reg_read(A_APPLIED_SLOT, v);
  model.apply_slot_q.push_back(v);
  model.apply_cfg_q.push_back(c2.copy());
  model.epoch_slot_q.push_back(v);
  model.epoch_cfg_q.push_back(c2.copy());
  model.commit_pending = 0;
  cfg_active = c2.copy();
  reg_read(A_ACTIVE + 4 * W_CARRIER, v);
  if (v !== c2.w[W_CARRIER])
    bench_error($sformatf("active CARRIER 0x%0x, expected the checked set", v));
  reg_read(A_ACTIVE + 4 * W_RX_EARLY, v);
  if (v !== c2.w[W_RX_EARLY])
    bench_error($sformatf("active RX_EARLY %0d, expected the checked set", v));
  wait_cycles(30000);
  read_counters();
endtask

// Timing changeovers that break the play-out, order and slot rules in turn
task t_timing_changeover();
  tb_cfg c, c2, c3, c4;
  tb_sym s;
  c = small_cfg(80, 2);
  c.set_even(6000);
  c.w[W_RX_EARLY] = 1600;
  for (int k = 0; k < 16; k++) c.w[W_UL_DEADLINE+k] = 5000;
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 4);
  c2 = c.copy();
  c2.w[W_PLAYOUT_ADVANCE] = 5300;
  c2.w[W_RX_EARLY] = 800;
  commit_ok(c2);
  wait_cycles(30000);
  c3 = c2.copy();
  c3.w[W_PLAYOUT_ADVANCE] = 11500;
  commit_ok(c3);
  wait_cycles(30000);
  // the first symbol of the next set opens its window before its slot is clear
  c4 = c3.copy();
  c4.w[W_PLAYOUT_ADVANCE] = 14000;
  c4.w[W_RX_EARLY] = 2500;
  commit_ok(c4);
  wait_cycles(30000);
  s = sym(last_applied_slot + 1, 0, c4);
  run_symbols(s, 3);
  wait_played(s);
  read_counters();
  expect_rules = 3'b111;
endtask

// DU restart and a stray sequence number far ahead
task t_seq_restart();
  tb_cfg c;
  tb_sym s;
  int cw;
  c = small_cfg(8, 2);
  bring_up(c);
  s = sym(enable_q, enable_i);
  seq_next[0][0] = 100;
  run_symbols(s, 2);
  wait_cycle(cycle_at(s.w_ns) - 4);
  cw = cycle_at(s.w_ns) + 1;
  // DU restart: numbering from 0, one drop, then in sequence
  send(cplane(2, 0, s.label, 0, 0, 8, next_seq(2, 0)), cw);
  send(uplane(0, s.label, 0, 0, 2, 0), cw);
  send(uplane(0, s.label, 0, 2, 2, 1), cw);
  send(uplane(0, s.label, 0, 4, 2, 2), cw);
  // stray number far ahead on stream 1
  send(cplane(2, 1, s.label, 1, 0, 8, next_seq(2, 1)), cw);
  send(uplane(1, s.label, 1, 0, 2, next_seq(1, 1)), cw);
  send(uplane(1, s.label, 1, 2, 2, (seq_next[0][1] + 5000) & 16'hFFFF), cw);
  send(uplane(1, s.label, 1, 2, 2, next_seq(1, 1)), cw);
  send(uplane(1, s.label, 1, 4, 2, next_seq(1, 1)), cw);
  send(uplane(1, s.label, 1, 6, 2, next_seq(1, 1)), cw);
  seq_next[0][0] = 3;
  s = sym_after(s);
  run_symbols(s, 2);
  wait_played(s);
  read_counters();
  expect_counter(C_RX_OUT_OF_SEQ, 3);
endtask

// Whole carrier, 16 layers, a beat every clock
task t_full_carrier();
  tb_cfg c;
  tb_sym s;
  c = full_cfg(16);
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 3, 0);
  wait_played(s);
  read_counters();
endtask

// CTRL WRITES ON EXACT CYCLES

// Sets ENABLE with its APB access phase in cycle w
task enable_at(int w);
  int c;
  if (vif.cyc > w - 2)
    bench_error($sformatf("enable meant for cycle %0d asked in %0d", w, vif.cyc));
  wait_cycle(w - 2);
  reg_write(A_CTRL, CTRL_ENABLE, 4'hF, c);
  if (c != w) bench_error($sformatf("ENABLE written in cycle %0d, meant for %0d", c, w));
  note_enable(c);
endtask

// Clears ENABLE so that its abandon cycle is a
task stop_schedule_at(int a);
  int c;
  if (vif.cyc > a - 4) bench_error($sformatf("stop meant for cycle %0d asked in %0d", a, vif.cyc));
  wait_cycle(a - 4);
  reg_write(A_CTRL, 0, 4'hF, c);
  if (c != a - 2) bench_error($sformatf("ENABLE cleared in cycle %0d, meant for %0d", c, a - 2));
  note_disable(c);
endtask

// CTRL write with its access phase in cycle w, and a STATUS read right
// behind it with its access phase in cycle w + 2
task ctrl_then_status(input logic [31:0] value, input int w, output logic [31:0] status);
  if (vif.cyc > w - 2)
    bench_error($sformatf("CTRL write meant for cycle %0d asked in %0d", w, vif.cyc));
  wait_cycle(w - 2);
  @(negedge vif.clk);
  vif.psel_i = 1;
  vif.penable_i = 0;
  vif.pwrite_i = 1;
  vif.paddr_i = APB_AW'(A_CTRL);
  vif.pwdata_i = value;
  vif.pstrb_i = 4'hF;
  vif.pprot_i = 3'b000;
  @(negedge vif.clk);
  vif.penable_i = 1;
  if (vif.cyc != w) bench_error($sformatf("CTRL written in cycle %0d, meant for %0d", vif.cyc, w));
  @(negedge vif.clk);
  if (apb_err_seen !== 1'b0 || apb_ready_seen !== 1'b1) bench_error("CTRL write not taken cleanly");
  vif.penable_i = 0;
  vif.pwrite_i  = 0;
  vif.paddr_i   = APB_AW'(A_STATUS);
  vif.pstrb_i   = 4'h0;
  @(negedge vif.clk);
  vif.penable_i = 1;
  @(negedge vif.clk);
  status = apb_rdata_seen;
  if (apb_err_seen !== 1'b0 || apb_ready_seen !== 1'b1)
    bench_error("STATUS read not taken cleanly");
  vif.psel_i = 0;
  vif.penable_i = 0;
  if (value[0]) note_enable(w);
  else note_disable(w);
endtask

// First enable cycle from c0 on whose first symbol changes when T_a is taken
// one cycle later (later = 1) or one cycle earlier (later = 0)
function int enable_edge(int c0, bit later);
  for (int w = c0; w < c0 + 20000; w++) begin
    longint unsigned q_a, q_b;
    int unsigned i_a, i_b;
    model.first_at_or_after(block_time(w + 1) + HOLDOFF_NS, cfg_active, q_a, i_a);
    model.first_at_or_after(block_time(later ? w + 2 : w) + HOLDOFF_NS, cfg_active, q_b, i_b);
    if (q_a != q_b || i_a != i_b) return w;
  end
  bench_error("no enable cycle on a symbol edge");
  return c0;
endfunction

function tb_sym sym_before(tb_sym s);
  if (s.i == 0) return sym(s.q - 1, 13, s.cfg);
  return sym(s.q, s.i - 1, s.cfg);
endfunction

// Descriptor for every entry of streams 0 to 3, PRBs 0 to 7
task describe_entries(tb_sym s, int c);
  for (int l = 0; l < 4; l++)
    for (int e = 0; e < 4; e++) send(cplane(2, l, s.label, e, 0, 8, next_seq(2, l)), c);
endtask

// A packet held by the MAC after its fourth beat whose tail never comes
task t_underrun_tail_never();
  tb_cfg   c;
  tb_sym   s;
  tb_frame f;
  int cw, cf;
  c = small_cfg(16, 2);
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 2);
  wait_cycle(cycle_at(s.w_ns) - 4);
  wait_tx_idle();
  cw = cycle_at(s.w_ns) + 1;
  cf = cycle_at(s.f_ns);
  send_section(1, s, 1, 0, 16, 187, cw);
  send(cplane(2, 0, s.label, 0, 0, 16, next_seq(2, 0)), cw);
  f = uplane(0, s.label, 0, 0, 16, next_seq(1, 0));
  f.pause_beat = 4;
  f.pause_cycles = NEVER;
  send(f, cw);

  // counted in the prefetch cycle and seen from two cycles later
  wait_cycle(cf - 8);
  expect_counter(C_DL_UNDERRUN, 0);
  wait_cycle(cf);
  expect_counter(C_DL_UNDERRUN, 1);

  // later symbols play while the port stays blocked
  s = sym_after(sym_after(sym_after(s)));
  wait_played(s);
  read_counters();
  expect_counter(C_DL_UNDERRUN, 1);
  expect_counter(C_RX_ACCEPT_U, 4 + 1);

  // a reset forgets the held frame
  @(negedge vif.clk);
  tx_frame = null;
  apply_reset();
  wait_ready();
  commit_ok(c);
  enable_schedule();
  s = sym(enable_q, enable_i);
  run_symbols(s, 2);
  wait_played(s);
  read_counters();
  expect_counter(C_DL_UNDERRUN, 0);
endtask

// Packets cut by the prefetch: a tail that comes after the play-out, and last
// beats 6, 9, 8 and 5 cycles before the prefetch (lost and counted two cycles
// after it, written, lost, and lost and counted in the prefetch cycle)
task t_underrun_tail_late();
  tb_cfg   c;
  tb_sym   s;
  tb_frame f;
  int cw, cf, t0;
  int last_ofs[4] = '{6, 9, 8, 5};
  c = small_cfg(16, 2);
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 2);

  // tail held until the symbol has played
  wait_cycle(cycle_at(s.w_ns) - 4);
  wait_tx_idle();
  cw = cycle_at(s.w_ns) + 1;
  cf = cycle_at(s.f_ns);
  send_section(1, s, 1, 0, 16, 187, cw);
  send(cplane(2, 0, s.label, 0, 0, 16, next_seq(2, 0)), cw);
  f = uplane(0, s.label, 0, 0, 16, next_seq(1, 0));
  f.pause_beat = 6;
  f.pause_cycles = cycle_at(s.p_ns) + int'(c.k_res()) + 200 - cw;
  send(f, cw);
  wait_cycle(cf - 1);
  expect_counter(C_DL_UNDERRUN, 0);
  expect_counter(C_DL_UNDERRUN, 1);
  wait_tx_idle();
  wait_cycles(40);
  expect_counter(C_DL_UNDERRUN, 1);

  // four-beat packets whose last beat is held until last_ofs cycles before the prefetch
  foreach (last_ofs[n]) begin
    s = sym_after(sym_after(s));
    wait_cycle(cycle_at(s.w_ns) - 4);
    wait_tx_idle();
    cw = cycle_at(s.w_ns) + 1;
    cf = cycle_at(s.f_ns);
    t0 = cycle_at(s.c_ns) - 12;
    send_section(1, s, 1, 0, 16, 187, cw);
    send(cplane(2, 0, s.label, 0, 4, 4, next_seq(2, 0)), cw);
    f = uplane(0, s.label, 0, 4, 4, next_seq(1, 0));
    f.pause_beat = 3;
    f.pause_cycles = cf - last_ofs[n] - 3 - t0;
    send(f, t0, 1);
    if (n == 0) begin
      // the first lost beat reaches the banks two cycles after the prefetch
      wait_cycle(cf + 1);
      expect_counter(C_DL_UNDERRUN, 1);
      expect_counter(C_DL_UNDERRUN, 2);
    end
    if (n == 3) begin
      wait_cycle(cf);
      expect_counter(C_DL_UNDERRUN, 4);
    end
  end
  wait_played(s);
  read_counters();
  expect_counter(C_DL_UNDERRUN, 4);
  expect_counter(C_RX_ACCEPT_U, 14);
endtask

// ENABLE cleared with its abandon cycle in a play-out, on its last beat, just
// after it, on the play-out instant, on the prefetch and just after it, and
// while packets arrive. Then time steps on a last beat and just after it.
task t_stop_during_playout();
  tb_cfg c;
  tb_sym s, t;
  int a, cw, cp, cf, k;
  int played[9] = '{1, 1, 2, 1, 1, 1, 1, 1, 2};
  c = small_cfg(8, 4);
  k = int'(c.k_res());
  timeline_start(vif.cyc + 2, 64'd1_000_000_000);
  apply_reset();
  wait_ready();
  commit_ok(c);
  for (int n = 0; n < 9; n++) begin
    enable_schedule();
    s = sym(enable_q, enable_i);
    t = sym_after(s);
    wr(A_COUNTER + 4 * C_DL_PLAYED, 0);
    cp = cycle_at(t.p_ns);
    cf = cycle_at(t.f_ns);
    if (n == 6) begin
      // packets and descriptors around the abandon cycle
      run_symbols(s, 1);
      wait_cycle(cycle_at(t.w_ns) - 4);
      wait_tx_idle();
      cw = cycle_at(t.w_ns) + 1;
      a  = cw + 200;
      send(cplane(2, 0, t.label, 0, 0, 8, next_seq(2, 0)), cw);
      send(uplane(0, t.label, 0, 0, 1, next_seq(1, 0)), a - 7, 1);
      send(cplane(2, 1, t.label, 1, 0, 8, next_seq(2, 1)), a - 4, 1);
      send(cplane(2, 2, t.label, 2, 0, 8, next_seq(2, 2)), a - 1, 1);
      send(cplane(2, 3, t.label, 3, 0, 8, next_seq(2, 3)), a, 1);
    end else begin
      run_symbols(s, 2);
      // a section without data, missing only when the prefetch comes before the stop
      if (n == 4 || n == 5) send(cplane(2, 0, t.label, 1, 0, 8, next_seq(2, 0)), vif.cyc);
      case (n)
        0: a = cp + 40;
        1: a = cp + k - 1;
        2: a = cp + k;
        3: a = cp;
        4: a = cf;
        5: a = cf + 1;
        default: a = cp + k - 8 + n;
      endcase
    end
    if (n < 7) begin
      stop_schedule_at(a);
    end else begin
      wait_cycle(a - int'(TIME_LATENCY) - 2);
      timeline_step(a - int'(TIME_LATENCY), block_time(a) + 700000);
      wait_cycles(300);
      stop_schedule_at(vif.cyc + 10);
    end
    wait_cycles(300);
    expect_counter(C_DL_PLAYED, played[n]);
    if (n == 4 || n == 5) expect_counter(C_DL_MISSING, n - 4);
    if (n < 7) begin
      logic [31:0] v;
      reg_read(A_IRQ_STATUS, v);
      if (v[2]) bench_error("IRQ_STATUS.TIME_STEP set by a cleared ENABLE");
    end
    read_counters();
    wait_cycles(3400);
  end
  expect_counter(C_DL_UNDERRUN, 1);
  expect_counter(C_TIME_STEPS, 2);
endtask

// One frame per probe in the cycles around an enable and around a time step,
// and enables whose first symbol depends on the cycle of T_a
task t_frames_while_aligning();
  tb_cfg c;
  tb_sym first, old, s, n2, skipped;
  int w, a, early, late;
  logic [31:0] st;
  // probes after an enable in cycle w: offset, label (0 older, 1 first, 2 far ahead), late
  int e_ofs[6] = '{1, 2, 64, ALIGN_CYCLES + 1, ALIGN_CYCLES + 2, ALIGN_CYCLES + 2};
  int e_kind[6] = '{0, 0, 2, 0, 0, 1};
  bit e_late[6] = '{0, 0, 0, 0, 1, 0};
  // probes after a step in cycle A: offset, label (0 older, 1 first, 3 skipped), late
  int s_ofs[6] = '{0, 64, ALIGN_CYCLES - 1, ALIGN_CYCLES, ALIGN_CYCLES, ALIGN_CYCLES};
  int s_kind[6] = '{0, 3, 3, 3, 0, 1};
  bit s_late[6] = '{0, 0, 0, 1, 1, 0};
  c = small_cfg(8, 4);
  timeline_start(vif.cyc + 2, 64'd1_000_000_000 + 1234);
  apply_reset();
  wait_ready();
  commit_ok(c);
  early = 0;
  late  = 0;

  foreach (e_ofs[n]) begin
    longint unsigned q;
    int unsigned i, label;
    w = vif.cyc + 40 + n;
    model.first_at_or_after(block_time(w + 1) + HOLDOFF_NS, c, q, i);
    first = sym(q, i);
    old   = sym_before(first);
    label = (e_kind[n] == 0) ? old.label : (e_kind[n] == 1) ? first.label : first.label + 40;
    send(cplane(2, 0, label & 16'hFFFF, 0, 0, 8, next_seq(2, 0)), w + e_ofs[n], 1);
    ctrl_then_status(CTRL_ENABLE, w, st);
    if (!st[0]) bench_error("STATUS.RUNNING low two cycles after ENABLE was set");
    wait_cycles(ALIGN_CYCLES + 100);
    if (e_late[n]) late++;
    else early++;
    expect_counter(C_RX_EARLY, early);
    expect_counter(C_RX_LATE, late);
    ctrl_then_status(0, vif.cyc + 10, st);
    if (st[0]) bench_error("STATUS.RUNNING high two cycles after ENABLE was cleared");
    wait_cycles(20);
  end

  // T_a is the block time of the cycle after the write, neither the write
  // cycle nor the one after the next
  for (int n = 0; n < 2; n++) begin
    w = enable_edge(vif.cyc + 200, n == 0);
    enable_at(w);
    s = sym(enable_q, enable_i);
    run_symbols(s, 2);
    wait_played(s);
    if (n == 0) stop_schedule_at(vif.cyc + 10);
  end

  foreach (s_ofs[n]) begin
    int unsigned label;
    n2 = sym(s.q + 6, 4);
    skipped = sym_before(n2);
    old = sym(n2.q - 2, 0);
    label = (s_kind[n] == 0) ? old.label : (s_kind[n] == 1) ? n2.label : skipped.label;
    a = vif.cyc + 40;
    send(cplane(2, 1, label, 1, 0, 8, next_seq(2, 1)), a + s_ofs[n], 1);
    wait_cycle(a - int'(TIME_LATENCY) - 2);
    timeline_step(a - int'(TIME_LATENCY), n2.w_ns - HOLDOFF_NS - 2);
    wait_cycles(ALIGN_CYCLES + 100);
    if (s_late[n]) late++;
    else early++;
    expect_counter(C_RX_EARLY, early);
    expect_counter(C_RX_LATE, late);
    s = n2;
  end
  run_symbols(s, 3);
  wait_played(s);
  read_counters();
endtask

// Abandons one to ten cycles after the first beat of a packet or a
// descriptor, by time steps and by stops, one frame per abandon
task t_abandon_near_first_beat();
  tb_cfg c;
  tb_sym s, n2;
  int cw, a;
  int unmatched, conflict, underrun, accept_u, accept_c, early;
  // probe: kind (0 one-PRB packet, 1 eight-PRB packet, 2 descriptor), cycles
  // from its first beat to the abandon, abandon by a stop
  int kind[18] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 2, 2, 2, 2, 0, 2};
  int gap_to[18] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 4, 5, 0, 1, 4, 5, 5, 0};
  bit by_stop[18] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1};
  c = small_cfg(8, 4);
  bring_up(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 2);
  unmatched = 0;
  conflict = 0;
  underrun = 0;
  accept_u = 8;
  accept_c = 8;
  early = 0;
  foreach (kind[n]) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    wait_tx_idle();
    cw = cycle_at(s.w_ns) + 1;
    a  = cw + 300;
    if (kind[n] != 2) begin
      send(cplane(2, 0, s.label, 0, 0, 8, next_seq(2, 0)), cw);
      accept_c++;
      send(uplane(0, s.label, 0, 0, kind[n] == 0 ? 1 : 8, next_seq(1, 0)), a - gap_to[n], 1);
      if (gap_to[n] <= 4) unmatched++;
      else begin
        accept_u++;
        // a beat reaching the banks in or after the abandon cycle is lost
        if (kind[n] == 1 || a - gap_to[n] + 1 + 8 >= a) underrun++;
      end
    end else begin
      send(cplane(2, 1, s.label, 1, 0, 8, next_seq(2, 1)), a - gap_to[n], 1);
      if (gap_to[n] == 0) early++;
      else if (gap_to[n] <= 4) conflict++;
      else accept_c++;
    end
    if (by_stop[n]) begin
      stop_schedule_at(a);
      wait_cycles(3400);
      enable_schedule();
      n2 = sym(enable_q, enable_i);
    end else begin
      n2 = sym(s.q + 5, n % 14);
      wait_cycle(a - int'(TIME_LATENCY) - 2);
      timeline_step(a - int'(TIME_LATENCY), n2.w_ns - HOLDOFF_NS - 2);
      wait_cycles(200);
    end
    $display("INFO %s probe %0d: kind %0d, abandon %0d cycles after the first beat%s", test_name,
             n, kind[n], gap_to[n], by_stop[n] ? ", by a stop" : "");
    expect_counter(C_RX_UNMATCHED, unmatched);
    expect_counter(C_RX_CONFLICT, conflict);
    expect_counter(C_DL_UNDERRUN, underrun);
    expect_counter(C_RX_ACCEPT_U, accept_u);
    expect_counter(C_RX_ACCEPT_C, accept_c);
    expect_counter(C_RX_EARLY, early);
    s = n2;
  end
  run_symbols(s, 2);
  wait_played(s);
  read_counters();
endtask

// PRECODER WATCH
// Precoder port of every cycle from c0 to c1, sampled mid-cycle
cyc_rec_t watched[$];
int watch_from;

task watch_precoder(int c0, int c1);
  watched.delete();
  watch_from = c0;
  if (vif.cyc > c0) bench_error($sformatf("precoder watch from cycle %0d asked in %0d", c0, vif.cyc));
  for (int c = c0; c <= c1; c++) begin
    cyc_rec_t r;
    wait_cycle(c);
    r = '0;
    r.pre_valid = vif.pre_valid_o;
    r.pre_first = vif.pre_first_o;
    r.pre_last = vif.pre_last_o;
    r.pre_abort = vif.pre_abort_o;
    r.pre_symbol = vif.pre_symbol_o;
    watched.push_back(r);
  end
endtask

// Compares the sidebands of one watched cycle, symbol only with a beat
function void expect_precoder(string probe, int c, bit valid, bit first, bit last, bit abort,
                              int unsigned label);
  cyc_rec_t r;
  if (c < watch_from || c >= watch_from + watched.size()) begin
    bench_error($sformatf("%s: cycle %0d was not watched", probe, c));
    return;
  end
  r = watched[c-watch_from];
  if (r.pre_valid !== valid || (valid && (r.pre_first !== first || r.pre_last !== last ||
      r.pre_abort !== abort || r.pre_symbol !== SYM_W'(label))))
    bench_error($sformatf(
                "%s: cycle %0d precoder v%0b f%0b l%0b a%0b sym %0d, expected v%0b f%0b l%0b a%0b sym %0d",
                probe, c, r.pre_valid, r.pre_first, r.pre_last, r.pre_abort, r.pre_symbol,
                valid, first, last, abort, label));
endfunction

// Symbols before m whose window opens at or after t_ns, which a step to
// t_ns skips and counts
function int skipped_before(tb_sym m, longint unsigned t_ns);
  tb_sym s;
  int n;
  n = 0;
  s = sym_before(m);
  while (s.w_ns >= t_ns) begin
    n++;
    s = sym_before(s);
  end
  return n;
endfunction

// Abandon on the last beat of a 152-PRB symbol whose successor the play-out
// rule refuses in that same cycle, and one cycle after it, by stops and by
// time steps
task t_abandon_at_refusal();
  tb_cfg c_long, c_guard;
  tb_sym n0, n1, m;
  int k, cp, lb, a, end_cycle, skipped;
  int abandoned, played, missing;
  logic [31:0] v;
  string probe;
  c_long = long_cfg();
  k = int'(c_long.k_res());
  timeline_start(vif.cyc + 2, 64'd1_000_000_000);
  apply_reset();
  wait_ready();
  expect_rules = 3'b001;

  for (int n = 0; n < 4; n++) begin
    bit by_step;
    int after_last;
    by_step = (n >= 2);
    after_last = n % 2;
    commit_ok(c_long);
    enable_schedule();
    wait_cycles(ALIGN_CYCLES + 200);

    // short symbols whose prefetch lands exactly on the last long beat
    c_guard = null;
    for (int lead = 280; lead <= 330 && c_guard == null; lead++) begin
      tb_cfg g;
      g = c_long.copy();
      g.set_carrier(8, 1);
      g.w[W_PREFETCH_LEAD] = 32'(lead);
      n0 = sym(enable_q + 1, 13, c_long);
      n1 = sym(enable_q + 2, 0, g);
      if (cycle_at(n1.f_ns) == cycle_at(n0.p_ns) + k - 1 && g.check_code(c_long) == 0) c_guard = g;
    end
    if (c_guard == null) begin
      bench_error("no prefetch lead puts the prefetch on the last beat");
      return;
    end
    commit_ok(c_guard);
    n0 = sym(last_applied_slot - 1, 13, c_long);
    n1 = sym(last_applied_slot, 0, c_guard);
    cp = cycle_at(n0.p_ns);
    lb = cp + k - 1;
    a = lb + after_last;
    probe = $sformatf("%s abandon at Lb + %0d", by_step ? "step" : "stop", after_last);
    if (last_applied_slot <= enable_q || cycle_at(n0.w_ns) < vif.cyc + 8)
      bench_error($sformatf("%s: new set applies from slot %0d, too early", probe,
                            last_applied_slot));
    if (cycle_at(n1.f_ns) != lb)
      bench_error($sformatf("%s: prefetch of symbol %0d in cycle %0d, last beat in %0d", probe,
                            n1.label, cycle_at(n1.f_ns), lb));
    $display("INFO %s %s: symbol %0d plays from cycle %0d to %0d, symbol %0d prefetch lead %0d",
             test_name, probe, n0.label, cp, lb, n1.label, c_guard.lead());

    // data for the long symbol, a section without data for the short one
    wait_cycle(cycle_at(n0.w_ns) - 4);
    send_symbol(n0);
    send(cplane(2, 0, n1.label, 1, 0, 8, next_seq(2, 0)), cycle_at(n1.w_ns) + 1);

    fork
      watch_precoder(cp - 4, a + 300);
      begin
        wait_cycle(cp + 100);
        reg_read(A_COUNTER + 4 * C_ABANDONED, v);
        abandoned = int'(v);
        reg_read(A_COUNTER + 4 * C_DL_PLAYED, v);
        played = int'(v);
        reg_read(A_COUNTER + 4 * C_DL_MISSING, v);
        missing = int'(v);
        if (by_step) begin
          m = sym(n1.q + 3, 2, c_guard);
          wait_cycle(a - int'(TIME_LATENCY) - 2);
          timeline_step(a - int'(TIME_LATENCY), m.w_ns - HOLDOFF_NS - 2);
          skipped = skipped_before(m, m.w_ns - HOLDOFF_NS - 2);
          end_cycle = cycle_at(m.w_ns) + 100;
        end else begin
          stop_schedule_at(a);
          skipped = 0;
          end_cycle = a + 300;
        end
      end
    join

    // one beat per cycle up to the last or aborted one, nothing after it
    for (int c = cp - 4; c <= a + 300; c++) begin
      bit beat;
      beat = (c >= cp && c <= lb && c <= a);
      expect_precoder(probe, c, beat, c == cp, c == lb || c == a, c == a, n0.label);
    end

    wait_cycle(end_cycle);
    expect_counter(C_ABANDONED, abandoned + (after_last == 0 ? 2 : 1) + skipped);
    expect_counter(C_DL_PLAYED, played + after_last);
    expect_counter(C_DL_MISSING, missing);
    read_counters();
    if (by_step) stop_schedule_at(vif.cyc + 10);
    wait_cycles(3400);
  end
endtask

// Abandons one and two cycles before a prefetch and before a play-out
// instant, by stops and by time steps
task t_abandon_before_instant();
  tb_cfg c;
  tb_sym s, t, u, m;
  int cf, cp, a, end_cycle, skipped;
  int abandoned, played, missing;
  bit running_now;
  logic [31:0] v;
  string probe;
  // probe: instant (0 prefetch, 1 play-out), cycles before it, by a time step
  bit at_playout[8] = '{0, 0, 1, 1, 0, 0, 1, 1};
  int ahead[8] = '{1, 2, 1, 2, 1, 2, 1, 2};
  bit by_step[8] = '{0, 0, 0, 0, 1, 1, 1, 1};
  c = small_cfg(8, 4);
  timeline_start(vif.cyc + 2, 64'd1_000_000_000);
  apply_reset();
  wait_ready();
  commit_ok(c);
  running_now = 0;

  foreach (ahead[n]) begin
    if (!running_now) begin
      enable_schedule();
      s = sym(enable_q, enable_i);
      running_now = 1;
    end
    t  = sym_after(s);
    cf = cycle_at(t.f_ns);
    cp = cycle_at(t.p_ns);
    a  = (at_playout[n] ? cp : cf) - ahead[n];
    probe = $sformatf("%s abandon at %s - %0d", by_step[n] ? "step" : "stop",
                      at_playout[n] ? "P" : "F", ahead[n]);

    // whole symbols, and a section of t that stays without data
    u = s;
    run_symbols(u, 2);
    send(cplane(2, 0, t.label, 1, 0, 8, next_seq(2, 0)), vif.cyc);

    fork
      watch_precoder(cf - 40, a + 300);
      begin
        wait_cycle(cf - 200);
        reg_read(A_COUNTER + 4 * C_ABANDONED, v);
        abandoned = int'(v);
        reg_read(A_COUNTER + 4 * C_DL_PLAYED, v);
        played = int'(v);
        reg_read(A_COUNTER + 4 * C_DL_MISSING, v);
        missing = int'(v);
        if (by_step[n]) begin
          m = sym(t.q + 5, n % 14);
          wait_cycle(a - int'(TIME_LATENCY) - 2);
          timeline_step(a - int'(TIME_LATENCY), m.w_ns - HOLDOFF_NS - 2);
          skipped = skipped_before(m, m.w_ns - HOLDOFF_NS - 2);
          end_cycle = cycle_at(m.w_ns) + 100;
        end else begin
          stop_schedule_at(a);
          skipped = 0;
          end_cycle = a + 300;
        end
      end
    join
    $display("INFO %s %s: symbol %0d, prefetch %0d, play-out %0d, abandon %0d", test_name, probe,
             t.label, cf, cp, a);

    for (int x = cf - 40; x <= a + 300; x++) expect_precoder(probe, x, 0, 0, 0, 0, 0);

    wait_cycle(end_cycle);
    expect_counter(C_ABANDONED, abandoned + 1 + skipped);
    expect_counter(C_DL_PLAYED, played);
    expect_counter(C_DL_MISSING, missing + (at_playout[n] ? 1 : 0));
    read_counters();
    if (by_step[n]) begin
      s = sym_after(m);
    end else begin
      running_now = 0;
      wait_cycles(3400);
    end
  end
  run_symbols(s, 2);
  wait_played(s);
  read_counters();
endtask

// TIME STEP OR STOP DURING AN ALIGNMENT

// ENABLE set with its access phase in cycle w and cleared with its access
// phase in cycle x, the two transfers back to back when x is w + 2
task enable_then_stop(int w, int x);
  if (x < w + 2) bench_error($sformatf("stop in cycle %0d too close to the enable in %0d", x, w));
  if (vif.cyc > w - 2) bench_error($sformatf("enable meant for cycle %0d asked in %0d", w, vif.cyc));
  wait_cycle(w - 2);
  @(negedge vif.clk);
  vif.psel_i = 1;
  vif.penable_i = 0;
  vif.pwrite_i = 1;
  vif.paddr_i = APB_AW'(A_CTRL);
  vif.pwdata_i = CTRL_ENABLE;
  vif.pstrb_i = 4'hF;
  vif.pprot_i = 3'b000;
  @(negedge vif.clk);
  vif.penable_i = 1;
  if (vif.cyc != w) bench_error($sformatf("ENABLE written in cycle %0d, meant for %0d", vif.cyc, w));
  @(negedge vif.clk);
  if (apb_err_seen !== 1'b0 || apb_ready_seen !== 1'b1) bench_error("ENABLE write not taken cleanly");
  note_enable(w);
  if (x > w + 2) begin
    vif.psel_i = 0;
    vif.penable_i = 0;
    wait_cycle(x - 2);
    @(negedge vif.clk);
    vif.psel_i = 1;
  end
  vif.penable_i = 0;
  vif.pwdata_i  = 0;
  @(negedge vif.clk);
  vif.penable_i = 1;
  if (vif.cyc != x) bench_error($sformatf("ENABLE cleared in cycle %0d, meant for %0d", vif.cyc, x));
  @(negedge vif.clk);
  if (apb_err_seen !== 1'b0 || apb_ready_seen !== 1'b1) bench_error("ENABLE clear not taken cleanly");
  vif.psel_i = 0;
  vif.penable_i = 0;
  vif.pwrite_i = 0;
  note_disable(x);
endtask

// An enable in cycle w, then a time step with its step cycle in w + gap, or
// ENABLE cleared with its access phase in w + gap. Three probes: a step far
// forward, one back and one a little forward, or a stop followed by a new
// enable at once, 400 cycles later, and after the clear. The schedule must
// come back through the step's own alignment or the new enable.
task t_align_abandon(bit by_step, int gap);
  tb_cfg c;
  tb_sym n2, s;
  int w, x, skipped, cw;
  longint unsigned t_new, t_now, base, q;
  logic [31:0] v;
  c = small_cfg(8, 4);
  timeline_start(vif.cyc + 2, 64'd1_000_000_000 + 777);
  apply_reset();
  wait_ready();
  commit_ok(c);
  for (int probe = 0; probe < 3; probe++) begin
    skipped = 0;
    w = vif.cyc + 40;
    if (by_step) begin
      t_now = block_time(vif.cyc);
      base = (probe == 0) ? t_now + 1_000_000 : (probe == 1) ? t_now - 2_000_000 : t_now + 30_000;
      q = (base + c.pa() + c.rx_early()) / c.period() + 1;
      n2 = sym(q, 4 + probe);
      t_new = n2.w_ns - HOLDOFF_NS - 2;
      skipped = skipped_before(n2, t_new);
      timeline_step(w + gap - int'(TIME_LATENCY), t_new);
      enable_at(w);
      $display("INFO %s probe %0d: enable in cycle %0d, step cycle %0d to %0d ns, %0d skipped",
               test_name, probe, w, w + gap, t_new, skipped);
      s = n2;
    end else begin
      x = w + gap;
      enable_then_stop(w, x);
      $display("INFO %s probe %0d: enable in cycle %0d, cleared in cycle %0d", test_name, probe,
               w, x);
      if (probe == 0) begin
        reg_write(A_CTRL, CTRL_ENABLE, 4'hF, cw);
        note_enable(cw);
      end else begin
        wait_cycles(probe == 1 ? 400 : 3400);
        reg_read(A_STATUS, v);
        if (v[0]) bench_error("STATUS.RUNNING high after ENABLE was cleared");
        enable_schedule();
      end
      s = sym(enable_q, enable_i);
    end
    run_symbols(s, 2);
    wait_played(sym_before(s));
    expect_counter(C_TIME_STEPS, by_step ? probe + 1 : 0);
    expect_counter(C_ABANDONED, skipped);
    read_counters();
    disable_schedule();
    wait_cycles(3400);
    wr(A_COUNTER + 4 * C_ABANDONED, 0);
  end
endtask

// EXACT COUNTER READS
// Events of a counter with their event cycles, and APB transfers placed on
// exact access cycles. A counter takes an event of cycle x at the end of
// x + 1, so a read in x + 2 is the first to see it.
int ev_cycle[$];
int ev_amount[$];
int xfer_cycle[$];
bit xfer_write[$];
int unsigned xfer_addr[$];
logic [31:0] xfer_data[$];

function void event_at(int x, int amount);
  ev_cycle.push_back(x);
  ev_amount.push_back(amount);
endfunction

function void xfer_at(int r, bit write, int unsigned addr, logic [31:0] data);
  int n;
  n = 0;
  while (n < xfer_cycle.size() && xfer_cycle[n] < r) n++;
  xfer_cycle.insert(n, r);
  xfer_write.insert(n, write);
  xfer_addr.insert(n, addr);
  xfer_data.insert(n, data);
endfunction

// Count of events seen by a read in cycle r, from base on
function int seen_at(int r, int base);
  int total;
  total = base;
  foreach (ev_cycle[n]) if (ev_cycle[n] + 2 <= r) total += ev_amount[n];
  return total;
endfunction

// Runs the transfers in order of their access cycles. A read closer than two
// cycles to the transfer before it, or to a write after it, is left out. Each
// read of idx is checked against seen_at() and by the model.
task run_xfers(int unsigned idx, int base, string probe);
  int last_r;
  last_r = -NEVER;
  for (int n = 0; n < xfer_cycle.size(); n++) begin
    int r;
    logic [31:0] v;
    r = xfer_cycle[n];
    if (!xfer_write[n]) begin
      bit clash;
      clash = (r < last_r + 2);
      for (int j = n + 1; j < xfer_cycle.size(); j++)
      if (xfer_write[j] && xfer_cycle[j] < r + 2) clash = 1;
      if (clash) continue;
    end
    if (xfer_write[n]) begin
      if (r < last_r + 2) bench_error($sformatf("%s: write in cycle %0d overlaps", probe, r));
      write_at(xfer_addr[n], xfer_data[n], r);
    end else begin
      read_counter_at(idx, r, v);
      $display("INFO %s %s: %s reads %0d in cycle %0d", test_name, probe, counter_name(idx), v, r);
      if (int'(v) != seen_at(r, base))
        bench_error($sformatf("%s: %s reads %0d in cycle %0d, the test expects %0d", probe,
                              counter_name(idx), v, r, seen_at(r, base)));
    end
    last_r = r;
  end
  xfer_cycle.delete();
  xfer_write.delete();
  xfer_addr.delete();
  xfer_data.delete();
endtask

// CTRL write with its access phase in exactly cycle r
task write_at(int unsigned addr, logic [31:0] data, int r);
  wait_cycle(r - 1);
  vif.psel_i = 1;
  vif.penable_i = 0;
  vif.pwrite_i = 1;
  vif.paddr_i = APB_AW'(addr);
  vif.pwdata_i = data;
  vif.pstrb_i = 4'hF;
  vif.pprot_i = 3'b000;
  @(negedge vif.clk);
  vif.penable_i = 1;
  if (vif.cyc != r) bench_error($sformatf("write in cycle %0d, meant for %0d", vif.cyc, r));
  @(negedge vif.clk);
  if (apb_err_seen !== 1'b0 || apb_ready_seen !== 1'b1) bench_error("write not taken cleanly");
  vif.psel_i = 0;
  vif.penable_i = 0;
  vif.pwrite_i = 0;
  if (addr == A_CTRL) begin
    if (data[0]) note_enable(r);
    else note_disable(r);
  end
endtask

// Symbols whose window opens in [t_ns, t_ns + 11,000 ns), which a step to
// t_ns skips
function int skipped_from(longint unsigned t_ns);
  longint unsigned q0;
  int n;
  q0 = (t_ns + cfg_active.pa() + cfg_active.rx_early()) / cfg_active.period();
  n  = 0;
  for (longint unsigned q = (q0 > 0 ? q0 - 1 : 0); q <= q0 + 1; q++)
  for (int i = 0; i < 14; i++) begin
    tb_sym x;
    x = sym(q, i);
    if (x.w_ns >= t_ns && x.w_ns < t_ns + HOLDOFF_NS) n++;
  end
  return n;
endfunction

// A time step in cycle A whose skip window holds three symbols, followed by
// ENABLE cleared with its access phase in A + later (by_step 0), or by a
// second step in A + later whose skip window holds two (by_step 1).
// ABANDONED is read around each event cycle of the table of a step and a
// stop: the step's abandons in A - 2, the stop's in its abandon cycle less
// two, the skipped symbols in A + 255. A second step up to A + 256 drops the
// first one's skipped symbols. Probes alternate the reads between x + 1 and
// x + 3 and between x and x + 2 around each event cycle x. With reenable at
// 0 or more, ENABLE is set again in A + reenable, which drops the skipped
// symbols up to A + 253.
task t_step_then_stop(bit by_step, int later, int reenable = -1);
  tb_cfg c;
  tb_sym s, k, m, x;
  int a, b, held, skipped, skipped_second, a_stop;
  longint unsigned t_new, t_second;
  c = small_cfg(4, 2);
  c.set_even(4000);
  c.w[W_RX_EARLY] = 1400;
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 4; n++) begin
    int phase;
    string probe;
    phase = n % 2;
    run_symbols(s, 3);
    wr(A_COUNTER + 4 * C_ABANDONED, 0);
    wr(A_COUNTER + 4 * C_TIME_STEPS, 0);
    a = vif.cyc + 100 + 400 * (n / 2);
    // symbols holding a DL slot in A - 1: window open, last beat not yet left
    held = 0;
    x = sym(s.q > 0 ? s.q - 1 : 0, s.i);
    for (int j = 0; j < 20; j++) begin
      if (cycle_at(x.w_ns) <= a - 1 && cycle_at(x.p_ns) + int'(c.k_res()) - 1 >= a) held++;
      x = sym_after(x);
    end
    k = sym(s.q + 4, 2);
    t_new = k.w_ns - 500;
    skipped = skipped_from(t_new);
    if (skipped != 3) bench_error($sformatf("step skip window holds %0d symbols", skipped));
    timeline_step(a - int'(TIME_LATENCY), t_new);
    event_at(a - 2, held);
    b = a + later;
    skipped_second = 0;
    if (by_step) begin
      m = sym(k.q + 10, 5);
      t_second = m.w_ns - 3500;
      skipped_second = skipped_from(t_second);
      if (skipped_second != 2)
        bench_error($sformatf("second skip window holds %0d symbols", skipped_second));
      timeline_step(b - int'(TIME_LATENCY), t_second);
      event_at(b - 2, 0);
      event_at(a + int'(ALIGN_CYCLES) - 1, b > a + int'(ALIGN_CYCLES) ? skipped : 0);
      event_at(b + int'(ALIGN_CYCLES) - 1, skipped_second);
      a_stop = NEVER;
    end else begin
      a_stop = b + 2;
      event_at(a_stop - 2, 0);
      event_at(a + int'(ALIGN_CYCLES) - 1,
               (reenable < 0 || reenable > int'(ALIGN_CYCLES) - 3) ? skipped : 0);
      xfer_at(b, 1, A_CTRL, 0);
      if (reenable >= 0) xfer_at(a + reenable, 1, A_CTRL, CTRL_ENABLE);
    end
    foreach (ev_cycle[e]) begin
      xfer_at(ev_cycle[e] + 1 - phase, 0, 0, 0);
      xfer_at(ev_cycle[e] + 3 - phase, 0, 0, 0);
    end
    probe = $sformatf("probe %0d", n);
    $display("INFO %s %s: step cycle %0d, %s in %0d, %0d symbols held a slot, %0d and %0d skipped",
             test_name, probe, a, by_step ? "second step" : "stop written", b, held, skipped,
             skipped_second);
    run_xfers(C_ABANDONED, 0, probe);
    ev_cycle.delete();
    ev_amount.delete();
    wait_cycles(5000);
    expect_counter(C_ABANDONED, held + ((by_step && later <= int'(ALIGN_CYCLES)) ||
                                        (reenable >= 0 && reenable <= int'(ALIGN_CYCLES) - 3) ?
                                        0 : skipped) + skipped_second);
    expect_counter(C_TIME_STEPS, by_step ? 2 : 1);
    read_counters();
    if (by_step || reenable >= 0) begin
      s = by_step ? sym(m.q, m.i + 2) : sym(enable_q, enable_i);
      while (cycle_at(s.w_ns) < vif.cyc + 20) s = sym_after(s);
    end else begin
      enable_schedule();
      s = sym(enable_q, enable_i);
    end
  end
  run_symbols(s, 3);
  wait_played(sym_before(s));
  read_counters();
endtask

// CLOCK RATE OF PTP TIME IN THE CHECK

// Symbols in pairs gap ns apart, a pair every pitch ns, seven pairs a slot
function void pair_offsets(tb_cfg c, int unsigned gap, int unsigned pitch);
  for (int i = 0; i < 14; i++) c.w[W_SYM_OFFSET+i] = 32'((i / 2) * pitch + (i % 2) * gap);
  c.w[W_SLOT_PERIOD] = 32'(7 * pitch);
endfunction

// Eight layers by 275 PRBs with the pairs gap ns apart
function tb_cfg pair_cfg(int unsigned gap);
  tb_cfg c;
  c = small_cfg(275, 8);
  pair_offsets(c, gap, 25000);
  c.w[W_PLAYOUT_ADVANCE] = 5000;
  c.w[W_RX_EARLY] = 14000;
  c.w[W_RX_LATE] = 1000;
  c.w[W_PREFETCH_LEAD] = 50;
  for (int l = 0; l < 16; l++) c.w[W_UL_DEADLINE+l] = 20000;
  return c;
endfunction

// PTP time 100 ppm fast. Pairs 10,363 ns apart pass the check only without
// the clock-rate margin, and the second symbol of a pair then meets the
// play-out of the first. The set must be refused with code 11, and the set
// one margin inside must then play every symbol.
task t_check_rate_code11();
  tb_cfg passing, outside;
  tb_sym s, last;
  int code;
  longint unsigned slot;
  passing = pair_cfg(10383);
  outside = pair_cfg(10363);
  timeline_start(vif.cyc + 2, 64'd1_000_000_000, 100);
  apply_reset();
  wait_ready();
  commit_ok(passing);
  commit(outside, code, slot);
  if (code != 11) bench_error($sformatf("pairs 10,363 ns apart gave code %0d, expected 11", code));
  enable_schedule();
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 28; n++) begin
    last = s;
    run_symbols(s, 1);
  end
  wait_played(last);
  expect_counter(C_ABANDONED, 0);
  read_counters();
endtask

// The set just inside code 11 with PTP time ppm fast plays every symbol,
// every first beat on its instant
task t_check_rate_inside(int ppm);
  tb_cfg c;
  tb_sym s, last;
  c = pair_cfg(10383);
  bring_up_rate(c, ppm);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 28; n++) begin
    last = s;
    run_symbols(s, 1);
  end
  wait_played(last);
  expect_counter(C_ABANDONED, 0);
  read_counters();
  if (first_exact_pass < 28)
    bench_error($sformatf("only %0d first beats checked on their instant", first_exact_pass));
endtask

task bring_up_rate(tb_cfg cfg, int ppm);
  timeline_start(vif.cyc + 2, 64'd1_000_000_000, ppm);
  apply_reset();
  wait_ready();
  commit_ok(cfg);
  enable_schedule();
endtask

// Codes 6, 8, 10, 11 and 13 each just inside the rule with the clock-rate
// margin, and just outside it while still inside the rule without it
task t_check_rate_limits();
  tb_cfg c, passing, outside;
  int code;
  longint unsigned slot;
  int rules[5] = '{6, 8, 10, 11, 13};
  timeline_start(vif.cyc + 2, 64'd1_000_000_000);
  apply_reset();
  wait_ready();
  foreach (rules[n]) begin
    c = small_cfg(8, 4);
    passing = c.copy();
    outside = c.copy();
    case (rules[n])
      // lead + 157 cycles: 591.58 ns
      6: begin
        passing.w[W_RX_LATE]  = 592;
        outside.w[W_RX_LATE] = 591;
      end
      // 14,400 - 3,424 cycles: 3,679.2 ns
      8: begin
        passing.w[W_RX_EARLY]  = 3679;
        outside.w[W_RX_EARLY] = 3680;
      end
      // 16 x 1,760 / 20 cycles: 4,408.6 ns
      10: begin
        passing.w[W_PACER_RATE] = 20;
        passing.set_even(4409);
        passing.w[W_RX_EARLY] = 2400;
        outside = passing.copy();
        outside.set_even(4408);
      end
      // 3,300 cycles + 50 ns: 10,382.64 ns
      11: begin
        passing = pair_cfg(10383);
        outside = pair_cfg(10382);
      end
      // ceil(148 cycles) = 464 ns before the 10,000 ns deadline
      13: begin
        passing.w[W_UL_TX_OPEN]  = 9536;
        outside.w[W_UL_TX_OPEN] = 9537;
      end
      default: ;
    endcase
    if (outside.check_code(null, 1) != 0)
      bench_error($sformatf("the set outside rule %0d fails the check without the margin too", rules[n]));
    commit(outside, code, slot);
    if (code != rules[n])
      bench_error($sformatf("just outside rule %0d: code %0d, expected %0d", rules[n], code, rules[n]));
    commit(passing, code, slot);
    if (code != 0) bench_error($sformatf("just inside rule %0d: code %0d, expected 0", rules[n], code));
  end
  read_counters();
endtask

// The set just inside code 10 drains every UL symbol while PTP time runs
// 1,000 ppm fast, four 8-PRB packets a symbol at PACER_RATE 20
task t_check_rate_drain();
  tb_cfg c;
  tb_sym s, last;
  c = ul_cfg(8, 4, 4409);
  c.w[W_PACER_RATE] = 20;
  c.w[W_RX_EARLY] = 2400;
  tready_mode = TREADY_HIGH;
  bring_up_rate(c, 1000);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 20; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    ul_describe_all(s, 4);
    comb_send(s, cycle_at(s.s_ns) + 8);
    last = s;
    s = sym_after(s);
  end
  ul_wait_done(last);
  read_counters();
  expect_counter(C_UL_PACKETS, 80);
  expect_counter(C_UL_OVERRUN, 0);
  expect_counter(C_UL_LATE, 0);
endtask

// U-PLANE FRAME WITH AN EMPTY LAST BEAT

// Adds beats with no byte kept after the frame's last one
function tb_frame with_empty_beats(tb_frame f, int beats);
  for (int n = 0; n < beats; n++) f.data.push_back('0);
  f.keep_last = '0;
  return f;
endfunction

// Packets of 2, 6, 10 and 14 PRBs, each a whole number of full beats,
// followed by a last beat with tkeep zero, so their length is still 32 + 48
// x count. They must be accepted and played. Two empty beats make the frame
// too long, and a header-only frame with an empty second beat is 64 bytes.
task t_uplane_empty_last_beat();
  tb_cfg c;
  tb_sym s;
  int cw;
  int unsigned counts[4] = '{2, 6, 10, 14};
  c = small_cfg(16, 4);
  bring_up(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 2; n++) begin
    wait_cycle(cycle_at(s.w_ns) - 4);
    cw = cycle_at(s.w_ns) + 1;
    for (int l = 0; l < 4; l++) begin
      int unsigned st = 2 * n;
      send(cplane(2, l, s.label, l, st, counts[l], next_seq(2, l)), cw, 0, 20 * n);
      send(with_empty_beats(uplane(l, s.label, l, st, counts[l], next_seq(1, l)), 1), cw, 0, 20 * n);
    end
    s = sym_after(s);
  end
  wait_cycle(cycle_at(s.w_ns) - 4);
  cw = cycle_at(s.w_ns) + 1;
  // two empty beats: 192 bytes for 2 PRBs, malformed
  send(cplane(2, 0, s.label, 0, 0, 2, next_seq(2, 0)), cw);
  send(with_empty_beats(uplane(0, s.label, 0, 0, 2, next_seq(1, 0)), 2), cw);
  // DL and UL header-only frames with an empty second beat, malformed, and
  // the packet of the refused descriptor, unmatched
  send(with_empty_beats(cplane(2, 1, s.label, 1, 0, 2, seq_next[1][1]), 1), cw);
  send(uplane(1, s.label, 1, 0, 2, next_seq(1, 1)), cw);
  send(with_empty_beats(cplane(3, 2, s.label, 2, 0, 2, seq_next[2][2]), 1), cw);
  // an ordinary packet
  send(cplane(2, 3, s.label, 3, 0, 6, next_seq(2, 3)), cw);
  send(uplane(3, s.label, 3, 0, 6, next_seq(1, 3)), cw);
  wait_played(s);
  read_counters();
  expect_counter(C_RX_ACCEPT_U, 9);
  expect_counter(C_RX_ACCEPT_C, 10);
  expect_counter(C_RX_MALFORMED, 3);
  expect_counter(C_RX_UNMATCHED, 1);
endtask

// LAYOUT BUILD, MAX_PRB_P = 64

// As bring_up, with CARRIER written even where it equals its reset value
task bring_up_64(tb_cfg cfg);
  timeline_start(vif.cyc + 2, 64'd1_000_000_000);
  apply_reset();
  wait_ready();
  wr(A_SHADOW + 4 * W_CARRIER, cfg.w[W_CARRIER]);
  commit_ok(cfg);
  enable_schedule();
endtask

// Reset values and the PRB limit of the configuration check
task t64_carrier_limit();
  tb_cfg c;
  int code;
  longint unsigned slot;
  logic [31:0] v;
  int unsigned bad_prbs[3] = '{65, 275, 0};
  if (TB_MAX_PRB != 64) bench_error($sformatf("test built for MAX_PRB_P = %0d, meant for 64", TB_MAX_PRB));
  timeline_start(vif.cyc + 2, 64'd1_000_000_000);
  apply_reset();
  wait_cycle(rst_release + CLEAR_CYCLES - 40);
  reg_read(A_STATUS, v);
  if (v[2]) bench_error($sformatf("STATUS.READY high %0d cycles after reset", vif.cyc - rst_release));
  wait_ready();
  reg_read(A_SHADOW + 4 * W_CARRIER, v);
  reg_read(A_ACTIVE + 4 * W_CARRIER, v);
  if (v !== 32'h0010_0040) bench_error($sformatf("active CARRIER reads 0x%08x after reset, expected 0x00100040", v));
  foreach (bad_prbs[n]) begin
    c = new();
    c.set_carrier(bad_prbs[n], 16);
    commit(c, code, slot);
    if (code != 2) bench_error($sformatf("%0d PRBs gave code %0d, expected 2", bad_prbs[n], code));
    reg_read(A_ACTIVE + 4 * W_CARRIER, v);
    if (v !== 32'h0010_0040) bench_error($sformatf("active CARRIER 0x%08x after a refused set", v));
  end
  c = new();
  c.set_carrier(64, 8);
  commit(c, code, slot);
  if (code != 0) bench_error($sformatf("64 PRBs gave code %0d, expected 0", code));
  read_counters();
endtask

// Full DL traffic at 16 layers by 64 PRBs, with sets of 65 and 275 PRBs
// committed under it, which must be refused and leave the carrier as it was
task t64_full_traffic();
  tb_cfg c, wide;
  tb_sym s;
  int code;
  longint unsigned slot;
  logic [31:0] v;
  int unsigned wide_prbs[2] = '{65, 275};
  c = small_cfg(64, 16);
  c.set_even(6000);
  c.w[W_RX_EARLY] = 4000;
  bring_up_64(c);
  s = sym(enable_q, enable_i);
  traffic_stop = 0;
  traffic_gap = 0;
  traffic_desc_mask = 16'hFFFF;
  traffic_data_mask = 16'hFFFF;
  traffic_safe = c;
  fork
    traffic_loop(s, cycle_at(s.w_ns) + 3 * 21504);
    begin
      foreach (wide_prbs[n]) begin
        wait_cycles(14000);
        wide = c.copy();
        wide.set_carrier(wide_prbs[n], 16);
        commit(wide, code, slot);
        if (code != 2)
          bench_error($sformatf("%0d PRBs under traffic gave code %0d, expected 2", wide_prbs[n], code));
        reg_read(A_ACTIVE + 4 * W_CARRIER, v);
        if (v !== c.w[W_CARRIER]) bench_error($sformatf("active CARRIER 0x%08x after a refused set", v));
      end
    end
  join
  traffic_safe = null;
  wait_cycles(2000);
  read_counters();
endtask

// Windows opening 16 cycles after the clear of the slot at the ring pointer
// ends, at RX_EARLY on the limit of rule 8 with the 768-cycle clear of this
// build. Every symbol must get its slot and play.
task t64_clear_time();
  tb_cfg c;
  tb_sym s;
  c = small_cfg(64, 16);
  c.w[W_RX_EARLY] = 9540;
  for (int l = 0; l < 16; l++) c.w[W_UL_DEADLINE+l] = 7000;
  bring_up_64(c);
  s = sym(enable_q, enable_i);
  run_symbols(s, 20);
  wait_played(sym_before(s));
  expect_counter(C_ABANDONED, 0);
  read_counters();
endtask

// Layout build. One-PRB symbols 1,000 ns apart, which rule 8 allows only
// with the 768-cycle clear, so a time step to 500 ns before a window open
// skips eleven symbols. They count as six events of A + 255 and five of
// A + 256, read on exact cycles around both in two probes.
task t64_step_skip_many();
  tb_cfg c;
  tb_sym s, k, x;
  int a, held, skipped;
  longint unsigned t_new;
  c = small_cfg(1, 1);
  c.set_even(1000);
  c.w[W_MTU] = 66;
  c.w[W_PLAYOUT_ADVANCE] = 500;
  c.w[W_RX_EARLY] = 400;
  c.w[W_RX_LATE] = 300;
  for (int l = 0; l < 16; l++) c.w[W_UL_DEADLINE+l] = 1000;
  bring_up_64(c);
  s = sym(enable_q, enable_i);
  for (int n = 0; n < 2; n++) begin
    run_symbols(s, 4);
    wr(A_COUNTER + 4 * C_ABANDONED, 0);
    a = vif.cyc + 100;
    held = 0;
    x = sym(s.q, s.i);
    for (int j = 0; j < 8; j++) x = sym_before(x);
    for (int j = 0; j < 30; j++) begin
      if (cycle_at(x.w_ns) <= a - 1 && cycle_at(x.p_ns) + int'(c.k_res()) - 1 >= a) held++;
      x = sym_after(x);
    end
    k = sym(s.q + 3, 6);
    t_new = k.w_ns - 500;
    skipped = skipped_from(t_new);
    if (skipped != 11) bench_error($sformatf("step skip window holds %0d symbols", skipped));
    timeline_step(a - int'(TIME_LATENCY), t_new);
    event_at(a - 2, held);
    event_at(a + int'(ALIGN_CYCLES) - 1, 6);
    event_at(a + int'(ALIGN_CYCLES), skipped - 6);
    foreach (ev_cycle[e]) begin
      xfer_at(ev_cycle[e] + 1 - n, 0, 0, 0);
      xfer_at(ev_cycle[e] + 3 - n, 0, 0, 0);
    end
    $display("INFO %s probe %0d: step cycle %0d, %0d symbols held a slot, %0d skipped", test_name,
             n, a, held, skipped);
    run_xfers(C_ABANDONED, 0, $sformatf("probe %0d", n));
    ev_cycle.delete();
    ev_amount.delete();
    wait_cycles(4000);
    expect_counter(C_ABANDONED, held + skipped);
    read_counters();
    s = k;
    while (cycle_at(s.w_ns) < vif.cyc + 20) s = sym_after(s);
  end
  run_symbols(s, 3);
  wait_played(sym_before(s));
  read_counters();
endtask

task add_dl_cover_names();
  string names[] = '{
      "slot_left_during_lookup",
      "underrun_tail_not_taken",
      "underrun_at_first_lost_beat",
      "frame_while_aligning",
      "late_frame_after_alignment",
      "playout_stopped_by_enable",
      "abort_on_last_beat"
  };
  foreach (names[n]) cover_names.push_back(names[n]);
endtask

task run_test(string name);
  add_dl_cover_names();
  case (name)
    "top_reset_values": t_reset_values();
    "top_normal_cp": t_normal_cp();
    "top_unequal_offsets": t_unequal_offsets();
    "top_layers_1_to_16": t_layers_1_to_16();
    "top_rotation_all": t_rotation_all();
    "top_prb274_midrow": t_prb274_midrow();
    "top_split_mtu9000": t_split_mtu9000();
    "top_split_mtu1500": t_split_mtu1500();
    "top_window_edges": t_window_edges();
    "top_missing_duplicate": t_missing_duplicate();
    "top_layers_change": t_layers_change();
    "top_step_receive": t_step_receive();
    "top_step_playout": t_step_playout();
    "top_wrap_high_time": t_wrap_high_time();
    "top_reset_traffic": t_reset_traffic();
    "top_random_1", "top_random_2", "top_random_3", "top_random_4", "top_random_5": t_random();
    "top_cplane_padding": t_cplane_padding();
    "top_back_to_back": t_back_to_back();
    "top_period_change": t_period_change();
    "top_shadow_busy": t_shadow_busy();
    "top_timing_changeover": t_timing_changeover();
    "top_seq_restart": t_seq_restart();
    "top_full_carrier": t_full_carrier();
    "top_stalled_packet_reuse": t_stalled_packet_reuse();
    "top_prefetch_on_last_beat": t_prefetch_on_last_beat();
    "top_prefetch_on_last_beat_fast": t_prefetch_fast(2400);
    "top_descriptor_burst": t_descriptor_burst();
    "top_step_pending_commit": t_step_pending_commit();
    "top_ctrl_enable_commit": t_ctrl_enable_commit();
    "top_random_full": t_random_full();
    "top_random_steps_1", "top_random_steps_2": t_random_steps();
    "top_random_commits_1", "top_random_commits_2", "top_random_timing": t_random_commits();
    "top_underrun_tail_never": t_underrun_tail_never();
    "top_underrun_tail_late": t_underrun_tail_late();
    "top_stop_during_playout": t_stop_during_playout();
    "top_frames_while_aligning": t_frames_while_aligning();
    "top_abandon_near_first_beat": t_abandon_near_first_beat();
    "top_abandon_at_refusal": t_abandon_at_refusal();
    "top_abandon_before_instant": t_abandon_before_instant();
    "top_align_step_2": t_align_abandon(1, 2);
    "top_align_step_3": t_align_abandon(1, 3);
    "top_align_step_8": t_align_abandon(1, 8);
    "top_align_step_32": t_align_abandon(1, 32);
    "top_align_step_64": t_align_abandon(1, 64);
    "top_align_step_100": t_align_abandon(1, 100);
    "top_align_step_256": t_align_abandon(1, 256);
    "top_align_step_257": t_align_abandon(1, 257);
    "top_align_step_258": t_align_abandon(1, 258);
    "top_align_step_259": t_align_abandon(1, 259);
    "top_align_step_260": t_align_abandon(1, 260);
    "top_align_stop_2": t_align_abandon(0, 2);
    "top_align_stop_3": t_align_abandon(0, 3);
    "top_align_stop_8": t_align_abandon(0, 8);
    "top_align_stop_32": t_align_abandon(0, 32);
    "top_align_stop_64": t_align_abandon(0, 64);
    "top_align_stop_100": t_align_abandon(0, 100);
    "top_align_stop_256": t_align_abandon(0, 256);
    "top_align_stop_257": t_align_abandon(0, 257);
    "top_step_then_stop": t_step_then_stop(0, 0);
    "top_step_then_stop_100": t_step_then_stop(0, 100);
    "top_step_then_stop_254": t_step_then_stop(0, 254);
    "top_step_then_step_150": t_step_then_stop(1, 150);
    "top_step_then_step_300": t_step_then_stop(1, 300);
    "top_step_stop_enable_253": t_step_then_stop(0, 0, 253);
    "top_step_stop_enable_254": t_step_then_stop(0, 0, 254);
    "top_check_rate_code11": t_check_rate_code11();
    "top_check_rate_inside_1000ppm": t_check_rate_inside(1000);
    "top_check_rate_inside_1953ppm": t_check_rate_inside(1953);
    "top_check_rate_limits": t_check_rate_limits();
    "top_check_rate_drain": t_check_rate_drain();
    "top_uplane_empty_last_beat": t_uplane_empty_last_beat();
    "top64_carrier_limit": t64_carrier_limit();
    "top64_full_traffic": t64_full_traffic();
    "top64_clear_time": t64_clear_time();
    "top64_step_skip_many": t64_step_skip_many();
    default: run_ul_test(name);
  endcase
endtask
