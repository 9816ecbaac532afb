// Test cases of the register testbench, included inside tb_regs.

// Reset values, read in the first cycle after reset
task automatic test_reset_values();
  set_t s;
  start_test();
  s = reset_set();
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b0;
  paddr   = ID;
  @(posedge clk);
  #1;
  penable = 1'b1;
  @(negedge clk);
  if (!pready || pslverr || prdata != 32'h4D46_4801) fail_check("ID right after reset");
  @(posedge clk);
  #1;
  psel    = 1'b0;
  penable = 1'b0;
  expect_read(CTRL, 0, "CTRL");
  expect_read(STATUS, 0, "STATUS");
  ring_ready = 1'b1;
  tb_running = 1'b1;
  expect_read(STATUS, 32'h5, "STATUS running and ready");
  ring_ready = 1'b0;
  tb_running = 1'b0;
  expect_read(APPLIED_SLOT, 0, "APPLIED_SLOT");
  expect_read(IRQ_STATUS, 0, "IRQ_STATUS");
  expect_read(IRQ_ENABLE, 0, "IRQ_ENABLE");
  expect_read(CHECK_CODE, 0, "CHECK_CODE");
  expect_read(MAX_PKT_PRBS, 187, "MAX_PKT_PRBS");
  foreach (s[offset]) begin
    expect_read(SHADOW + 12'(offset), s[offset], "shadow reset");
    expect_read(ACTIVE + 12'(offset), s[offset], "active reset");
  end
  for (int c = 0; c < COUNTERS; c++) expect_read(COUNTER + 12'(4 * c), 0, "counter reset");
  if (irq) fail_check("irq after reset");
  if (enable) fail_check("enable after reset");
  if (cfg_pending_valid) fail_check("pending after reset");
  end_test("regs_reset_values");
endtask

// Shadow words read back their writable bits, byte strobes honoured
task automatic test_read_write();
  set_t s;
  start_test();
  s = reset_set();
  foreach (words[w]) begin
    logic [31:0] data;
    data = $urandom();
    write_reg(SHADOW + 12'(words[w].offset), data);
    if (last_error) fail_check("PSLVERR on a shadow write");
    expect_read(SHADOW + 12'(words[w].offset), data & words[w].mask, "shadow");
    // One byte at a time: the others keep their value
    apb(1'b1, SHADOW + 12'(words[w].offset), ~data, 4'b0010);
    expect_read(SHADOW + 12'(words[w].offset),
                ((data & 32'hFFFF_00FF) | (~data & 32'h0000_FF00)) & words[w].mask,
                "shadow byte strobe");
    expect_read(ACTIVE + 12'(words[w].offset), s[words[w].offset], "active untouched");
  end
  write_reg(IRQ_ENABLE, 32'hFFFF_FFFF);
  expect_read(IRQ_ENABLE, 32'h3F, "IRQ_ENABLE bits");
  apb(1'b1, CTRL, 32'h1, 4'b0000);
  expect_read(CTRL, 0, "CTRL without strobe");
  write_reg(CTRL, 32'h1);
  expect_read(CTRL, 1, "CTRL ENABLE");
  if (!enable) fail_check("enable_o");
  end_test("regs_read_write");
endtask

// PSLVERR: unmapped addresses, read-only registers, no effect
task automatic test_pslverr();
  logic [11:0] unmapped[$] = '{12'h020, 12'h0FC, 12'h13C, 12'h078, 12'h07C, 12'h1C0,
                               12'h23C, 12'h2C0, 12'h354, 12'h37C, 12'h400, 12'hFFC};
  logic [11:0] read_only[$] = '{ID, STATUS, APPLIED_SLOT, CHECK_CODE, MAX_PKT_PRBS,
                                12'h200, 12'h204, 12'h240, 12'h2BC};
  set_t s;
  start_test();
  s = reset_set();
  foreach (unmapped[a]) begin
    apb(1'b0, unmapped[a], '0, 4'h0);
    if (!last_error || last_data != 0) fail_check($sformatf("read of 0x%03h", unmapped[a]));
    apb(1'b1, unmapped[a], 32'hFFFF_FFFF, 4'hF);
    if (!last_error) fail_check($sformatf("write of 0x%03h", unmapped[a]));
  end
  foreach (read_only[a]) begin
    logic [31:0] previous;
    read_reg(read_only[a], previous);
    apb(1'b1, read_only[a], ~previous, 4'hF);
    if (!last_error) fail_check($sformatf("write of read-only 0x%03h", read_only[a]));
    expect_read(read_only[a], previous, "read-only unchanged");
  end
  // Bits 1:0 of the address are ignored
  expect_read(ID | 12'h003, 32'h4D46_4801, "ID with low address bits");
  // Counters clear on a write, without an error
  cnt_ev.rx_frame = 1'b1;
  wait_cycles(1);
  cnt_ev.rx_frame = 1'b0;
  apb(1'b1, COUNTER, 32'h1234, 4'h0);
  if (last_error) fail_check("PSLVERR on a counter write");
  expect_read(COUNTER, 0, "counter cleared");
  end_test("regs_pslverr");
endtask

// Commit while stopped: BUSY, locked shadow, second commit refused, applied at once
task automatic test_commit_stopped();
  set_t        s;
  int unsigned mpp;
  int unsigned cycles;
  logic [31:0] status;
  start_test();
  s = good_set();
  s[8'h18] = 1500;
  s[8'h00] = 32'h0004_0064;  // 4 layers, 100 PRBs
  if (model_code(s, mpp) != 0) fail_check("bench: set does not pass");
  write_set(s);
  write_reg(IRQ_ENABLE, 32'h1);
  write_reg(CTRL, 32'h2);
  read_reg(STATUS, status);
  if (!status[1]) fail_check("BUSY not set by COMMIT");
  expect_read(CTRL, 0, "COMMIT reads 0");
  apb(1'b1, SHADOW + 12'h18, 32'd2000, 4'hF);
  if (!last_error) fail_check("shadow write while busy accepted");
  apb(1'b1, CTRL, 32'h2, 4'hF);
  if (!last_error) fail_check("second COMMIT accepted");
  expect_read(SHADOW + 12'h18, 1500, "shadow kept while busy");
  wait_idle(cycles);
  foreach (s[offset]) expect_read(ACTIVE + 12'(offset), s[offset], "active after commit");
  expect_read(MAX_PKT_PRBS, mpp, "MAX_PKT_PRBS");
  expect_read(IRQ_STATUS, 32'h1, "APPLIED");
  expect_read(CHECK_CODE, 0, "no refusal");
  if (!irq) fail_check("irq with APPLIED enabled");
  if (cfg_active.mtu != 1500 || cfg_derived.max_pkt_prbs != PRB_W'(mpp)) fail_check("cfg_active_o");
  write_reg(IRQ_STATUS, 32'h1);
  expect_read(IRQ_STATUS, 0, "APPLIED cleared");
  if (irq) fail_check("irq after clear");
  // A write after the commit is accepted again
  write_reg(SHADOW + 12'h18, 2000);
  if (last_error) fail_check("shadow write after commit");
  end_test("regs_commit_stopped");
endtask

// Commit while running: the set waits for the timebase's slot boundary
task automatic test_commit_pending();
  set_t        s;
  int unsigned mpp;
  logic [31:0] status;
  int unsigned waited;
  start_test();
  tb_running = 1'b1;
  s = good_set();
  s[8'h18] = 8000;
  s[8'h00] = 32'h0008_0113;
  write_set(s);
  write_reg(CTRL, 32'h3);  // ENABLE and COMMIT in one write
  if (!enable) fail_check("ENABLE not applied with COMMIT");
  waited = 0;
  while (!cfg_pending_valid && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
  if (!cfg_pending_valid) fail_check("no pending set");
  if (cfg_pending.mtu != 8000 || cfg_pending.layers != 8) fail_check("pending set differs");
  void'(model_code(s, mpp));
  if (cfg_pending_derived.max_pkt_prbs != PRB_W'(mpp)) fail_check("pending max_pkt_prbs");
  wait_cycles(50);
  read_reg(STATUS, status);
  if (status != 32'h3) fail_check($sformatf("STATUS 0x%0h while waiting", status));
  apb(1'b1, CTRL, 32'h3, 4'hF);
  if (!last_error) fail_check("COMMIT accepted while a set waits");
  apb(1'b1, SHADOW + 12'h18, 32'd1500, 4'hF);
  if (!last_error) fail_check("shadow write accepted while a set waits");
  if (cfg_pending.mtu != 8000) fail_check("waiting set changed");
  expect_read(ACTIVE + 12'h18, 9000, "active kept while waiting");
  @(posedge clk);
  #1;
  cfg_apply      = 1'b1;
  cfg_apply_slot = 32'hDEAD_0123;
  @(posedge clk);
  #1;
  cfg_apply = 1'b0;
  if (cfg_pending_valid) fail_check("pending after apply");
  if (cfg_active.mtu != 8000) fail_check("active not updated on apply");
  expect_read(APPLIED_SLOT, 32'hDEAD_0123, "APPLIED_SLOT");
  expect_read(ACTIVE + 12'h00, 32'h0008_0113, "active CARRIER");
  expect_read(MAX_PKT_PRBS, mpp, "MAX_PKT_PRBS after apply");
  expect_read(STATUS, 32'h1, "not busy after apply");
  expect_read(IRQ_STATUS, 32'h1, "APPLIED");

  // A waiting set applies at once when the schedule stops
  s[8'h18] = 66;
  write_reg(SHADOW + 12'h18, 66);
  write_reg(CTRL, 32'h3);
  waited = 0;
  while (!cfg_pending_valid && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
  tb_running = 1'b0;
  wait_cycles(2);
  if (cfg_pending_valid || cfg_active.mtu != 66) fail_check("set not applied on stop");
  expect_read(MAX_PKT_PRBS, 1, "MAX_PKT_PRBS at MTU 66");
  end_test("regs_commit_pending");
endtask

// Commit one set and compare the refusal code with the model
task automatic check_code(input set_t s, input int unsigned intended, input string what);
  int unsigned mpp;
  int unsigned expected;
  int unsigned cycles;
  logic [31:0] code;
  logic [31:0] irq_status;
  expected = model_code(s, mpp);
  if (intended != 99 && expected != intended) begin
    fail_check($sformatf("bench: %s gives code %0d in the model, meant %0d", what, expected,
                         intended));
  end
  write_reg(IRQ_STATUS, 32'h7);
  write_reg(CHECK_CODE, 0);
  write_set(s);
  write_reg(CTRL, 32'h2);
  wait_idle(cycles);
  read_reg(IRQ_STATUS, irq_status);
  read_reg(CHECK_CODE, code);
  if (expected == 0) begin
    if (irq_status != 32'h1) fail_check($sformatf("%s: refused with %0d", what, code));
    if (cfg_derived.max_pkt_prbs != PRB_W'(mpp)) fail_check($sformatf("%s: max_pkt_prbs", what));
  end else begin
    if (irq_status != 32'h2 || code != expected) begin
      fail_check($sformatf("%s: code %0d irq 0x%0h, expected code %0d", what, code,
                           irq_status, expected));
    end
  end
endtask

// Every rule, each just outside and just inside its limit
task automatic test_check_codes();
  set_t s;
  set_t base;
  start_test();
  base = good_set();

  check_code(reset_set(), 0, "reset set");
  s = base; s[8'h00] = 32'h0000_0113; check_code(s, 1, "no layers");
  s = base; s[8'h00] = 32'h0011_0113; check_code(s, 1, "17 layers");
  s = base; s[8'h00] = 32'h0010_0000; check_code(s, 2, "no PRBs");
  s = base; s[8'h00] = 32'h0010_0114; check_code(s, 2, "276 PRBs");
  s = base; s[8'h18] = 65; check_code(s, 3, "MTU 65");
  s = base; s[8'h18] = 9001; check_code(s, 3, "MTU 9001");
  s = base; s[8'h00] = 32'h0001_0113; s[8'h18] = 66; check_code(s, 0, "MTU 66");

  // Rule 12 sits with the range rules, after rule 3 and before rule 4
  s = base; s[8'h34] = 0; check_code(s, 12, "pacer rate 0");
  s = base; s[8'h34] = 626; check_code(s, 12, "pacer rate 626");
  s = base; s[8'h34] = 625; check_code(s, 0, "pacer rate 625");
  s = base; s[8'h00] = 32'h0001_0001; s[8'h34] = 1; check_code(s, 0, "pacer rate 1, one PRB");
  s = base; s[8'h34] = 0; s[8'h44] = 0; check_code(s, 12, "pacer rate 0 and equal offsets");
  s = base; s[8'h34] = 0; s[8'h18] = 65; check_code(s, 3, "pacer rate 0 and MTU 65");
  s = base; s[8'h44] = 0; check_code(s, 4, "equal offsets");
  s = base; s[8'h74] = 500000; check_code(s, 4, "last offset at the period");
  s = base; s[8'h14] = 39; check_code(s, 5, "lead 39");
  s = base; s[8'h14] = 1001; check_code(s, 5, "lead 1001");
  s = base; s[8'h14] = 1000; check_code(s, 0, "lead 1000");
  // Rule 6: 157 cycles of 12,825 / 4,096 ns after a lead of 50, limit 541.58
  s = base; s[8'h10] = 541; check_code(s, 6, "late 541");
  s = base; s[8'h10] = 542; check_code(s, 0, "late 542");
  s = base; s[8'h0C] = 2000; check_code(s, 7, "early equal to late");

  // Rule 8: Tmin(3) = 107031, K = 3300, 6628 cycles, limit 86278.05
  s = base; s[8'h0C] = 86279; check_code(s, 8, "early 86279");
  s = base; s[8'h0C] = 86278;
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 10000;
  check_code(s, 0, "early 86278");

  // Rule 9: Tmin(4) = 142708, limit 142708 - 75000 - 10
  s = base; s[8'h9C] = 67707; check_code(s, 9, "deadline 67707, inside the margin");
  s = base; s[8'h9C] = 67698; check_code(s, 9, "deadline 67698");
  s = base; s[8'h9C] = 67697; check_code(s, 0, "deadline 67697");

  // Rule 10: a full symbol drains in 5452.6 cycles at 100 Gb/s, counted as 17072.64 ns
  s = base; even_offsets(s, 17072); s[8'h0C] = 20000;
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 20000;
  check_code(s, 10, "drain spacing 17072");
  even_offsets(s, 17073);
  check_code(s, 0, "drain spacing 17073");
  s = base; s[8'h34] = 1; check_code(s, 10, "pacer rate 1");

  // Rule 11: K x 12825 / 4096 + 50 = 10382.64 ns, one layer so that rule 10 holds
  s = base; s[8'h00] = 32'h0001_0113; even_offsets(s, 10382); s[8'h0C] = 10000;
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 10000;
  check_code(s, 11, "play-out spacing 10382");
  s[8'h04] = 14 * 10383;
  for (int unsigned i = 0; i < 14; i++) s[8'h40 + 4 * i] = i * 10383;
  check_code(s, 0, "play-out spacing 10383");

  // Rule 13: 148 cycles of 141 beats round up to 464 ns, so UL_TX_OPEN may be at most
  // 50000 - 464
  s = base; s[8'h30] = 49537; check_code(s, 13, "open 49537");
  s = base; s[8'h30] = 49536; check_code(s, 0, "open 49536");
  // 144 cycles at MTU 8706 are 450.88 ns, rounded up to 451
  s = base; s[8'h18] = 8706; s[8'h30] = 49550; check_code(s, 13, "open 49550 at 137 beats");
  s = base; s[8'h18] = 8706; s[8'h30] = 49549; check_code(s, 0, "open 49549 at 137 beats");
  // The smallest deadline decides, also on a stream above the layer count
  s = base; s[8'h00] = 32'h0004_0113; s[8'h30] = 20000; s[8'hB0] = 20463;
  check_code(s, 13, "deadline 20463 on stream 12");
  s[8'hB0] = 20464; check_code(s, 0, "deadline 20464 on stream 12");
  // Rule 11 comes first
  s = base; s[8'h00] = 32'h0001_0113; even_offsets(s, 10382); s[8'h0C] = 10000;
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 10000;
  s[8'h30] = 9600; check_code(s, 11, "play-out and open both fail");
  even_offsets(s, 10383); check_code(s, 13, "open 9600 at deadline 10000");

  // Second points of rules 6, 8 and 11, and rule 10 exactly at its limit of 20520 ns
  s = base; s[8'h18] = 8658; s[8'h10] = 525; check_code(s, 6, "late 525 at 136 beats");
  s = base; s[8'h18] = 8658; s[8'h10] = 526; check_code(s, 0, "late 526 at 136 beats");
  s = base; s[8'h00] = 32'h0010_0112;
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 10000;
  s[8'h0C] = 86316; check_code(s, 8, "early 86316 at 274 PRBs");
  s[8'h0C] = 86315; check_code(s, 0, "early 86315 at 274 PRBs");
  s = base; s[8'h34] = 520; s[8'h0C] = 20000;
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 20000;
  even_offsets(s, 20519); check_code(s, 10, "drain spacing 20519 at rate 520");
  even_offsets(s, 20520); check_code(s, 0, "drain spacing 20520 at rate 520");
  s = base; s[8'h00] = 32'h0001_0112; s[8'h0C] = 10000;
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 10000;
  even_offsets(s, 10345); check_code(s, 11, "play-out spacing 10345 at 274 PRBs");
  s[8'h04] = 14 * 10346;
  for (int unsigned i = 0; i < 14; i++) s[8'h40 + 4 * i] = i * 10346;
  check_code(s, 0, "play-out spacing 10346 at 274 PRBs");

  // The active set keeps the last passed set through refusals
  expect_read(ACTIVE + 12'h40 + 12'd4, 10346, "active after the last pass");
  end_test("regs_check_codes");
endtask

// Limits that follow the build's carrier: the PRBS range, the clear time of rule 8 and
// the play-out of a whole carrier in rule 11
task automatic test_check_build();
  set_t        s;
  set_t        base;
  int unsigned early_limit;
  int unsigned spacing_limit;
  start_test();
  base = good_set();
  // Rule 8 at 16 x MAX_PRB_P with the reset offsets, Tmin(3) = 107031
  // Rule 11 at 1 x MAX_PRB_P: K x 12825 / 4096 + 50
  unique case (MAX_PRB_P)
    275: begin
      early_limit   = 86278;  // 6628 cycles, 20752.95 ns
      spacing_limit = 10382;  // 10382.64 ns
    end
    64: begin
      early_limit   = 102171;  // 1552 cycles, 4859.47 ns
      spacing_limit = 2454;  // 2454.69 ns
    end
    default: fail_check($sformatf("bench: no limits for MAX_PRB_P %0d", MAX_PRB_P));
  endcase

  s = base; check_code(s, 0, "whole carrier");
  s = base; s[8'h00] = 32'h0010_0000 | (MAX_PRB_P + 1); check_code(s, 2, "one PRB above the build");
  s = base; s[8'h00] = 32'h0010_0113; check_code(s, MAX_PRB_P < 275 ? 2 : 0, "275 PRBs");
  s = base; s[8'h00] = 32'h0010_0000 | (MAX_PRB_P - 1); check_code(s, 0, "one PRB below the build");
  s = base; s[8'h00] = 32'h0010_01FF; check_code(s, 2, "511 PRBs");

  for (int unsigned i = 0; i < 16; i++) base[8'h80 + 4 * i] = 10000;
  s = base; s[8'h0C] = early_limit + 1; check_code(s, 8, "early one ns past the clear limit");
  s = base; s[8'h0C] = early_limit; check_code(s, 0, "early at the clear limit");

  // Short symbols: lead times and deadlines that rule 9 allows at 2,500 ns spacing
  s = base; s[8'h00] = 32'h0001_0000 | MAX_PRB_P; s[8'h0C] = 2400; s[8'h08] = 2000;
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 5000;
  even_offsets(s, spacing_limit);
  check_code(s, 11, "spacing one ns short of a whole-carrier play-out");
  even_offsets(s, spacing_limit + 1);
  check_code(s, 0, "spacing of a whole-carrier play-out");
  end_test("regs_check_build");
endtask

// Time from the COMMIT write to the set being active, pending or refused. The check
// takes a fixed time for a set that passes, which is also its longest.
localparam int unsigned CHECK_CYCLES = 204;

task automatic test_check_latency();
  set_t        s;
  set_t        active;
  int unsigned commit_cycle;
  int unsigned seen;
  logic [31:0] status;
  start_test();

  // Stopped: the set is active from exactly CHECK_CYCLES after the access cycle
  s = good_set();
  s[8'h18] = 1500;
  write_set(s);
  write_reg(CTRL, 32'h2);
  commit_cycle = last_access;
  while (cfg_active.mtu != 1500 && cycle < commit_cycle + 2 * CHECK_CYCLES) wait_cycles(1);
  seen = cycle - commit_cycle;
  if (seen != CHECK_CYCLES) fail_check($sformatf("active %0d cycles after COMMIT", seen));
  expect_read(STATUS, 0, "not busy after the commit");

  // Running: the set waits from the same cycle
  tb_running = 1'b1;
  s[8'h18] = 2000;
  write_set(s);
  write_reg(CTRL, 32'h2);
  commit_cycle = last_access;
  while (!cfg_pending_valid && cycle < commit_cycle + 2 * CHECK_CYCLES) wait_cycles(1);
  seen = cycle - commit_cycle;
  if (seen != CHECK_CYCLES) fail_check($sformatf("pending %0d cycles after COMMIT", seen));
  @(posedge clk);
  #1;
  cfg_apply = 1'b1;
  @(posedge clk);
  #1;
  cfg_apply = 1'b0;

  // Code 14 is the last rule, so its refusal comes in the same cycle
  active = s;
  s = good_set();
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 40000;
  s[8'h0C] = 85000;
  if (model_changeover_code(s, active) != 14) fail_check("bench: set meant for code 14");
  write_reg(IRQ_STATUS, 32'h7);
  write_reg(IRQ_ENABLE, 32'h2);
  write_set(s);
  write_reg(CTRL, 32'h2);
  commit_cycle = last_access;
  while (!irq && cycle < commit_cycle + 2 * CHECK_CYCLES) wait_cycles(1);
  seen = cycle - commit_cycle;
  if (seen != CHECK_CYCLES) fail_check($sformatf("code 14 %0d cycles after COMMIT", seen));
  expect_read(CHECK_CODE, 14, "code 14");
  read_reg(STATUS, status);
  if (status[1]) fail_check("busy after a refusal");
  end_test("regs_check_latency");
endtask

// Random sets near the limits, code against the model
task automatic test_check_random();
  set_t        s;
  int unsigned mpp;
  int unsigned codes_seen[14];
  int unsigned reached;
  reached = 0;
  foreach (codes_seen[c]) codes_seen[c] = 0;
  start_test();
  for (int n = 0; n < 150; n++) begin
    int unsigned spacing;
    s = good_set();
    spacing = 9000 + $urandom_range(0, 30000);
    even_offsets(s, spacing);
    if ($urandom_range(0, 3) == 0) s[8'h48] = s[8'h44] + $urandom_range(0, 3) - 1;
    s[8'h00] = {11'b0, 5'($urandom_range(0, 17)), 7'b0, 9'($urandom_range(0, MAX_PRB_P + 5))};
    s[8'h18] = $urandom_range(60, 9010);
    s[8'h14] = $urandom_range(35, 1005);
    s[8'h10] = $urandom_range(400, 3000);
    s[8'h0C] = $urandom_range(1000, 3 * spacing);
    s[8'h08] = $urandom_range(0, 20000);
    s[8'h34] = $urandom_range(0, 700);
    s[8'h30] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 2 * spacing) : 0;
    s[8'h38] = $urandom_range(0, 255);
    for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = $urandom_range(0, 2 * spacing);
    check_code(s, 99, $sformatf("random set %0d", n));
    codes_seen[model_code(s, mpp)]++;
  end
  // The random sets must reach most rules, or the run proves little
  foreach (codes_seen[c]) if (codes_seen[c] != 0) reached++;
  if (reached < 9) fail_check($sformatf("random sets reach only %0d codes", reached));
  end_test("regs_check_random");
endtask

// Commit while the schedule runs, and apply the set at once when it passes
task automatic commit_running(input set_t s, input set_t active, input int unsigned intended,
                              input string what);
  int unsigned expected;
  int unsigned waited;
  logic [31:0] code;
  logic [31:0] irq_status;
  expected = model_changeover_code(s, active);
  if (intended != 99 && expected != intended) begin
    fail_check($sformatf("bench: %s gives code %0d in the model, meant %0d", what, expected,
                         intended));
  end
  write_reg(IRQ_STATUS, 32'h7);
  write_reg(CHECK_CODE, 0);
  write_set(s);
  write_reg(CTRL, 32'h3);
  waited = 0;
  do begin
    read_reg(IRQ_STATUS, irq_status);
    waited += 3;
  end while (!cfg_pending_valid && irq_status[1] == 1'b0 && waited < 20000);
  read_reg(CHECK_CODE, code);
  if (expected == 0) begin
    if (!cfg_pending_valid) fail_check($sformatf("%s: refused with %0d", what, code));
    @(posedge clk);
    #1;
    cfg_apply = 1'b1;
    @(posedge clk);
    #1;
    cfg_apply = 1'b0;
    foreach (s[offset]) expect_read(ACTIVE + 12'(offset), s[offset], {what, ": active"});
  end else begin
    if (cfg_pending_valid || irq_status != 32'h2 || code != expected) begin
      fail_check($sformatf("%s: code %0d irq 0x%0h, expected code %0d", what, code,
                           irq_status, expected));
    end
    foreach (active[offset]) begin
      expect_read(ACTIVE + 12'(offset), active[offset], {what, ": active kept"});
    end
  end
endtask

// Rule 14 at its limits, only while the schedule runs, then random sets
task automatic test_check_changeover();
  set_t active;
  set_t s;
  int unsigned codes_seen[15];
  start_test();
  active = reset_set();
  tb_running = 1'b1;

  // Longer lead time against the active deadlines: 50000 + 15000 + 10 + early
  s = active;
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 40000;
  s[8'h0C] = 77698; commit_running(s, active, 14, "early 77698 after deadline 50000");
  s[8'h0C] = 85000; commit_running(s, active, 14, "early 85000 after deadline 50000");
  s[8'h0C] = 77697; commit_running(s, active, 0, "early 77697 after deadline 50000");
  active = s;

  // Longer deadlines against the active lead time of 92697
  s = reset_set(); s[8'hA0] = 50001;
  commit_running(s, active, 14, "one deadline 50001 after early 77697");
  s[8'hA0] = 50000; commit_running(s, active, 0, "deadline 50000 after early 77697");
  active = s;

  // The rule does not apply while the schedule is stopped
  s = reset_set();
  for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = 40000;
  s[8'h0C] = 85000;
  tb_running = 1'b0;
  check_code(s, 0, "early 85000 while stopped");
  tb_running = 1'b1;

  // Spans across the boundary. Active offsets 10000 ns later than the new ones keep
  // both sets' own Tmin(4) at 142708 and bring active symbol 10 to 132709 ns before
  // new symbol 0.
  s = reset_set();
  for (int unsigned i = 0; i < 14; i++) s[8'h40 + 4 * i] += 10000;
  tb_running = 1'b0;
  check_code(s, 0, "offsets 10000 ns later while stopped");
  tb_running = 1'b1;
  active = s;
  s = reset_set(); s[8'h0C] = 67699;
  commit_running(s, active, 14, "early 67699 across the boundary");
  s[8'h0C] = 67698; commit_running(s, active, 0, "early 67698 across the boundary");
  active = s;

  // An own rule comes first
  s = reset_set(); s[8'h9C] = 67698;
  commit_running(s, active, 9, "rule 9 ahead of rule 14");

  // Random lead times, deadlines and early offsets, each passed set becoming the active one
  foreach (codes_seen[c]) codes_seen[c] = 0;
  for (int n = 0; n < 60; n++) begin
    int unsigned code;
    s = reset_set();
    s[8'h0C] = $urandom_range(20000, 70000);
    s[8'h08] = $urandom_range(0, 20000);
    for (int unsigned i = 0; i < 16; i++) s[8'h80 + 4 * i] = $urandom_range(20000, 60000);
    if ($urandom_range(0, 1) == 0) begin
      s[8'h44] = $urandom_range(1, 36197);
      s[8'h48] = $urandom_range(36198, 71874);
      s[8'h4C] = $urandom_range(71875, 107551);
    end
    code = model_changeover_code(s, active);
    codes_seen[code]++;
    commit_running(s, active, 99, $sformatf("random changeover %0d", n));
    if (code == 0) active = s;
  end
  if (codes_seen[0] == 0 || codes_seen[14] == 0 || codes_seen[9] == 0) begin
    fail_check($sformatf("random changeovers: %0d passed, %0d code 9, %0d code 14", codes_seen[0],
                         codes_seen[9], codes_seen[14]));
  end
  end_test("regs_check_changeover");
endtask

// Counters: pulses, counts, clear with an event in the clearing cycle
task automatic test_counters();
  int unsigned expected[COUNTERS];
  start_test();
  foreach (expected[c]) expected[c] = 0;
  for (int n = 0; n < 40; n++) begin
    mfh_dl_cnt_ev_t e;
    mfh_ul_cnt_ev_t u;
    e = mfh_dl_cnt_ev_t'({$urandom(), $urandom()});
    u = mfh_ul_cnt_ev_t'({$urandom(), $urandom()});
    // A frame is at most 9,032 bytes, the largest increment of one cycle
    u.ul_bytes = (n == 0) ? 14'd9032 : 14'($urandom_range(9032));
    @(posedge clk);
    #1;
    cnt_ev = e;
    ul_ev  = u;
    expected[15] += u.ul_incomplete;
    expected[16] += u.ul_late;
    expected[17] += u.ul_overrun;
    expected[18] += u.ul_packet;
    expected[19] += u.ul_bytes;
    expected[20] += u.ul_killed;
    expected[0]  += e.rx_frame;
    expected[1]  += e.rx_accept_u;
    expected[2]  += e.rx_accept_c;
    expected[3]  += e.rx_malformed;
    expected[4]  += e.rx_early;
    expected[5]  += e.rx_late;
    expected[6]  += e.rx_duplicate;
    expected[7]  += e.rx_out_of_seq;
    expected[8]  += e.rx_unmatched;
    expected[9]  += e.rx_conflict;
    expected[10] += e.dl_missing;
    expected[11] += e.dl_underrun;
    expected[12] += e.abandoned;
    expected[13] += e.dl_played;
    expected[14] += e.time_step;
  end
  @(posedge clk);
  #1;
  cnt_ev = '0;
  ul_ev  = '0;
  for (int c = 0; c < COUNTERS; c++) begin
    expect_read(COUNTER + 12'(4 * c), expected[c], $sformatf("counter %0d", c));
  end

  // Clear in the cycle of an event: the counter keeps that cycle's count
  apb(1'b1, COUNTER + 12'h28, 0, 4'hF);  // DL_MISSING, plain clear
  expect_read(COUNTER + 12'h28, 0, "DL_MISSING cleared");
  cnt_ev.dl_missing = 7'd9;
  @(posedge clk);
  #1;
  cnt_ev = '0;
  // Setup phase now, access phase next cycle with the event in it
  psel    = 1'b1;
  pwrite  = 1'b1;
  paddr   = COUNTER + 12'h28;
  pwdata  = 0;
  pstrb   = 4'hF;
  @(posedge clk);
  #1;
  penable           = 1'b1;
  cnt_ev.dl_missing = 7'd5;
  @(posedge clk);
  #1;
  psel    = 1'b0;
  penable = 1'b0;
  cnt_ev  = '0;
  expect_read(COUNTER + 12'h28, 5, "cleared with an event in the cycle");
  expect_read(COUNTER + 12'h30, expected[12], "ABANDONED unchanged by another clear");

  // Saturation, on narrow counters of the same module
  for (int n = 0; n < 3; n++) begin
    @(posedge clk);
    #1;
    small_inc = {7'd100, 7'd1};
  end
  @(posedge clk);
  #1;
  small_inc = '0;
  #1;
  if (small_count[1] != 8'hFF) fail_check($sformatf("saturation: %0d", small_count[1]));
  if (small_count[0] != 8'd3) fail_check("narrow counter 0");
  small_clear = 2'b10;
  small_inc   = {7'd7, 7'd0};
  @(posedge clk);
  #1;
  small_clear = '0;
  small_inc   = '0;
  if (small_count[1] != 8'd7) fail_check("narrow counter clear with event");

  // UL_BYTES increments of a largest frame, saturating
  for (int n = 0; n < 8; n++) begin
    @(posedge clk);
    #1;
    bytes_inc = 14'd9032;
    if (bytes_count[0] != 16'(9032 * n)) fail_check($sformatf("bytes after %0d frames", n));
  end
  @(posedge clk);
  #1;
  bytes_inc = '0;
  if (bytes_count[0] != 16'hFFFF) fail_check($sformatf("bytes saturation: %0d", bytes_count[0]));
  end_test("regs_counters");
endtask

// Interrupts: sticky, W1C, enable mask, a set wins over a clear
task automatic test_interrupts();
  start_test();
  cnt_ev.time_step = 1'b1;
  @(posedge clk);
  #1;
  cnt_ev.time_step = 1'b0;
  expect_read(IRQ_STATUS, 32'h4, "TIME_STEP");
  if (irq) fail_check("irq while masked");
  write_reg(IRQ_ENABLE, 32'h4);
  #1;
  if (!irq) fail_check("irq with TIME_STEP enabled");
  write_reg(IRQ_STATUS, 32'h3);
  expect_read(IRQ_STATUS, 32'h4, "W1C of other bits");
  // Clear and a new step in the same cycle
  psel    = 1'b1;
  pwrite  = 1'b1;
  paddr   = IRQ_STATUS;
  pwdata  = 32'h4;
  pstrb   = 4'hF;
  @(posedge clk);
  #1;
  penable          = 1'b1;
  cnt_ev.time_step = 1'b1;
  @(posedge clk);
  #1;
  psel             = 1'b0;
  penable          = 1'b0;
  cnt_ev.time_step = 1'b0;
  expect_read(IRQ_STATUS, 32'h4, "step kept over its clear");
  write_reg(IRQ_STATUS, 32'h4);
  expect_read(IRQ_STATUS, 32'h0, "cleared");
  #1;
  if (irq) fail_check("irq after clear");
  end_test("regs_interrupts");
endtask

// UL interrupts: each bit is set in the cycle its counter counts
task automatic test_ul_interrupts();
  logic [31:0] status;
  int unsigned counter[3] = '{16, 17, 15};
  start_test();
  write_reg(IRQ_ENABLE, 32'h38);
  for (int b = 0; b < 3; b++) begin
    // Setup in the event cycle, access in the next: the count and the bit
    // have both changed, and neither had before the event
    @(posedge clk);
    #1;
    if (irq) fail_check($sformatf("irq before UL event %0d", b));
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = COUNTER + 12'(4 * counter[b]);
    pstrb  = 4'h0;
    unique case (b)
      0: ul_ev.ul_late = 7'd3;
      1: ul_ev.ul_overrun = 7'd2;
      default: ul_ev.ul_incomplete = 1'b1;
    endcase
    @(negedge clk);
    if (irq) fail_check($sformatf("irq in the cycle of UL event %0d", b));
    @(posedge clk);
    #1;
    ul_ev   = '0;
    penable = 1'b1;
    @(negedge clk);
    if (!irq) fail_check($sformatf("no irq after UL event %0d", b));
    if (prdata != ((b == 0) ? 3 : ((b == 1) ? 2 : 1))) begin
      fail_check($sformatf("counter %0d reads %0d with its irq", counter[b], prdata));
    end
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    read_reg(IRQ_STATUS, status);
    if (status != 32'(8 << b)) fail_check($sformatf("IRQ_STATUS 0x%0h for UL bit %0d", status, b));
    write_reg(IRQ_STATUS, 32'(8 << b));
    expect_read(IRQ_STATUS, 0, "UL bit cleared");
  end

  // No UL bit for packets, bytes or killed frames
  @(posedge clk);
  #1;
  ul_ev.ul_packet = 1'b1;
  ul_ev.ul_bytes  = 14'd1000;
  ul_ev.ul_killed = 1'b1;
  @(posedge clk);
  #1;
  ul_ev = '0;
  expect_read(IRQ_STATUS, 0, "no bit for packets, bytes or killed frames");
  expect_read(12'h34C, 1000, "UL_BYTES");
  expect_read(12'h350, 1, "UL_KILLED");
  if (irq) fail_check("irq without a UL error");
  end_test("regs_ul_interrupts");
endtask

// Reset while a commit is being checked, then a new commit
task automatic test_reset_mid_commit();
  set_t        s;
  int unsigned cycles;
  start_test();
  s = good_set();
  s[8'h18] = 1500;
  write_set(s);
  write_reg(IRQ_ENABLE, 32'h7);
  write_reg(CTRL, 32'h3);
  wait_cycles(20);
  rst_n = 1'b0;
  #1;
  if (pready || irq || enable || cfg_pending_valid) fail_check("outputs in reset");
  wait_cycles(4);
  rst_n = 1'b1;
  expect_read(STATUS, 0, "STATUS after reset");
  expect_read(SHADOW + 12'h18, 9000, "shadow back to reset");
  expect_read(ACTIVE + 12'h18, 9000, "active back to reset");
  write_set(s);
  write_reg(CTRL, 32'h2);
  wait_idle(cycles);
  expect_read(ACTIVE + 12'h18, 1500, "commit after reset");
  end_test("regs_reset_mid_commit");
endtask

// The layout build runs the tests whose sets fit its carrier
task automatic run_tests();
  test_reset_values();
  if (MAX_PRB_P == MAX_PRB) begin
    test_read_write();
    test_pslverr();
    test_commit_stopped();
    test_commit_pending();
    test_check_codes();
  end
  test_check_build();
  test_check_latency();
  test_check_random();
  if (MAX_PRB_P == MAX_PRB) begin
    test_check_changeover();
    test_counters();
    test_interrupts();
    test_ul_interrupts();
  end
  test_reset_mid_commit();
endtask
