// ACCESSES ON CHOSEN CYCLES
// A list of APB accesses, each on its own access cycle, at least two cycles
// apart. Accesses two cycles apart run back to back, the setup of the second
// in the cycle after the first access.
typedef struct {
  int access;
  bit write;
  int unsigned addr;
  logic [31:0] data;
  logic [31:0] rdata;
  logic err;
} timed_access_t;

timed_access_t timed[$];

task apb_timed();
  while (apb_busy) @(negedge vif.clk);
  apb_busy = 1;
  foreach (timed[i]) begin
    if (vif.cyc > timed[i].access - 1) begin
      bench_error($sformatf("access for cycle %0d issued in cycle %0d", timed[i].access, vif.cyc));
      continue;
    end
    wait_cycle(timed[i].access - 1);
    vif.psel_i = 1;
    vif.penable_i = 0;
    vif.pwrite_i = timed[i].write;
    vif.paddr_i = TS_APB_AW'(timed[i].addr);
    vif.pwdata_i = timed[i].data;
    vif.pstrb_i = timed[i].write ? 4'hF : 4'h0;
    vif.pprot_i = 3'b000;
    @(negedge vif.clk);
    vif.penable_i = 1;
    if (vif.cyc != timed[i].access)
      bench_error($sformatf("access in cycle %0d, planned for %0d", vif.cyc, timed[i].access));
    @(negedge vif.clk);
    timed[i].rdata = apb_rdata_seen;
    timed[i].err = apb_err_seen;
    vif.psel_i = 0;
    vif.penable_i = 0;
    vif.pwrite_i = 0;
    if (timed[i].write && timed[i].err === 1'b0)
      note_write(timed[i].addr, timed[i].data, timed[i].access);
  end
  apb_busy = 0;
endtask

function void timed_push(int access, bit write, int unsigned addr, logic [31:0] data = 0);
  int i;
  i = timed.size();
  while (i > 0 && timed[i-1].access > access) i--;
  timed.insert(i, '{access, write, addr, data, '0, 1'b0});
endfunction

// Accesses of a step run, with access cycles relative to the stepping Sync
timed_access_t step_probe[$];

task timed_step_run(int adjust_at, int sync_cycle);
  timed.delete();
  if (adjust_at >= 0) timed_push(sync_cycle + adjust_at - 1, 1, A_CMD, CMD_ADJUST);
  foreach (step_probe[i])
    timed_push(sync_cycle + step_probe[i].access, step_probe[i].write, step_probe[i].addr,
               step_probe[i].data);
  apb_timed();
  if (adjust_at >= 0 && sw_step_cycle != sync_cycle + adjust_at)
    bench_error($sformatf("ADJUST taken in cycle %0d, planned for %0d", sw_step_cycle,
                          sync_cycle + adjust_at));
  foreach (step_probe[i])
    foreach (timed[j])
      if (timed[j].access == sync_cycle + step_probe[i].access) step_probe[i].rdata = timed[j].rdata;
endtask

function void probe_push(int rel, bit write, int unsigned addr, logic [31:0] data = 0);
  step_probe.push_back('{rel, write, addr, data, '0, 1'b0});
endfunction

function logic [31:0] probe_read(int rel);
  foreach (step_probe[i]) if (step_probe[i].access == rel) return step_probe[i].rdata;
  return 'x;
endfunction

// COUNTERS AND IRQ_STATUS IN BUSY TRAFFIC
// Reads and clears at random cycles while traffic runs. A read must lie
// between the events the core must have counted since the last clear and
// those it may have counted, from the count windows the model logs.
int cnt_cleared_at[TS_COUNTERS];
int irq_cleared_at[4];
bit monitor_on;
int monitor_reads;
int monitor_clears;
int monitor_irq_reads;
int monitor_nonzero;

function void monitor_reset();
  foreach (cnt_cleared_at[c]) cnt_cleared_at[c] = 0;
  foreach (irq_cleared_at[b]) irq_cleared_at[b] = 0;
endfunction

task monitor_read_counter(int c);
  logic [31:0] v;
  logic err;
  int r;
  int definite;
  int possible;
  apb_access(0, A_COUNTER + 4 * c, 0, v, err, r);
  model.count_range(c, cnt_cleared_at[c], r, definite, possible);
  monitor_reads++;
  if (v != 0) monitor_nonzero++;
  if (err !== 1'b0 || v < 32'(definite) || v > 32'(possible))
    bench_error($sformatf(
                "%s reads %0d in access cycle %0d, expected %0d to %0d since the clear in cycle %0d",
                mfh_ts_cnt_e'(c),
                v,
                r,
                definite,
                possible,
                cnt_cleared_at[c]
                ));
endtask

task monitor_clear_counter(int c);
  logic [31:0] v;
  logic err;
  int w;
  apb_access(1, A_COUNTER + 4 * c, $urandom(), v, err, w);
  if (err !== 1'b0) bench_error($sformatf("clear of %s answered with PSLVERR", mfh_ts_cnt_e'(c)));
  cnt_cleared_at[c] = w;
  monitor_clears++;
endtask

task monitor_irq(bit clear);
  logic [31:0] v;
  logic [3:0] mask;
  logic err;
  int r;
  if (clear) begin
    mask = 4'($urandom_range(1, 15));
    apb_access(1, A_IRQ_STATUS, {28'h0, mask}, v, err, r);
    foreach (irq_cleared_at[b]) if (mask[b]) irq_cleared_at[b] = r;
    return;
  end
  apb_access(0, A_IRQ_STATUS, 0, v, err, r);
  monitor_irq_reads++;
  for (int b = 0; b < 4; b++) begin
    int definite;
    int possible;
    model.irq_range(b, irq_cleared_at[b], r, definite, possible);
    if ((definite > 0 && v[b] !== 1'b1) || (possible == 0 && v[b] !== 1'b0))
      bench_error($sformatf(
                  "IRQ_STATUS bit %0d reads %0b in access cycle %0d, %0d to %0d events since cycle %0d",
                  b,
                  v[b],
                  r,
                  definite,
                  possible,
                  irq_cleared_at[b]
                  ));
  end
endtask

task counter_monitor(int period);
  while (monitor_on) begin
    int pick;
    wait_cycles($urandom_range(period / 2, period));
    if (!monitor_on || vif.rst_ni !== 1'b1) continue;
    // half the reads go to the counter of the latest event
    pick = $urandom_range(99);
    if (pick < 8) monitor_clear_counter($urandom_range(TS_COUNTERS - 1));
    else if (pick < 18) monitor_irq(1);
    else if (pick < 30) monitor_irq(0);
    else if (pick < 65) monitor_read_counter(model.last_counted);
    else monitor_read_counter($urandom_range(TS_COUNTERS - 1));
  end
endtask

// Every counter once more in a quiet stretch. The model takes the value read
// where it lies in its window, so the final check of the bench agrees.
task monitor_final();
  monitor_on = 0;
  wait_quiet(4 * TS_COUNTERS + 40);
  for (int c = 0; c < TS_COUNTERS; c++) begin
    logic [31:0] v;
    logic err;
    int r;
    int definite;
    int possible;
    apb_access(0, A_COUNTER + 4 * c, 0, v, err, r);
    model.count_range(c, cnt_cleared_at[c], r, definite, possible);
    if (v < 32'(definite) || v > 32'(possible)) begin
      bench_error($sformatf(
                  "%s reads %0d at the end, expected %0d to %0d", mfh_ts_cnt_e'(c), v, definite,
                  possible));
      model.counters[c] = longint'(definite);
    end else model.counters[c] = longint'(v);
  end
  $display("INFO %s monitor: %0d counter reads (%0d not 0), %0d clears, %0d IRQ_STATUS reads",
           test_name, monitor_reads, monitor_nonzero, monitor_clears, monitor_irq_reads);
  if (monitor_reads < 200 || monitor_nonzero < 20 || monitor_clears < 20 || monitor_irq_reads < 30)
    bench_error("the monitor read too little");
endtask

// ERROR FRAMES IN TRAFFIC
// Frames the tap must drop or count as unmatched, tagged or not at random,
// none of which may form a sample.
int error_frames[11];

function ts_frame error_frame(int kind, output bit ts_valid);
  ptp_msg m;
  ts_frame f;
  ts_valid = 1;
  case (kind)
    0: begin
      m = my_sync(16'($urandom()));
      m.version = 4'd1;
    end
    1: m = my_sync(16'($urandom()));
    2: begin
      m = my_follow_up(16'($urandom()));
      m.domain = master.domain + 8'd1;
    end
    3: begin
      m = my_delay_resp(16'(model.dreq_seq));
      m.requesting_port = OTHER_PORT;
    end
    4: begin
      m = my_sync(16'($urandom()));
      ts_valid = 0;
    end
    5: m = my_delay_resp(16'(model.dreq_seq) + 16'd1000);
    6: m = my_delay_resp(16'(model.dreq_seq));
    7: m = my_follow_up(master.seq + 16'd5000);
    8: begin
      m = my_sync(16'($urandom()));
      m.source_port = OTHER_PORT;
    end
    9: begin
      m = my_sync(16'($urandom()));
      m.msg_type = 4'hB;
    end
    default: begin
      m = my_sync(16'($urandom()));
      m.ts_ns = 32'd1_000_000_000 + $urandom_range(1000);
    end
  endcase
  m.vlan = $urandom_range(1);
  m.vlan_tci = 16'($urandom());
  if (kind == 6) m.length = (m.vlan ? 18 : 14) + 53;
  f = m.build();
  f.bad = (kind == 1);
  return f;
endfunction

// Error frames, tagged and untagged Syncs, Delay_Req header registers and
// TIME_LEAD changed after Delay_Reqs and stretches with the MAC's tready low,
// until the monitor stops
task traffic_mixer(logic [31:0] ctrl_base);
  int next_error;
  int dreqs_seen;
  int syncs_seen;
  int hold_until;
  next_error = vif.cyc + $urandom_range(300, 2500);
  dreqs_seen = dreq_senstamps_before;
  syncs_seen = master.syncs_sent;
  hold_until = -1;
  while (monitor_on) begin
    @(negedge vif.clk);
    if (syncs_seen != master.syncs_sent) begin
      syncs_seen = master.syncs_sent;
      master.vlan = $urandom_range(1);
    end
    if (vif.cyc >= next_error) begin
      int kind;
      bit ts_valid;
      ts_frame f;
      // a Follow_Up with another sequenceId ends a two-step wait, so it is rare
      kind = $urandom_range(10);
      if (kind == 7 && $urandom_range(4) != 0) kind = 5;
      f = error_frame(kind, ts_valid);
      inject_rx(f, vif.cyc + 1, rx_ts_now(ts_valid));
      error_frames[kind]++;
      next_error = vif.cyc + $urandom_range(300, 2500);
    end
    // Delay_Req header fields change between Delay_Reqs
    if (dreqs_seen != dreq_senstamps_before) begin
      dreqs_seen = dreq_senstamps_before;
      case ($urandom_range(6))
        0: wr(A_CTRL, ctrl_base | ($urandom_range(1) ? CTRL_VLAN_EN : 0));
        1: wr(A_VLAN_TCI, $urandom());
        2: wr(A_DST_MAC_LO, $urandom());
        3: wr(A_SRC_MAC_HI, $urandom());
        4: wr(A_TIME_LEAD_NS, $urandom_range(255));
        5: wr(A_TIME_LEAD_FRAC, $urandom());
        default: ;
      endcase
    end
    if (hold_until < 0 && $urandom_range(1999) == 0) hold_until = vif.cyc + $urandom_range(10, 120);
    tready_hold = (hold_until >= vif.cyc);
    if (hold_until >= 0 && hold_until < vif.cyc) hold_until = -1;
  end
  tready_hold = 0;
endtask

// Closed loop on this run's seed with every checker on: random frequency,
// link, offset and Sync kind, a second boundary inside the run with pps_o
// checked, tagged and untagged frames mixed with error
// frames, the MAC at 50% ready with stalls, egress load, and the counter
// and IRQ_STATUS monitor
task t_random_mix();
  loop_opts_t o;
  string kinds;
  o = loop_defaults();
  o.ppb = longint'($urandom_range(100_000)) - 50_000;
  o.two_step = $urandom_range(1);
  o.vlan = $urandom_range(1);
  o.offset_ns = longint'($urandom_range(500, 4000)) * ($urandom_range(1) ? 1 : -1);
  o.link_ms_ns = $urandom_range(500, 4000);
  o.link_sm_ns = o.link_ms_ns;
  o.residence_ns = $urandom_range(1) ? 0 : 50;
  // a second boundary of the master inside the run
  o.master_start_ns = 1_000_000_000 - longint'($urandom_range(100_000, 1_800_000));
  tready_pct = 50;
  eg_load_pct = 20;
  eg_gap_pct = 10;
  rx_gap_pct = $urandom_range(5, 25);
  loop_start(o);
  $display("INFO %s RX beats withheld inside frames: %0d%%", test_name, rx_gap_pct);
  sync_index_from = 128;
  start_monitors();
  pps_on = 1;
  wr(A_PPS_WIDTH, $urandom_range(1, 50));
  monitor_reset();
  monitor_on = 1;
  fork
    counter_monitor(60);
    traffic_mixer(CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN);
  join_none
  run_syncs(test_name.substr(14, 17) == "long" ? 400 : 150);
  monitor_final();
  if (model.state != SERVO_LOCKED) bench_error($sformatf("state %s at the end", model.state.name()));
  if (te_checked == 0) bench_error("time error never measured");
  if (pps_pulses == 0) bench_error("no second boundary in the run");
  kinds = "";
  foreach (error_frames[k]) kinds = {kinds, $sformatf(" %0d", error_frames[k])};
  $display("INFO %s error frames by kind:%s", test_name, kinds);
endtask

// STEP COUNTERS AND STATUS ON THE CYCLES OF A SERVO STEP
// Each run starts from reset with the frames of step_run on the same cycles,
// so the servo's step is taken in the same cycle t relative to the Sync.
// SERVO_STEP and STEP_DROPPED count in t + 1, so a read in t + 1 shows 0 and
// one in t + 2 shows 1, and a clear in t or t + 1 keeps the count.
// IRQ_STATUS.STEP is set in the step cycle t + 1, so a clear then keeps it.
// SNAPSHOT taken in t holds the time before the step, in t + 1 the stepped
// time with the new epoch.
task step_probe_run(int adjust_at, bit drop, string what, output int rel_seen);
  int sync_cycle;
  step_run(adjust_at, drop, rel_seen, sync_cycle);
  step_probe.delete();
  $display("INFO %s %s: servo step %0d cycles after the Sync", test_name, what, rel_seen);
endtask

task expect_probe(int rel, logic [31:0] want, string what);
  logic [31:0] v;
  v = probe_read(rel);
  if (v !== want) bench_error($sformatf("%s reads 0x%08x, expected 0x%08x", what, v, want));
endtask

task t_step_count_cycle();
  int rel;
  int got;
  int t;
  logic [31:0] v;
  mfh_ts_time_t want;
  start_monitors();
  fork
    img_recorder();
  join_none

  // the cycle of the servo's step, alone
  step_run(-1, 0, rel, got);
  if (rel < 0) begin
    bench_error("the stepping Sync gave no servo step");
    return;
  end
  $display("INFO %s servo step taken in cycle t = Sync + %0d", test_name, rel);

  // SERVO_STEP read in t + 1 and t + 3, then in t + 2
  probe_push(rel + 1, 0, A_COUNTER + 4 * CNT_SERVO_STEP);
  probe_push(rel + 3, 0, A_COUNTER + 4 * CNT_SERVO_STEP);
  probe_push(rel + 5, 0, A_STATUS);
  step_run(-1, 0, got, t);
  if (got != rel) bench_error($sformatf("servo step after %0d cycles, first run %0d", got, rel));
  expect_probe(rel + 1, 0, "SERVO_STEP in t + 1");
  expect_probe(rel + 3, 1, "SERVO_STEP in t + 3");
  v = probe_read(rel + 5);
  if (v[1:0] != SERVO_ACQUIRE || v[3:2] != model.epoch || v[4] !== 1'b1 || v[5] !== 1'b0)
    bench_error($sformatf(
                "STATUS 0x%02x in t + 5, expected ACQUIRE, epoch %0d, PD_VALID and no MS_VALID",
                v,
                model.epoch
                ));
  step_probe.delete();
  probe_push(rel + 2, 0, A_COUNTER + 4 * CNT_SERVO_STEP);
  step_run(-1, 0, got, t);
  expect_probe(rel + 2, 1, "SERVO_STEP in t + 2");
  step_probe.delete();

  // SERVO_STEP cleared in t, t + 1 and t + 2
  for (int d = 0; d <= 2; d++) begin
    probe_push(rel + d, 1, A_COUNTER + 4 * CNT_SERVO_STEP, 32'hFFFF_FFFF);
    step_run(-1, 0, got, t);
    step_probe.delete();
    if (d == 2) model.counters[CNT_SERVO_STEP] = 0;
    expect_cnt(CNT_SERVO_STEP, d < 2 ? 1 : 0, $sformatf("cleared in t + %0d", d));
  end

  // IRQ_STATUS.STEP cleared in the step cycle t + 1 and in t + 2
  for (int d = 1; d <= 2; d++) begin
    probe_push(2, 1, A_IRQ_STATUS, 32'hF);
    probe_push(rel + d, 1, A_IRQ_STATUS, IRQ_STEP);
    probe_push(rel + d + 2, 0, A_IRQ_STATUS);
    step_run(-1, 0, got, t);
    v = probe_read(rel + d + 2);
    if (v[2] !== (d == 1))
      bench_error($sformatf("IRQ_STATUS.STEP %0b after a clear in t + %0d", v[2], d));
    step_probe.delete();
  end

  // SNAPSHOT taken in t and in t + 1
  for (int d = 0; d <= 1; d++) begin
    probe_push(rel + d - 1, 1, A_CMD, CMD_SNAPSHOT);
    step_run(-1, 0, got, t);
    step_probe.delete();
    check_snapshot(img_at[(t+rel+d)%IMG_RING], epoch_at[(t+rel+d)%IMG_RING], $sformatf(
                   "SNAPSHOT taken in t + %0d", d));
    if (d == 1 && epoch_at[(t+rel+d)%IMG_RING] == epoch_at[(t+rel)%IMG_RING])
      bench_error("the image shows no step between t and t + 1");
  end

  // STEP_DROPPED with an ADJUST taken in t: read in t + 1, t + 3, t + 2
  probe_push(rel + 1, 0, A_COUNTER + 4 * CNT_STEP_DROPPED);
  probe_push(rel + 3, 0, A_COUNTER + 4 * CNT_STEP_DROPPED);
  step_run(rel, 1, got, t);
  if (got >= 0) bench_error("servo step taken despite the ADJUST");
  expect_probe(rel + 1, 0, "STEP_DROPPED in t + 1");
  expect_probe(rel + 3, 1, "STEP_DROPPED in t + 3");
  step_probe.delete();
  probe_push(rel + 2, 0, A_COUNTER + 4 * CNT_STEP_DROPPED);
  step_run(rel, 1, got, t);
  expect_probe(rel + 2, 1, "STEP_DROPPED in t + 2");
  step_probe.delete();

  // STEP_DROPPED cleared in t + 1 and t + 2
  for (int d = 1; d <= 2; d++) begin
    probe_push(rel + d, 1, A_COUNTER + 4 * CNT_STEP_DROPPED, 32'h0);
    step_run(rel, 1, got, t);
    step_probe.delete();
    if (d == 2) model.counters[CNT_STEP_DROPPED] = 0;
    expect_cnt(CNT_STEP_DROPPED, d < 2 ? 1 : 0, $sformatf("cleared in t + %0d", d));
    expect_cnt(CNT_SERVO_STEP, 0);
  end
  wait_exchange_done();
endtask

// RESET IN EACH PHASE OF AN EXCHANGE
// Reset of the core alone while the PTP side is mid-exchange, with the tap
// idle. Every sample, timer and exchange is cleared: what arrives after the
// reset is unmatched or stale, STATUS reads 0, the Delay_Req sequence starts
// at 0 and the exchange works again after programming.
task reset_mid(string phase);
  @(negedge vif.clk);
  $display("INFO %s reset in cycle %0d: %s", test_name, vif.cyc, phase);
  vif.rst_ni = 0;
  img_valid = 0;
  repeat (4) @(negedge vif.clk);
  check_reset_outputs({"in reset, ", phase});
  vif.rst_ni = 1;
  cfg_reset();
  model.reset();
  model.cfg = cfg;
  step_regs = '{default: '0};
  eg_expect.delete();
  m_in_frame = 0;
  m_prev_stall = 0;
  tready_hold = 0;
  wait_cycles(4);
  // reports whose latch fell in the reset are lost with it
  for (int i = 0; i < tx_pending.size(); i++)
    if (tx_pending[i].ref_cycle >= 0 && tx_pending[i].ref_cycle < vif.cyc &&
        tx_pending[i].report_cycle < vif.cyc) begin
      tx_pending.delete(i);
      i--;
    end
endtask

task expect_all_counters(string when);
  for (int c = 0; c < TS_COUNTERS; c++)
    expect_reg(A_COUNTER + 4 * c, 32'(model.counters[c]), $sformatf(
               "%s %s", mfh_ts_cnt_e'(c), when));
endtask

task reprogram(logic [31:0] ctrl);
  program_core(4096);
  set_phc_near_master(ns_ticks(700));
  wr(A_CTRL, ctrl);
endtask

task t_reset_phases();
  tx_item it;
  int c0;
  logic [31:0] ctrl;
  ctrl = CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN;
  err_start(1, ctrl);
  start_monitors();

  // a Follow_Up awaited
  send_rx(my_sync(16'd1, 1).build());
  expect_status_bit(6, 1, "AWAIT_FOLLOW_UP");
  reset_mid("Follow_Up awaited");
  expect_reg(A_STATUS, 0, "STATUS after reset with a Follow_Up awaited");
  program_core(4096);
  send_rx(my_follow_up(16'd1).build());
  expect_all_counters("after the Follow_Up of a Sync before reset");
  if (model.counters[CNT_FOLLOW_UP_UNMATCHED] != 1) bench_error("the model took the Follow_Up");

  // a Delay_Req held on the MAC port
  reprogram(ctrl);
  send_rx(my_sync(16'd2).build());
  c0 = vif.cyc;
  tready_hold = 1;
  while (!(vif.m_axis_tvalid_o === 1'b1 && vif.m_axis_tuser_o.ts_req === 1'b1) &&
         vif.cyc < c0 + 8000)
    @(negedge vif.clk);
  if (vif.m_axis_tvalid_o !== 1'b1) bench_error("no Delay_Req offered to the stalled MAC");
  wait_cycles(30);
  reset_mid("Delay_Req held by the MAC");
  c0 = dreq_senstamps_before;
  wait_cycles(4200);
  if (dreq_senstamps_before != c0) bench_error("a Delay_Req left after reset with no Sync");
  expect_reg(A_STATUS, 0, "STATUS after reset with a Delay_Req held");
  expect_all_counters("after reset with a Delay_Req held");

  // a Delay_Req outstanding with no t3: its report and Delay_Resp come after
  reprogram(ctrl);
  send_rx(my_sync(16'd3).build());
  report_delay_next = 400;
  wait_dreq(it);
  if (it != null && it.seq != 0) bench_error($sformatf("first Delay_Req after reset has sequenceId %0d", it.seq));
  wait_cycles(TX_TO_REF + TX_REPORT + 20);
  expect_status_bit(7, 1, "DREQ_OUTSTANDING");
  reset_mid("Delay_Req outstanding without t3");
  program_core(4096);
  wait_exchange_done();
  expect_reg(A_STATUS, 0, "STATUS after reset with a Delay_Req outstanding");
  expect_all_counters("after the report and Delay_Resp of a Delay_Req before reset");
  if (model.counters[CNT_TX_REPORT_STALE] != 1 || model.counters[CNT_DELAY_RESP_UNMATCHED] != 1)
    bench_error("the model did not see the stale report and the unmatched Delay_Resp");

  // a Delay_Req outstanding with its t3: its Delay_Resp comes after
  reprogram(ctrl);
  send_rx(my_sync(16'd4).build());
  wait_dreq(it);
  while (!model.dreq_has_t3) @(negedge vif.clk);
  wait_cycles(20);
  reset_mid("Delay_Req outstanding with its t3");
  program_core(4096);
  wait_exchange_done();
  expect_all_counters("after the Delay_Resp of a Delay_Req before reset");
  if (model.counters[CNT_DELAY_RESP_UNMATCHED] != 1)
    bench_error("the model did not see the unmatched Delay_Resp");

  // a stepping sample in the pipeline: reset 1 to 40 cycles after its last beat
  for (int d = 1; d <= 41; d += 8) begin
    reprogram(ctrl);
    send_rx(my_sync(16'd5).build());
    wait_dreq(it);
    wait_exchange_done();
    if (!model.pd_valid) bench_error("no path delay before the stepping Sync");
    master.start = master.start + ns_ticks(3000);
    c0 = vif.cyc + 10;
    begin
      rx_item ri;
      ri = new();
      ri.f = my_sync(16'd6).build();
      ri.rx_ts = rx_ts_now(1);
      ri.deliver = c0;
      rx_ready.push_back(ri);
    end
    wait_cycle(c0 + d - 1);
    reset_mid($sformatf("stepping Sync %0d cycles before", d));
    master.start = master.start - ns_ticks(3000);
    wait_cycles(400);
    if (steps_seen != 0) bench_error($sformatf("a step after reset, %0d cycles after the Sync", d));
    expect_reg(A_STATUS, 0, $sformatf("STATUS after reset %0d cycles after a stepping Sync", d));
    expect_reg(A_IRQ_STATUS, IRQ_STEP, "IRQ_STATUS after reset");
    expect_all_counters($sformatf("after reset %0d cycles after a stepping Sync", d));
  end

  // the exchange works again
  reprogram(ctrl);
  start_master();
  run_syncs(12, 1);
  if (model.counters[CNT_DELAY_RESP_RX] == 0) bench_error("no sm after the resets");
  master.sending = 0;
  wait_exchange_done();
endtask

// CONFIGURATION CHANGES UNDER A LOCKED SERVO
// Each change is written in a quiet stretch, so every sample before it sees
// the old value and every one after it the new, and each sample is read back.
task quiet_wr(int unsigned addr, logic [31:0] data);
  wait_quiet(200);
  wr(addr, data);
endtask

task relock(int syncs, string after);
  run_syncs(master.syncs_sent + syncs);
  if (model.state != SERVO_LOCKED) bench_error($sformatf("not LOCKED again after %s", after));
endtask

task t_gain_change_locked();
  loop_opts_t o;
  longint r;
  longint unsigned clamps;
  o = loop_defaults();
  o.ppb = 30_000;
  o.offset_ns = 1500;
  o.vlan = 1;
  tready_pct = 70;
  loop_start(o);
  run_syncs(50);
  if (model.state != SERVO_LOCKED) bench_error("not LOCKED before the changes");

  // the same gains in another form, then half the gains
  quiet_wr(A_KP, REC_KP >> 1);
  wr(A_KP_SHIFT, REC_SHIFT - 1);
  wr(A_KI, REC_KI >> 2);
  wr(A_KI_SHIFT, REC_SHIFT - 2);
  run_syncs(master.syncs_sent + 6);
  quiet_wr(A_KP, REC_KP >> 2);
  wr(A_KI, REC_KI >> 3);
  relock(16, "halved gains");

  // RATE_LIMIT below the rate: rate_o holds until the next PI update
  wait_quiet(200);
  r = longint'($signed(vif.rate_o));
  clamps = model.counters[CNT_RATE_CLAMP];
  wr(A_RATE_LIMIT, 32'(abs_l(r) / 2));
  wait_cycles(100);
  if ($signed(vif.rate_o) != r)
    bench_error($sformatf("rate_o %0d after RATE_LIMIT was lowered, %0d before", $signed(vif.rate_o),
                          r));
  run_syncs(master.syncs_sent + 4);
  if (model.counters[CNT_RATE_CLAMP] == clamps) bench_error("a lowered RATE_LIMIT clamped nothing");
  if (abs_l(longint'($signed(vif.rate_o))) > abs_l(r) / 2)
    bench_error($sformatf("rate_o %0d past RATE_LIMIT %0d", $signed(vif.rate_o), abs_l(r) / 2));
  quiet_wr(A_RATE_LIMIT, 32'(RATE_LIMIT_MAX));
  wr(A_KP, REC_KP);
  wr(A_KP_SHIFT, REC_SHIFT);
  wr(A_KI, REC_KI);
  wr(A_KI_SHIFT, REC_SHIFT);
  relock(20, "the rate clamp");

  // the nominal increment 10 ppm fast, so the servo takes the rate back
  quiet_wr(A_INC_FRAC, 32'h2000_0000 + 32'd134_218);
  relock(40, "an INC_NOMINAL change");

  // filter shift and thresholds
  quiet_wr(A_PD_FILTER_SHIFT, 0);
  run_syncs(master.syncs_sent + 4);
  quiet_wr(A_PD_FILTER_SHIFT, 8);
  quiet_wr(A_UNLOCK_THRESH, 1);
  run_syncs(master.syncs_sent + 3);
  if (model.state == SERVO_LOCKED) bench_error("still LOCKED with UNLOCK_THRESH 1");
  quiet_wr(A_LOCK_THRESH, 0);
  run_syncs(master.syncs_sent + 12);
  if (model.state == SERVO_LOCKED) bench_error("LOCKED with LOCK_THRESH 0");
  quiet_wr(A_UNLOCK_THRESH, 262_144);
  wr(A_LOCK_THRESH, 65_536);
  wr(A_LOCK_COUNT, 0);
  relock(6, "LOCK_COUNT 0");
  quiet_wr(A_LOCK_COUNT, 8);

  // an asymmetry change of 100 ns is worked off by the PI, one of 600 ns
  // with STEP_THRESH at 300 ns is stepped
  quiet_wr(A_ASYMMETRY, 32'(100 * 65536));
  relock(30, "an ASYMMETRY change");
  // with STEP_THRESH at 300 ns, so that the PI does not meet its clamp
  quiet_wr(A_STEP_THRESH, 32'(300 * 65536));
  wr(A_ASYMMETRY, 32'(-500 * 65536));
  relock(30, "a step for an ASYMMETRY change");
  if (model.stat_steps < 2) bench_error("no servo step after the asymmetry change");
  quiet_wr(A_ASYMMETRY, 0);
  relock(30, "a step for ASYMMETRY back to 0");
  if (model.stat_steps < 3) bench_error("no servo step after the asymmetry went back");
  quiet_wr(A_STEP_THRESH, 65_536_000);
endtask

// DELAY_REQ TIMER
// On an idle port with the MAC always ready, Delay_Reqs leave exactly
// DREQ_INTERVAL apart, the first a fixed latency after the Sync that starts
// the timer, which later Syncs do not move. DREQ_EN cleared stops the timer,
// and set again it waits for the next Sync. DREQ_INTERVAL 0 sends none.
function int dreq_cycle_after(int from);
  foreach (mac_log[i]) if (mac_log[i].dreq && mac_log[i].cycle >= from) return mac_log[i].cycle;
  return -1;
endfunction

task sync_at(int c, logic [15:0] seq);
  rx_item ri;
  ri = new();
  ri.f = my_sync(seq).build();
  ri.rx_ts = rx_ts_now(1);
  ri.deliver = c;
  rx_ready.push_back(ri);
  wait_cycle(c + 1);
endtask

task t_dreq_timer();
  int s;
  int lat;
  int d;
  int prev;
  int n;
  err_start(0, 0, 4096);
  start_monitors();
  lose_next_link = 0;

  // first Delay_Req after the Sync, then exactly every interval
  wr(A_CTRL, CTRL_DREQ_EN);
  s = vif.cyc + 20;
  sync_at(s, 16'd1);
  prev = -1;
  for (int k = 0; k < 5; k++) begin
    tx_item it;
    if (k == 2) sync_at(vif.cyc + 100, 16'd2);
    wait_dreq(it);
    d = mac_log[$].cycle;
    if (k == 0) lat = d - s - 4096;
    else if (d - prev != 4096)
      bench_error($sformatf("Delay_Req %0d left %0d cycles after the one before", k, d - prev));
    prev = d;
  end
  $display("INFO %s first Delay_Req %0d cycles after the Sync's beat plus DREQ_INTERVAL", test_name,
           lat);

  // DELAY_REQ_TX counts in the cycle the MAC takes the Delay_Req: a read
  // then shows the count before it, a read one cycle later the count with
  // it, and a clear then keeps it
  begin
    logic [31:0] base;
    logic [31:0] v;
    rd(A_COUNTER + 4 * CNT_DELAY_REQ_TX, base);
    timed.delete();
    timed_push(prev + 4096, 0, A_COUNTER + 4 * CNT_DELAY_REQ_TX);
    timed_push(prev + 2 * 4096 + 1, 0, A_COUNTER + 4 * CNT_DELAY_REQ_TX);
    timed_push(prev + 3 * 4096, 1, A_COUNTER + 4 * CNT_DELAY_REQ_TX, 32'h0);
    apb_timed();
    if (mac_log[$].cycle != prev + 3 * 4096 || !mac_log[$].dreq)
      bench_error("the Delay_Req did not leave in the cycle of the clear");
    if (timed[0].rdata !== base || timed[1].rdata !== base + 2)
      bench_error($sformatf(
                  "DELAY_REQ_TX reads %0d in the take cycle and %0d one cycle after the next, expected %0d and %0d",
                  timed[0].rdata,
                  timed[1].rdata,
                  base,
                  base + 2
                  ));
    model.counters[CNT_DELAY_REQ_TX] = 1;
    expect_cnt(CNT_DELAY_REQ_TX, 1, "cleared in the cycle the MAC took a Delay_Req");
    prev = prev + 3 * 4096;
  end

  // DREQ_EN cleared: none; set again: none until the next Sync
  wr(A_CTRL, 0);
  n = dreq_senstamps_before;
  wait_cycles(3 * 4096);
  wr(A_CTRL, CTRL_DREQ_EN);
  wait_cycles(2 * 4096);
  if (dreq_senstamps_before != n) bench_error("a Delay_Req with DREQ_EN cleared or before a Sync");
  s = vif.cyc + 20;
  sync_at(s, 16'd3);
  wait_cycle(s + 4096 + lat + 20);
  d = dreq_cycle_after(s);
  if (d != s + 4096 + lat)
    bench_error($sformatf("Delay_Req in cycle %0d after DREQ_EN set again, expected %0d", d,
                          s + 4096 + lat));

  // another interval, then 0
  wr(A_CTRL, 0);
  wr(A_DREQ_INTERVAL, 1500);
  wait_exchange_done();
  wr(A_CTRL, CTRL_DREQ_EN);
  s = vif.cyc + 20;
  sync_at(s, 16'd4);
  wait_cycle(s + 2 * 1500 + lat + 20);
  d = dreq_cycle_after(s);
  if (d != s + 1500 + lat)
    bench_error($sformatf("Delay_Req in cycle %0d with DREQ_INTERVAL 1500, expected %0d", d,
                          s + 1500 + lat));
  if (dreq_cycle_after(d + 1) != d + 1500)
    bench_error("second Delay_Req not 1500 cycles after the first");
  wr(A_CTRL, 0);
  wr(A_DREQ_INTERVAL, 0);
  wait_exchange_done();
  wr(A_CTRL, CTRL_DREQ_EN);
  n = dreq_senstamps_before;
  sync_at(vif.cyc + 20, 16'd5);
  wait_cycles(10000);
  if (dreq_senstamps_before != n) bench_error("a Delay_Req with DREQ_INTERVAL 0");

  // the MAC stalls across the next due: the offered Delay_Req stays until
  // taken, the next one replaces it as the outstanding exchange, and every
  // beat taken is counted
  wr(A_CTRL, 0);
  wr(A_DREQ_INTERVAL, 1500);
  wait_exchange_done();
  wr(A_CTRL, CTRL_DREQ_EN);
  s = vif.cyc + 20;
  sync_at(s, 16'd6);
  wait_cycle(s + 1500 + lat - 50);
  tready_hold = 1;
  wait_cycle(s + 2 * 1500 + lat + 100);
  n = dreq_senstamps_before;
  tready_hold = 0;
  wait_cycles(50);
  wr(A_CTRL, 0);
  wait_exchange_done();
  $display("INFO %s %0d Delay_Reqs left when the MAC took its stall back", test_name,
           dreq_senstamps_before - n);
  if (dreq_senstamps_before - n < 1) bench_error("no Delay_Req after the stall");
  expect_cnt(CNT_DELAY_REQ_TX, model.counters[CNT_DELAY_REQ_TX]);
  expect_cnt(CNT_DELAY_RESP_TIMEOUT, model.counters[CNT_DELAY_RESP_TIMEOUT]);
endtask


// SAMPLE LIMITS
// Hand-made Syncs and Delay_Resps whose corrections put a sample exactly on
// the limits of the near range, seconds differences of one and two, the
// path delay sum of two extreme samples and a saturated offset, in software
// mode. Each sample is read back against the model, and the test checks the
// far flag and the value (0 when far) on its own.
localparam longint NEAR_MAX = (64'sd1 <<< 47) - 1;
localparam longint NEAR_MIN = -(64'sd1 <<< 47);

// A Sync whose t2 is exact: the latched stamp of now with phase 0
task crafted_sync(logic [15:0] seq, int sec_delta, logic [29:0] t1_ns, bit use_ns, longint target,
                  bit use_target);
  mfh_ts_rx_ts_t ts;
  mfh_ts_stamp_t t2;
  ptp_msg m;
  wide_t full;
  logic [47:0] t1_sec;
  logic [29:0] ns;
  bit far;
  longint corr;
  logic [31:0] flags, lo, hi;
  ts.valid = 1'b1;
  ts.phase = 8'd0;
  ts.stamp = vif.time_bus_o.stamp;
  t2 = local_stamp(ts.stamp, 8'd0, -longint'(cfg.rx_latency), cfg.inc_nominal);
  t1_sec = t2.sec - 48'(signed'(sec_delta));
  ns = use_ns ? t1_ns : t2.ns;
  full = wide_t'(sec_delta) * wide_t'(SFRAC_SEC) + (wide_t'(t2.ns) - wide_t'(ns)) * 65536 +
      wide_t'(t2.frac);
  corr = use_target ? longint'(full - wide_t'(target)) : 0;
  full = full - wide_t'(corr);
  far = !(sec_delta >= -1 && sec_delta <= 1) || full < wide_t'(NEAR_MIN) || full > wide_t'(NEAR_MAX);
  m = sync_msg(master.port, master.domain, seq, 0, t1_sec, {2'b0, ns}, corr);
  begin
    rx_item it;
    it = new();
    it.f = m.build();
    it.rx_ts = ts;
    it.deliver = vif.cyc + 1;
    rx_ready.push_back(it);
  end
  wait_rx_idle();
  readback();
  rd(A_SAMPLE_FLAGS, flags);
  rd(A_MS, lo);
  rd(A_MS + 4, hi);
  if (flags[0] !== far || {hi[15:0], lo} !== (far ? 48'h0 : 48'(full)) ||
      hi[31:16] !== {16{far ? 1'b0 : full[47]}})
    bench_error($sformatf(
                "ms of seconds difference %0d, value %0d: MS_FAR %0b, MS 0x%04x%08x, expected far %0b",
                sec_delta,
                longint'(full),
                flags[0],
                hi[15:0],
                lo,
                far
                ));
endtask

// The latest ms goes into the pair of the next Delay_Req, whose Delay_Resp
// carries the correction for an sm of the target value
task crafted_exchange(longint pair_target, longint sm_target, bit sm_far);
  tx_item it;
  ptp_msg m;
  mfh_ts_stamp_t t3;
  longint corr;
  logic [31:0] flags, lo, hi;
  int seq;
  seq = 16'($urandom());
  crafted_sync(16'(seq), 0, 0, 0, pair_target, 1);
  lose_next_link = 1;
  wait_dreq(it);
  while (!model.dreq_has_t3) @(negedge vif.clk);
  wait_cycles(20);
  t3 = model.dreq_t3;
  // t4 of the same second and nanosecond as t3
  corr = -longint'(t3.frac) - sm_target;
  m = delay_resp_msg(master.port, master.domain, it.seq, t3.sec, {2'b0, t3.ns}, corr,
                     cfg.own_port);
  send_rx(m.build());
  readback();
  rd(A_SAMPLE_FLAGS, flags);
  rd(A_SM, lo);
  rd(A_SM + 4, hi);
  if (flags[1] !== sm_far || {hi[15:0], lo} !== (sm_far ? 48'h0 : 48'(sm_target)))
    bench_error($sformatf(
                "sm %0d with pair %0d: SM_FAR %0b, SM 0x%04x%08x", sm_target, pair_target,
                flags[1], hi[15:0], lo));
  if (!sm_far) begin
    longint want;
    want = (pair_target + sm_target) >>> 1;
    rd(A_PD, lo);
    rd(A_PD + 4, hi);
    if ({hi[15:0], lo} !== 48'(want))
      bench_error($sformatf("path delay 0x%04x%08x from pair %0d and sm %0d, expected %0d",
                            hi[15:0], lo, pair_target, sm_target, want));
  end
endtask

task expect_offset(longint want, string what);
  logic [31:0] flags, lo, hi;
  rd(A_SAMPLE_FLAGS, flags);
  rd(A_OFFSET, lo);
  rd(A_OFFSET + 4, hi);
  if (flags[2] !== 1'b1 || {hi[15:0], lo} !== 48'(want))
    bench_error($sformatf("%s: OFFSET_VALID %0b, OFFSET 0x%04x%08x, expected %0d", what, flags[2],
                          hi[15:0], lo, want));
endtask

task t_sample_limits();
  tx_item it;
  err_start(0, CTRL_DREQ_EN);
  start_monitors();

  // a path delay from one ordinary exchange
  send_rx(my_sync(16'd1).build());
  wait_dreq(it);
  wait_exchange_done();
  if (!model.pd_valid) bench_error("no path delay from the first exchange");
  wr(A_CTRL, 0);

  // the near range of an ms
  crafted_sync(16'd10, 0, 0, 0, NEAR_MAX, 1);
  crafted_sync(16'd11, 0, 0, 0, NEAR_MAX + 1, 1);
  crafted_sync(16'd12, 0, 0, 0, NEAR_MIN, 1);
  crafted_sync(16'd13, 0, 0, 0, NEAR_MIN - 1, 1);

  // seconds differences
  crafted_sync(16'd20, 1, 30'd0, 1, 0, 0);
  crafted_sync(16'd21, 1, 30'd999_999_999, 1, 0, 0);
  crafted_sync(16'd22, -1, 30'd0, 1, 0, 0);
  crafted_sync(16'd23, -1, 30'd999_999_999, 1, 0, 0);
  crafted_sync(16'd24, 2, 30'd999_999_999, 1, 0, 0);
  crafted_sync(16'd25, -2, 30'd0, 1, 0, 0);

  // path delay from two extreme samples, and saturated offsets
  wr(A_CTRL, CTRL_DREQ_EN);
  crafted_exchange(NEAR_MAX, NEAR_MAX, 0);
  crafted_sync(16'd30, 0, 0, 0, NEAR_MIN, 1);
  expect_offset(NEAR_MIN, "ms at the lower limit under the largest path delay");
  crafted_exchange(NEAR_MIN, NEAR_MIN, 0);
  crafted_sync(16'd31, 0, 0, 0, NEAR_MAX, 1);
  expect_offset(NEAR_MAX, "ms at the upper limit under the smallest path delay");
  crafted_exchange(NEAR_MAX, NEAR_MIN, 0);
  crafted_exchange(NEAR_MAX, NEAR_MAX + 1, 1);
  crafted_exchange(NEAR_MIN, NEAR_MIN - 1, 1);
  wr(A_CTRL, 0);
  wait_exchange_done();
endtask

// PHC STEPS AT THEIR LIMITS
// SET and ADJUST with the largest fields, at the largest nominal increment
// and the negative rate clamp, across second and seconds-counter wraps. The
// bench's image checks the time bus in every cycle, and time_ns_o and pps_o
// follow it. Each ADJUST is taken in the cycle the PHC shows the time given.
localparam wide_t TICKS_WRAP = TICKS_SEC <<< SEC_W;

function mfh_ts_step_t value_of_ticks(wide_t v, bit set);
  mfh_ts_step_t r;
  wide_t rest;
  v = floor_mod(v, TICKS_WRAP);
  r.set = set;
  r.sec = SEC_W'(v / TICKS_SEC);
  rest = v % TICKS_SEC;
  r.ns = NS_W'(rest >>> 32);
  r.frac = FRAC_W'(rest);
  return r;
endfunction

function wide_t ticks_of(longint unsigned sec, longint ns, logic [31:0] frac);
  return wide_t'(sec) * TICKS_SEC + wide_t'(ns) * TICKS_NS + wide_t'(frac);
endfunction

task adjust_case(wide_t at_adjust, wide_t adjust, string what);
  localparam int AFTER = 24;
  wide_t inc;
  int s;
  inc = wide_t'(cfg.inc_nominal) + wide_t'(longint'($signed(vif.rate_o)));
  write_step_regs(value_of_ticks(at_adjust - (AFTER - 1) * inc, 1));
  wr(A_CMD, CMD_SET);
  s = sw_step_cycle;
  write_step_regs(step_of_units(adjust));
  wr_cmd_at(s + AFTER, CMD_ADJUST | CMD_SNAPSHOT);
  wait_cycles(4);
  if (time_ticks(img_at[(s+AFTER)%IMG_RING]) != floor_mod(at_adjust, TICKS_WRAP))
    bench_error($sformatf("%s: the PHC was not at the planned time when the ADJUST was taken",
                          what));
  check_snapshot(img_at[(s+AFTER)%IMG_RING], epoch_at[(s+AFTER)%IMG_RING], what);
  wait_cycles(60);
  $display("INFO %s %s: PHC at %0d.%09d after the ADJUST", test_name, what, img.sec, img.ns);
endtask

task t_adjust_limits();
  wide_t big;
  err_start(0, 0);
  start_monitors();
  fork
    img_recorder();
  join_none
  pps_on = 1;
  wr(A_PPS_WIDTH, 3);
  wr(A_RATE, -32'sd13_421_773);

  // largest nominal increment
  wr(A_INC_NS, 32'd255);
  wr(A_INC_FRAC, 32'hFFFF_FFFF);

  // two carries into the seconds in one step
  adjust_case(ticks_of(5, 999_999_999, 32'hFFFF_FFFF), ticks_of(0, 999_999_999, 32'hFFFF_FFFF),
              "ns and fraction all at their largest");
  adjust_case(ticks_of(5, 999_999_000, 32'h8000_0000), -wide_t'(1), "one fraction unit back");

  // seconds modulo 2^48
  big = wide_t'(1) <<< 47;
  adjust_case(ticks_of(0, 100, 0), -TICKS_SEC, "one second back from 0");
  adjust_case(ticks_of(64'hFFFF_FFFF_FFFF, 999_990_000, 32'h1234_5678), (big - 1) * TICKS_SEC,
              "largest positive seconds");
  adjust_case(ticks_of(3, 5, 0), -big * TICKS_SEC + ticks_of(0, 999_999_999, 0),
              "largest negative seconds");

  // counting over the seconds wrap, with a pulse
  wr(A_INC_NS, 32'd3);
  wr(A_INC_FRAC, 32'h2000_0000);
  adjust_case(ticks_of(64'hFFFF_FFFF_FFFF, 999_999_000, 0), 0, "zero ADJUST before the seconds wrap");
  wait_cycles(400);
  if (img.sec != 0) bench_error("the PHC did not count over the seconds wrap");
  if (pps_pulses < 1) bench_error("no PPS pulse at the seconds wrap");
  wr(A_RATE, 0);
endtask

// TWO EPOCH_DISCARD EVENTS IN ONE CYCLE
// Three one-step Syncs on consecutive cycles and a two-step Sync behind them,
// an ADJUST while the three samples wait in the servo, and the Follow_Up of
// the held Sync swept across the cycles in which the servo drops them. Every
// run from reset is the same up to the Follow_Up, so EPOCH_DISCARD must read
// the count of the run without it plus one at every distance, also where the
// exchange and the servo count in one cycle.
localparam int PAIR_ADJUST = 14;

task epoch_pair_run(int fu_at, output logic [31:0] discards);
  mfh_ts_rx_ts_t ts;
  ts_frame f;
  int at;
  err_start(1, 0);
  at = vif.cyc + 20;
  ts = rx_ts_now(1);
  f  = my_sync(16'd70).build();
  for (int n = 0; n < 3; n++) inject_rx(f, at, ts);
  inject_rx(my_sync(16'd71, 1).build(), at, ts);
  if (fu_at >= 0) inject_rx(my_follow_up(16'd71).build(), at + fu_at, ts);
  write_step_regs(step_of_units(wide_t'(50) <<< 32));
  wr_cmd_at(at + PAIR_ADJUST, CMD_ADJUST);
  wait_cycles(500);
  rd(A_COUNTER + 4 * CNT_EPOCH_DISCARD, discards);
  // the model forms every sample at the tap, before the step
  model.counters[CNT_EPOCH_DISCARD] = discards;
endtask

task t_epoch_discard_pair();
  logic [31:0] base;
  logic [31:0] v;
  int seen[$];
  epoch_pair_run(-1, base);
  $display("INFO %s without the Follow_Up: EPOCH_DISCARD %0d", test_name, base);
  if (base == 0) bench_error("the servo dropped no waiting sample, so the sweep meets nothing");
  for (int d = PAIR_ADJUST - 2; d <= PAIR_ADJUST + 150; d++) begin
    epoch_pair_run(d, v);
    seen.push_back(int'(v));
    if (v != base + 1)
      bench_error($sformatf("Follow_Up %0d cycles after the Syncs: EPOCH_DISCARD %0d, expected %0d",
                            d, v, base + 1));
  end
  $display("INFO %s Follow_Up %0d to %0d cycles after the Syncs, EPOCH_DISCARD:%s", test_name,
           PAIR_ADJUST - 2, PAIR_ADJUST + 150, list_str(seen));
endtask

// A SYNC TIMEOUT AND A SAMPLE FINISHING
// The servo in HOLDOVER after a first timeout, then a Sync with SYNC_TIMEOUT
// set to d. Its timeout first leaves HOLDOVER as it is and the sample then
// goes to ACQUIRE with its PI rate. The sample first goes to ACQUIRE and the
// timeout then to HOLDOVER with the rate at the integral. In the cycle the
// sample finishes the timeout acts after it, and along the sweep the
// outcome changes once. The model takes the sample at the tap, so where the
// core took the timeout first the test moves the model to that outcome.
task timeout_sample_run(int d, output int outcome);
  tx_item it;
  int c;
  longint pi_rate;
  int run;
  logic [31:0] v;
  err_start(0, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN, 1000);
  master.sending = 0;
  wr(A_SYNC_TIMEOUT, 2500);
  send_rx(my_sync(16'd1).build());
  wait_dreq(it);
  wait_exchange_done();
  wr(A_CTRL, CTRL_SERVO_EN | CTRL_STEP_EN);
  send_rx(my_sync(16'd2).build());
  wait_cycles(2700);
  if (model.state != SERVO_HOLDOVER) bench_error("no HOLDOVER before the third Sync");
  wr(A_SYNC_TIMEOUT, d);
  settled_hold = 1;
  c = vif.cyc + 10;
  // the model takes the sample at the edge that ends cycle c, and a timeout
  // of d = 1 at the one that ends c + 1
  sync_at(c, 16'd3);
  pi_rate = model.rate;
  run = model.lock_run;
  wait_cycles(d + 300);
  rd(A_STATUS, v);
  outcome = 2;
  if (v[1:0] == SERVO_ACQUIRE && $signed(vif.rate_o) == pi_rate) begin
    outcome = 0;
    model.state = SERVO_ACQUIRE;
    model.rate = pi_rate;
    model.lock_run = run;
  end else if (v[1:0] == SERVO_HOLDOVER && $signed(vif.rate_o) == model.integral) outcome = 1;
  else
    bench_error($sformatf(
                "timeout %0d cycles after the Sync: state %0d, rate_o %0d, PI rate %0d, integral %0d",
                d,
                v[1:0],
                $signed(vif.rate_o),
                pi_rate,
                model.integral
                ));
  settled_hold = 0;
endtask

task t_same_cycle_timeout_sample();
  int outcome[$];
  for (int d = 1; d <= 64; d++) begin
    int o;
    timeout_sample_run(d, o);
    outcome.push_back(o);
  end
  $display("INFO %s SYNC_TIMEOUT 1 to 64 after the Sync, outcomes (0 timeout first, 1 sample first):%s",
           test_name, list_str(outcome));
  check_one_change("Sync timeout and the finish of a sample", outcome, 0);
  if (outcome[$] != 1) bench_error("the sample never finished before its timeout");
endtask

// RUN OF PATH DELAY REJECTIONS
// Software mode, Delay_Req every 1,500 cycles, PD_OUTLIER 100 ns. The link
// back to the master grows by 400 ns, so every sm is rejected. PD_RESTART
// lowered under the run restarts the filter at the next rejection. With
// PD_RESTART 0 the run saturates at 255 over 300 rejections, and
// PD_RESTART 255 then restarts at the next one.
task wait_outliers(longint unsigned n);
  while (model.counters[CNT_PD_OUTLIER] < n) begin
    int seen;
    seen = model.sample_count;
    while (model.sample_count == seen) @(negedge vif.clk);
    if (model.samples[$].kind == SAMPLE_SM) readback();
  end
endtask

task t_pd_restart_run();
  longint unsigned restarts;
  err_start(0, CTRL_DREQ_EN, 1500);
  start_monitors();
  wr(A_PD_OUTLIER, 32'd100 * 65536);
  wr(A_PD_RESTART, 32'd50);
  start_master();
  run_syncs(3, 1);
  if (!model.pd_valid) bench_error("no path delay before the link changed");

  // PD_RESTART lowered to 5 with a run of 10
  link_sm = link_sm + ns_ticks(400);
  wait_outliers(10);
  restarts = model.counters[CNT_PD_RESTART];
  quiet_wr(A_PD_RESTART, 32'd5);
  wait_outliers(11);
  wait_quiet(200);
  if (model.counters[CNT_PD_RESTART] != restarts + 1)
    bench_error("the model did not restart at the rejection after PD_RESTART was lowered");
  expect_cnt(CNT_PD_RESTART, restarts + 1, "PD_RESTART lowered under the run");
  expect_cnt(CNT_PD_OUTLIER, 11);

  // saturated run
  quiet_wr(A_PD_RESTART, 32'd0);
  link_sm = link_sm + ns_ticks(400);
  wait_outliers(11 + 300);
  if (model.pd_run != 255) bench_error($sformatf("model run %0d after 300 rejections", model.pd_run));
  expect_cnt(CNT_PD_RESTART, restarts + 1, "PD_RESTART 0");
  quiet_wr(A_PD_RESTART, 32'd255);
  wait_outliers(11 + 301);
  wait_quiet(200);
  expect_cnt(CNT_PD_RESTART, restarts + 2, "PD_RESTART 255 with the run saturated");
  master.sending = 0;
  wait_exchange_done();
endtask

// PAIRING AT THE REPORT
// The pair of an sm is the latest near ms whose message's last beat was on
// the tap at least 6 cycles before the report of its Delay_Req. Software
// mode, so the filter takes every sample whole and PD reads
// (pair + sm) >>> 1. A Sync with an ms of 1 us long before the report and
// one with an ms of 3 us whose beat is d = 2 to 10 cycles before it.
function void sync_with_ms(logic [15:0] seq, longint target, int deliver);
  mfh_ts_rx_ts_t ts;
  mfh_ts_stamp_t t2;
  ptp_msg m;
  ts.valid = 1'b1;
  ts.phase = 8'd0;
  ts.stamp = vif.time_bus_o.stamp;
  t2 = local_stamp(ts.stamp, 8'd0, -longint'(cfg.rx_latency), cfg.inc_nominal);
  m = sync_msg(master.port, master.domain, seq, 0, t2.sec, {2'b0, t2.ns},
               longint'(t2.frac) - target);
  inject_rx(m.build(), deliver, ts);
endfunction

task t_pair_gap();
  tx_item it;
  longint early;
  longint late;
  err_start(0, CTRL_DREQ_EN);
  start_monitors();
  send_rx(my_sync(16'd1).build());
  wait_dreq(it);
  wait_exchange_done();
  early = 64'sd1000 * 65536;
  late  = 64'sd3000 * 65536;
  for (int d = 2; d <= 10; d++) begin
    mfh_ts_tx_report_t report;
    logic [31:0] lo, hi;
    longint sm;
    longint pd;
    longint want;
    int r;
    sync_with_ms(16'(10 * d), early, vif.cyc + 2);
    wait_rx_idle();
    wait_dreq(it);
    it.lose_report = 1;
    r = vif.cyc + 40;
    report.tag = it.seq;
    report.phase = 8'd0;
    report.stamp = vif.time_bus_o.stamp;
    inject_report(r, report);
    sync_with_ms(16'(10 * d + 1), late, r - d);
    wait_exchange_done();
    readback();
    rd(A_SM, lo);
    rd(A_SM + 4, hi);
    sm = longint'($signed({hi[15:0], lo}));
    rd(A_PD, lo);
    rd(A_PD + 4, hi);
    pd = longint'($signed({hi[15:0], lo}));
    want = ((d >= PAIR_GAP ? late : early) + sm) >>> 1;
    if (pd != want)
      bench_error($sformatf(
                  "Sync %0d cycles before the report: path delay %0d, expected %0d with the %s ms",
                  d,
                  pd,
                  want,
                  d >= PAIR_GAP ? "second" : "first"
                  ));
  end
endtask

// A DELAY_RESP AND A DUE DELAY_REQ, EXACTLY
// The exchange takes a message 4 cycles after its last beat and the first
// Sync taken starts the timer, so Delay_Req m + 1 is due in the cycle the
// exchange takes a Delay_Resp whose last beat is DREQ_INTERVAL x (m + 2)
// cycles after that Sync's beat. Then the Delay_Resp ends Delay_Req m first
// and forms an sm. One cycle later Delay_Req m is replaced (timeout) and its
// Delay_Resp is unmatched. The distance runs from -2 to 6 cycles. The model takes both at the ports, so the test
// moves its counters to the outcome it expects.
task t_exact_resp_dreq();
  int s;
  err_start(0, CTRL_DREQ_EN);
  start_monitors();
  s = vif.cyc + 20;
  lose_all_links = 1;
  sync_at(s, 16'd1);
  for (int j = 0; j < 9; j++) begin
    tx_item it;
    rx_item ri;
    int d;
    int last;
    int m;
    logic [31:0] rx0, to0, un0, rx1, to1, un1;
    d = j - 2;
    wait_dreq(it);
    // the Delay_Req's number from its departure, which is a few cycles after its due cycle
    m = (mac_log[$].cycle - s) / 4096 - 1;
    wait_cycles(TX_TO_REF + TX_REPORT + 8);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_RX, rx0);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_TIMEOUT, to0);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_UNMATCHED, un0);
    ri = new();
    ri.f = my_delay_resp(it.seq).build();
    ri.rx_ts = rx_ts_now(1);
    last = s + (m + 2) * 4096 + d;
    ri.deliver = last - (ri.f.data.size() - 1);
    rx_ready.push_back(ri);
    wait_cycle(last + 40);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_RX, rx1);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_TIMEOUT, to1);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_UNMATCHED, un1);
    if (d <= 0) begin
      if (rx1 - rx0 != 1 || to1 != to0 || un1 != un0)
        bench_error($sformatf(
                    "Delay_Resp taken %0d cycles from the due Delay_Req: RX +%0d, TIMEOUT +%0d, UNMATCHED +%0d, expected an sm",
                    d,
                    rx1 - rx0,
                    to1 - to0,
                    un1 - un0
                    ));
    end else begin
      if (rx1 != rx0 || to1 - to0 != 1 || un1 - un0 != 1)
        bench_error($sformatf(
                    "Delay_Resp taken %0d cycles after the due Delay_Req: RX +%0d, TIMEOUT +%0d, UNMATCHED +%0d, expected a timeout",
                    d,
                    rx1 - rx0,
                    to1 - to0,
                    un1 - un0
                    ));
    end
  end
  wr(A_CTRL, 0);
  clear_counters('{CNT_DELAY_RESP_RX, CNT_DELAY_RESP_TIMEOUT, CNT_DELAY_RESP_UNMATCHED,
                 CNT_TX_REPORT_STALE});
endtask

// A REPORT AND A DELAY_RESP, EXACTLY
// The exchange takes a report 4 cycles after tx_ts_valid_i and a message 4
// cycles after its last beat, the report first in one cycle. The sweep of
// ts_same_cycle_report_resp offers the report d = -4 to 4 cycles after the
// first of the Delay_Resp's two beats, so the report comes first up to
// d = 1, where it is on the port with the last beat, and the Delay_Resp
// from d = 2.
task t_exact_report_resp();
  t_same_cycle_report_resp();
  if (last_sweep.size() != 9) begin
    bench_error("the sweep gave no outcomes");
    return;
  end
  foreach (last_sweep[i])
    if (last_sweep[i] != (i - 4 <= 1 ? 0 : 1))
      bench_error($sformatf("report %0d cycles after the Delay_Resp's first beat: outcome %0d, expected %0d",
                            i - 4, last_sweep[i], i - 4 <= 1 ? 0 : 1));
endtask

// DELAY_REQS REPLACED BEFORE THEY LEAVE
// DREQ_INTERVAL 100 cycles, below the longest egress frame and so outside
// the rule software must keep, to see a waiting Delay_Req replaced. While
// a frame of 300 beats streams, a Delay_Req falls due and waits and the next
// one replaces it, so one Delay_Req follows the frame and the number of the
// replaced one is missing on the wire. The master answers none, so every
// Delay_Req after the first counts one DELAY_RESP_TIMEOUT when it falls due.
task t_dreq_replaced();
  tx_item it;
  int last_tag;
  int prev_tag;
  int gaps;
  int on_wire;
  err_start(0, CTRL_DREQ_EN, 100);
  start_monitors();
  lose_all_links = 1;
  model.dreq_skip_ok = 1;
  eg_gap_pct = 0;
  tready_pct = 100;
  sync_at(vif.cyc + 20, 16'd1);
  wait_dreq(it);
  for (int k = 0; k < 4; k++) begin
    eg_push(300 * 64);
    while (eg_queue.size() > 0 || eg_frame != null) @(negedge vif.clk);
    wait_cycles(30 + 40 * k);
  end

  // stop right after a Delay_Req left, so none is pending
  wait_dreq(it);
  wr(A_CTRL, 0);
  wait_exchange_done();
  prev_tag = -1;
  gaps = 0;
  on_wire = 0;
  foreach (mac_log[i]) begin
    if (!mac_log[i].dreq) continue;
    on_wire++;
    if (prev_tag >= 0 && int'(mac_log[i].tag) != prev_tag + 1) begin
      gaps++;
      if (i == 0 || !mac_log[i-1].last || mac_log[i-1].dreq)
        bench_error($sformatf("Delay_Req %0d after a gap in the numbers does not follow a frame",
                              mac_log[i].tag));
    end
    prev_tag = int'(mac_log[i].tag);
  end
  last_tag = prev_tag;
  $display("INFO %s %0d Delay_Reqs on the wire up to number %0d, %0d gaps in the numbers",
           test_name, on_wire, last_tag, gaps);
  if (gaps < 4) bench_error($sformatf("%0d gaps in the Delay_Req numbers after 4 frames of 300 beats", gaps));
  expect_cnt(CNT_DELAY_REQ_TX, on_wire);
  expect_cnt(CNT_DELAY_RESP_TIMEOUT, last_tag, "every Delay_Req after the first replaced one");
endtask

// A SAMPLE COMMAND IN THE CYCLE A SAMPLE FINISHES
// A sample is finished in the cycle that sets IRQ_STATUS.NEW_SAMPLE, cycle f,
// so irq_o with only NEW_SAMPLE enabled rises in f + 1. SAMPLE acting in f
// copies the new sample and one acting in f - 1 the one before. Runs from
// reset with the same frames on the same cycles, in software mode.
task sample_cmd_run(int act_rel, output int rise_rel, output mfh_ts_stamp_t t2_read,
                    output mfh_ts_stamp_t t2_old, output mfh_ts_stamp_t t2_new);
  int c;
  logic [31:0] v[4];
  err_start(0, 0);
  wr(A_IRQ_ENABLE, IRQ_NEW_SAMPLE);
  send_rx(my_sync(16'd1).build());
  t2_old = model.last.t2;
  wr(A_IRQ_STATUS, 32'hF);
  wait_cycles(20);
  if (vif.irq_o !== 1'b0) bench_error("irq_o high before the second Sync");
  c = vif.cyc + 20;
  inject_rx(my_sync(16'd2).build(), c, rx_ts_now(1));
  rise_rel = -1;
  fork
    begin
      timed.delete();
      if (act_rel > -100) begin
        timed_push(c + act_rel - 1, 1, A_CMD, CMD_SAMPLE);
        apb_timed();
      end
    end
    begin
      for (int n = 0; n < 300 && rise_rel < 0; n++) begin
        @(posedge vif.clk);
        if (vif.irq_o === 1'b1) rise_rel = vif.cyc - c;
      end
    end
  join
  t2_new = model.last.t2;
  for (int a = 0; a < 4; a++) rd(A_T2 + 4 * a, v[a]);
  t2_read.sec = {v[1][15:0], v[0]};
  t2_read.epoch = v[1][17:16];
  t2_read.ns = v[2][29:0];
  t2_read.frac = v[3][15:0];
endtask

task t_sample_cmd_cycle();
  int rise;
  int got;
  mfh_ts_stamp_t t2_read, t2_old, t2_new;
  sample_cmd_run(-100, rise, t2_read, t2_old, t2_new);
  if (rise < 0) begin
    bench_error("irq_o never rose for the second sample");
    return;
  end
  $display("INFO %s irq_o rose %0d cycles after the Sync's beat, so the sample finished in %0d",
           test_name, rise, rise - 1);
  for (int d = -2; d <= 1; d++) begin
    bit want_new;
    want_new = (d >= 0);
    sample_cmd_run(rise - 1 + d, got, t2_read, t2_old, t2_new);
    if (got != rise) bench_error($sformatf("irq_o rose after %0d cycles, first run %0d", got, rise));
    if (t2_old == t2_new) bench_error("the two samples have one t2");
    if (t2_read !== (want_new ? t2_new : t2_old))
      bench_error($sformatf(
                  "SAMPLE acting %0d cycles from the finish copied t2 %s, expected the %s sample's %s",
                  d,
                  stamp_str(
                      t2_read
                  ),
                  want_new ? "new" : "old",
                  stamp_str(
                      want_new ? t2_new : t2_old
                  )
                  ));
  end
endtask

// TIMESTAMP AND CORRECTION LIMITS
// INC_NOMINAL at its largest, both latencies at 0xFFFFFFFF and phase 255, on
// latched stamps chosen so that t2 borrows a second and t3 carries one. Then
// two-step Syncs whose two corrections sum past the 64 bits of one field,
// which the exact sum makes far. Every sample is read back.
function mfh_ts_stamp_t chosen_stamp(longint sec, longint ns, logic [15:0] frac);
  mfh_ts_stamp_t st;
  st.epoch = vif.time_bus_o.stamp.epoch;
  st.sec = SEC_W'(sec);
  st.ns = NS_W'(ns);
  st.frac = frac;
  return st;
endfunction

task two_step_sync(logic [15:0] seq, logic signed [63:0] c1, logic signed [63:0] c2, bit far);
  mfh_ts_rx_ts_t ts;
  mfh_ts_stamp_t t2;
  logic [31:0] flags, lo, hi;
  wide_t full;
  ts.valid = 1'b1;
  ts.phase = 8'd255;
  ts.stamp = chosen_stamp(200, 400_000_000, 16'h1234);
  t2 = local_stamp(ts.stamp, ts.phase, -longint'(cfg.rx_latency), cfg.inc_nominal);
  inject_rx(sync_msg(master.port, master.domain, seq, 1, t2.sec, 0, c1).build(), vif.cyc + 2, ts);
  inject_rx(follow_up_msg(master.port, master.domain, seq, t2.sec, {2'b0, t2.ns}, c2).build(),
            vif.cyc + 40, ts);
  wait_rx_idle();
  readback();
  rd(A_SAMPLE_FLAGS, flags);
  rd(A_MS, lo);
  rd(A_MS + 4, hi);
  full = wide_t'(t2.frac) - wide_t'(c1) - wide_t'(c2);
  if (flags[0] !== far || (!far && {hi[15:0], lo} !== 48'(full)) || (far && {hi, lo} !== 0))
    bench_error($sformatf(
                "corrections %0d and %0d: MS_FAR %0b, MS 0x%04x%08x, expected far %0b",
                c1,
                c2,
                flags[0],
                hi[15:0],
                lo,
                far
                ));
endtask

task t_stamp_limits();
  tx_item it;
  mfh_ts_rx_ts_t ts;
  mfh_ts_tx_report_t report;
  mfh_ts_stamp_t t2;
  logic [31:0] v;
  err_start(0, CTRL_DREQ_EN);
  start_monitors();
  lose_all_links = 1;
  wr(A_INC_NS, 32'd255);
  wr(A_INC_FRAC, 32'hFFFF_FFFF);
  wr(A_RX_LATENCY, 32'hFFFF_FFFF);
  wr(A_TX_LATENCY, 32'hFFFF_FFFF);

  // t2 one second back: ns 5 less 65.5 us
  ts.valid = 1'b1;
  ts.phase = 8'd255;
  ts.stamp = chosen_stamp(100, 5, 16'hFFFF);
  t2 = local_stamp(ts.stamp, ts.phase, -longint'(cfg.rx_latency), cfg.inc_nominal);
  if (t2.sec != 99) bench_error("the chosen stamp does not borrow a second");
  inject_rx(sync_msg(master.port, master.domain, 16'd1, 0, t2.sec, {2'b0, t2.ns}, 0).build(),
            vif.cyc + 2, ts);
  wait_rx_idle();
  readback();

  // t3 one second on: ns 999,999,999 plus 65.5 us
  wait_dreq(it);
  it.lose_report = 1;
  report.tag = it.seq;
  report.phase = 8'd255;
  report.stamp = chosen_stamp(100, 999_999_999, 16'hFFFF);
  inject_report(vif.cyc + 10, report);
  wait_cycles(40);
  if (!model.dreq_has_t3 || model.dreq_t3.sec != 101)
    bench_error("the chosen report does not carry a second");
  send_rx(delay_resp_msg(master.port, master.domain, it.seq, 101, 30'd100, 0, cfg.own_port).build());
  readback();
  wr(A_CTRL, 0);

  // corrections past 64 bits in sum
  two_step_sync(16'd10, 64'sh7FFF_FFFF_FFFF_FFFF, 64'sh7FFF_FFFF_FFFF_FFFF, 1);
  two_step_sync(16'd11, -64'sh8000_0000_0000_0000, -64'sh8000_0000_0000_0000, 1);
  two_step_sync(16'd12, -64'sh8000_0000_0000_0000, 64'sh7FFF_FFFF_FFFF_FFFF, 0);
  two_step_sync(16'd13, 64'sh4000_0000_0000_0000, -64'sh4000_0000_0000_0000 + 64'sd5000, 0);
  wait_exchange_done();
endtask

// STEP_EN CLEARED AROUND A MARKED STEP
// The servo in ACQUIRE, then a Sync whose offset of about 5 us is over
// STEP_THRESH, and CTRL.STEP_EN cleared 0 to 40 cycles after its beat. The
// PHC takes a marked step only while STEP_EN is set, which is the servo's
// own rule in the same cycle: either the step is made (SERVO_STEP, rate 0,
// a new epoch) or the offset is clamped (OFFSET_CLAMP, a PI rate, the same
// epoch), never a mix, and the outcome changes once along the sweep. The
// model decides at the tap, so a step the core did not make is taken out of
// its queue and the check of rate_o against it waits for the next reset.
task step_en_run(int k, output int outcome);
  tx_item it;
  int c;
  int steps0;
  logic [31:0] st0, st1, nstep, nclamp, ndrop;
  err_start(0, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN, 1000);
  master.sending = 0;
  send_rx(my_sync(16'd1).build());
  wait_dreq(it);
  wait_exchange_done();
  wr(A_CTRL, CTRL_SERVO_EN | CTRL_STEP_EN);
  send_rx(my_sync(16'd2).build());
  if (model.state != SERVO_ACQUIRE) bench_error("the first offset did not step to ACQUIRE");
  rd(A_STATUS, st0);
  settled_hold = 1;
  master.start = master.start + ns_ticks(5000);
  steps0 = steps_seen;
  c = vif.cyc + 10;
  inject_rx(my_sync(16'd3).build(), c, rx_ts_now(1));
  master.start = master.start - ns_ticks(5000);
  timed.delete();
  timed_push(c + k, 1, A_CTRL, CTRL_SERVO_EN);
  apb_timed();
  wait_cycle(c + 150);
  if (steps_seen == steps0 && model.steps.size() > 0) begin
    void'(model.steps.pop_front());
    void'(model.step_cycles.pop_front());
    model.epoch = model.epoch - 1;
  end
  rd(A_STATUS, st1);
  rd(A_COUNTER + 4 * CNT_SERVO_STEP, nstep);
  rd(A_COUNTER + 4 * CNT_OFFSET_CLAMP, nclamp);
  rd(A_COUNTER + 4 * CNT_STEP_DROPPED, ndrop);
  outcome = 2;
  if (steps_seen == steps0 + 1 && nstep == 2 && nclamp == 0 && vif.rate_o === '0 &&
      st1[3:2] == st0[3:2] + 2'd1 && st1[1:0] == SERVO_ACQUIRE)
    outcome = 0;
  else if (steps_seen == steps0 && nstep == 1 && nclamp == 1 && vif.rate_o !== '0 &&
           st1[3:2] == st0[3:2] && st1[1:0] == SERVO_ACQUIRE)
    outcome = 1;
  else
    bench_error($sformatf(
                "STEP_EN cleared %0d cycles after the Sync: %0d bus steps, SERVO_STEP %0d, OFFSET_CLAMP %0d, rate_o %0d, STATUS 0x%02x before 0x%02x",
                k,
                steps_seen - steps0,
                nstep,
                nclamp,
                $signed(vif.rate_o),
                st1,
                st0
                ));
  if (ndrop != 0) bench_error("STEP_DROPPED with no software command");
endtask

task t_same_cycle_step_en();
  int outcome[$];
  for (int k = 0; k <= 40; k += 2) begin
    int o;
    step_en_run(k, o);
    outcome.push_back(o);
  end
  $display("INFO %s STEP_EN cleared 0 to 40 cycles after the Sync, outcomes (0 step, 1 clamped):%s",
           test_name, list_str(outcome));
  check_one_change("STEP_EN cleared around a marked step", outcome, 1);
  if (outcome[$] != 0) bench_error("the step never came before the clear");

  // a last run with the clear long after, which the model predicts
  err_start(0, CTRL_SERVO_EN | CTRL_STEP_EN);
  settled_hold = 0;
endtask

// SERVO_EN CLEARED DURING A PI UPDATE
// The servo in ACQUIRE after its first step, or in LOCKED with LOCK_COUNT 1
// and wider lock thresholds, then a Sync whose offset is about -0.5 ns and a CTRL write that keeps
// STEP_EN and clears SERVO_EN 0 to 96 cycles after its beat. The sample acts
// on the enable read at its start, so it either leaves the rate as it was or
// makes its PI update, and FREE_RUN follows in both cases. A step would be
// neither. The model takes the sample at the tap, so where the core read the
// enable cleared the test puts the model's rate back.
task servo_en_pi_run(bit locked, int k, output int outcome);
  tx_item it;
  int c;
  int steps0;
  longint rate_before;
  longint rate_pi;
  logic [15:0] seq;
  logic [31:0] st0, st1;
  string state_name;
  state_name = locked ? "LOCKED" : "ACQUIRE";
  err_start(0, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN, 1000);
  master.sending = 0;
  // the hand-made Syncs see no link delay, so their offsets are a few ns
  if (locked) begin
    wr(A_LOCK_COUNT, 32'd1);
    wr(A_LOCK_THRESH, 32'd655_360);
    wr(A_UNLOCK_THRESH, 32'd1_310_720);
  end
  send_rx(my_sync(16'd1).build());
  wait_dreq(it);
  wait_exchange_done();
  if (!model.pd_valid) bench_error("no path delay before the sweep");
  wr(A_CTRL, CTRL_SERVO_EN | CTRL_STEP_EN);
  send_rx(my_sync(16'd2).build());
  if (model.state != SERVO_ACQUIRE) bench_error("the first offset did not step to ACQUIRE");
  seq = 16'd3;
  if (locked) begin
    send_rx(my_sync(seq).build());
    seq++;
    if (model.state != SERVO_LOCKED) bench_error("the second offset did not lock");
  end
  rd(A_STATUS, st0);
  rate_before = model.rate;

  settled_hold = 1;
  steps0 = steps_seen;
  c = vif.cyc + 10;
  master.start = master.start + ps_ticks(500);
  inject_rx(my_sync(seq).build(), c, rx_ts_now(1));
  master.start = master.start - ps_ticks(500);
  timed.delete();
  timed_push(c + k, 1, A_CTRL, CTRL_STEP_EN);
  apb_timed();
  wait_cycle(c + 200);
  rate_pi = model.rate;
  if (rate_pi == rate_before) bench_error("the PI update leaves the rate as it was");

  rd(A_STATUS, st1);
  outcome = 2;
  if (steps_seen == steps0 && st1[1:0] == SERVO_FREE_RUN && st1[3:2] == st0[3:2] &&
      vif.lock_o === 1'b0) begin
    if ($signed(vif.rate_o) == rate_before) outcome = 0;
    else if ($signed(vif.rate_o) == rate_pi) outcome = 1;
  end
  if (outcome == 2)
    bench_error($sformatf(
                "SERVO_EN cleared %0d cycles after the beat in %s: %0d steps, STATUS 0x%02x before 0x%02x, lock_o %0b, rate_o %0d, rate before %0d, PI rate %0d",
                k,
                state_name,
                steps_seen - steps0,
                st1,
                st0,
                vif.lock_o,
                $signed(vif.rate_o),
                rate_before,
                rate_pi
                ));
  if (outcome == 0) begin
    model.rate = rate_before;
    model.last.rate = RATE_W'(rate_before);
  end
  settled_hold = 0;
  if (outcome != 2) readback();
endtask

task servo_en_pi_sweep(bit locked);
  int outcome[$];
  for (int k = 0; k <= 96; k++) begin
    int o;
    servo_en_pi_run(locked, k, o);
    outcome.push_back(o);
  end
  $display(
      "INFO %s SERVO_EN cleared 0 to 96 cycles after the Sync, outcomes (0 rate kept, 1 PI update, 2 neither):%s",
      test_name, list_str(outcome));
  check_one_change("SERVO_EN cleared around a PI update", outcome, 0);
  if (outcome[$] != 1) bench_error("the PI update never came before the clear");
endtask

// FAR START AT ITS LIMITS
// With the servo enabled in FREE_RUN, a far ms steps the PHC by
// -(ds x 10^9 + t2.ns - t1.ns) ns, ds modulo 2^48. Syncs whose t1 is 2,
// -2, 1,000, -1,000, 2^47 and -(2^47 - 3) seconds from t2. The
// bench's image checks the stepped time on the bus.
task far_sync(longint sec_delta, logic [29:0] t1_ns);
  mfh_ts_rx_ts_t ts;
  mfh_ts_stamp_t t2;
  int steps0;
  ts.valid = 1'b1;
  ts.phase = 8'($urandom());
  ts.stamp = vif.time_bus_o.stamp;
  t2 = local_stamp(ts.stamp, ts.phase, -longint'(cfg.rx_latency), cfg.inc_nominal);
  steps0 = steps_seen;
  inject_rx(sync_msg(master.port, master.domain, 16'($urandom()), 0, t2.sec - 48'(sec_delta),
                     {2'b0, t1_ns}, 0).build(), vif.cyc + 2, ts);
  wait_rx_idle();
  if (steps_seen != steps0 + 1)
    bench_error($sformatf("far ms of %0d s gave %0d steps", sec_delta, steps_seen - steps0));
  expect_status_bit(0, 0, "STATE[0] after a far start");
  expect_status_bit(1, 0, "STATE[1] after a far start");
  readback();
endtask

task t_far_start_limits();
  err_start(0, CTRL_SERVO_EN | CTRL_STEP_EN);
  start_monitors();
  far_sync(2, 30'd999_999_999);
  far_sync(-2, 30'd0);
  far_sync(1000, 30'd123);
  far_sync(-1000, 30'd999_999_000);
  far_sync(64'sd1 <<< 47, 30'd5);
  far_sync(-((64'sd1 <<< 47) - 3), 30'd7);
  expect_cnt(CNT_FAR_SAMPLE, 6);
  expect_cnt(CNT_SERVO_STEP, 6);
endtask

// DISPATCH
task run_probe_test(string name);
  if (name.substr(0, 12) == "ts_random_mix") begin
    max_cycles = 2_000_000;
    t_random_mix();
    return;
  end
  case (name)
    "ts_step_count_cycle": begin
      max_cycles = 600_000;
      t_step_count_cycle();
    end
    "ts_reset_phases": begin
      max_cycles = 600_000;
      t_reset_phases();
    end
    "ts_gain_change_locked": begin
      max_cycles = 1_500_000;
      t_gain_change_locked();
    end
    "ts_dreq_timer": begin
      max_cycles = 200_000;
      t_dreq_timer();
    end
    "ts_sample_limits": begin
      max_cycles = 200_000;
      t_sample_limits();
    end
    "ts_epoch_discard_pair": begin
      max_cycles = 400_000;
      t_epoch_discard_pair();
    end
    "ts_same_cycle_timeout_sample": begin
      max_cycles = 800_000;
      t_same_cycle_timeout_sample();
    end
    "ts_pd_restart_run": begin
      max_cycles = 900_000;
      t_pd_restart_run();
    end
    "ts_pair_gap": begin
      max_cycles = 200_000;
      t_pair_gap();
    end
    "ts_exact_resp_dreq": begin
      max_cycles = 200_000;
      t_exact_resp_dreq();
    end
    "ts_exact_report_resp": t_exact_report_resp();
    "ts_dreq_replaced": begin
      max_cycles = 100_000;
      t_dreq_replaced();
    end
    "ts_sample_cmd_cycle": begin
      max_cycles = 100_000;
      t_sample_cmd_cycle();
    end
    "ts_stamp_limits": begin
      max_cycles = 100_000;
      t_stamp_limits();
    end
    "ts_same_cycle_step_en": begin
      max_cycles = 600_000;
      t_same_cycle_step_en();
    end
    "ts_same_cycle_servo_en_acquire": begin
      max_cycles = 1_500_000;
      servo_en_pi_sweep(0);
    end
    "ts_same_cycle_servo_en_locked": begin
      max_cycles = 1_500_000;
      servo_en_pi_sweep(1);
    end
    "ts_far_start_limits": begin
      max_cycles = 100_000;
      t_far_start_limits();
    end
    "ts_adjust_limits": begin
      max_cycles = 100_000;
      t_adjust_limits();
    end
    default: bench_error($sformatf("no test named %s", name));
  endcase
endtask
