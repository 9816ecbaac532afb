// ERROR, COUNTER, MERGE, REGISTER AND RESET TESTS
// Each test keeps its own expectations beside the reference model's, which
// finish_test compares with every counter.

`define TS_ERR_DISPATCH(name) run_err_test(name);

localparam logic [79:0] OTHER_PORT = 80'h00_1B_19_FF_FE_00_00_02_00_01;
localparam int unsigned IRQ_NEW_SAMPLE = 1;
localparam int unsigned IRQ_STATE_CHANGE = 2;
localparam int unsigned IRQ_STEP = 4;
localparam int unsigned IRQ_ERROR = 8;

// COMMON STEPS

// Reset and programming with the master silent, the PHC near the master
task err_start(bit two_step = 0, logic [31:0] ctrl = CTRL_DREQ_EN, int dreq_interval = 4096);
  master.ppb = 0;
  master.two_step = two_step;
  master.noise_ticks = 0;
  master.start = wide_t'(10) * TICKS_SEC + ns_ticks(123_456_789);
  link_ms = ns_ticks(500) + ps_ticks(317);
  link_sm = link_ms;
  rx_other_pct = 0;
  eg_load_pct = 0;
  tready_pct = 100;
  apply_reset();
  program_core(dreq_interval);
  set_phc_near_master(ns_ticks(700));
  wr(A_CTRL, ctrl);
endtask

// The master's time now, as a wire timestamp
function void master_now(output logic [47:0] sec, output logic [31:0] ns);
  longint frac16;
  master.split(master.time_at(tau(vif.cyc)), sec, ns, frac16);
endfunction

// Stamp the MAC latches now, with a phase
function mfh_ts_rx_ts_t rx_ts_now(bit valid = 1);
  mfh_ts_rx_ts_t t;
  t.valid = valid;
  t.phase = 8'($urandom());
  t.stamp = vif.time_bus_o.stamp;
  return t;
endfunction

// Queues a hand-made frame for the tap, behind any frame already queued
function void queue_rx(ts_frame f, bit ts_valid = 1, bit bad = 0);
  rx_item it;
  it = new();
  it.f = f;
  it.f.bad = bad;
  it.rx_ts = rx_ts_now(ts_valid);
  it.deliver = vif.cyc;
  rx_ready.push_back(it);
endfunction

// Sends it and waits until the core has acted on it
task send_rx(ts_frame f, bit ts_valid = 1, bit bad = 0);
  queue_rx(f, ts_valid, bad);
  wait_rx_idle();
endtask

task wait_rx_idle();
  while (rx_ready.size() > 0 || rx_cur != null) @(negedge vif.clk);
  wait_cycles(SETTLE);
endtask

function ptp_msg my_sync(logic [15:0] seq, bit two_step = 0);
  logic [47:0] sec;
  logic [31:0] ns;
  master_now(sec, ns);
  return sync_msg(master.port, master.domain, seq, two_step, sec, ns, 64'sd0);
endfunction

function ptp_msg my_follow_up(logic [15:0] seq);
  logic [47:0] sec;
  logic [31:0] ns;
  master_now(sec, ns);
  return follow_up_msg(master.port, master.domain, seq, sec, ns, 64'sd0);
endfunction

function ptp_msg my_delay_resp(logic [15:0] seq);
  logic [47:0] sec;
  logic [31:0] ns;
  master_now(sec, ns);
  return delay_resp_msg(master.port, master.domain, seq, sec, ns, 64'sd0, cfg.own_port);
endfunction

// Reads one counter against the test's own count
task expect_cnt(mfh_ts_cnt_e c, longint unsigned want, string why = "");
  logic [31:0] v;
  rd(A_COUNTER + 4 * c, v);
  if (v !== 32'(want))
    bench_error(
        $sformatf(
        "%s reads %0d, the test expects %0d%s", c.name(), v, want, why == "" ? "" : {" (", why, ")"}
        ));
endtask

task expect_reg(int unsigned addr, logic [31:0] want, string what);
  logic [31:0] v;
  rd(addr, v);
  if (v !== want) bench_error($sformatf("%s reads 0x%08x, expected 0x%08x", what, v, want));
endtask

task expect_status_bit(int bit_index, bit want, string what);
  logic [31:0] v;
  rd(A_STATUS, v);
  if (v[bit_index] !== want)
    bench_error($sformatf("STATUS.%s reads %0b, expected %0b", what, v[bit_index], want));
endtask

// Waits for the next Delay_Req to leave and returns its MAC model item
task wait_dreq(output tx_item it, input int give_up = 20000);
  int n;
  int start;
  n = dreq_senstamps_before;
  start = vif.cyc;
  while (dreq_senstamps_before == n && vif.cyc - start < give_up) @(negedge vif.clk);
  if (dreq_senstamps_before == n) begin
    bench_error("no Delay_Req left");
    it = null;
    return;
  end
  it = tx_pending[$];
endtask

// Waits until the master has answered every Delay_Req and the tap is idle
task wait_exchange_done(int give_up = 20000);
  int start;
  start = vif.cyc;
  while ((tx_pending.size() > 0 || rx_line.size() > 0 || rx_ready.size() > 0 || rx_cur != null) &&
         vif.cyc - start < give_up)
    @(negedge vif.clk);
  wait_cycles(SETTLE);
endtask

// PPS AGAINST THE TIME BUS
// pps_o is high for PPS_WIDTH cycles from each cycle whose seconds differ
// from the cycle before when that cycle took no step.
int pps_checked;
int pps_pulses;
bit pps_on;

task pps_monitor();
  logic [SEC_W-1:0] last_sec;
  bit have_last;
  longint left;
  have_last = 0;
  left = 0;
  forever begin
    @(posedge vif.clk);
    if (vif.rst_ni !== 1'b1) begin
      have_last = 0;
      left = 0;
      continue;
    end
    if (have_last && vif.time_bus_o.stamp.sec != last_sec && !vif.time_bus_o.step) begin
      left = longint'(cfg.pps_width);
      if (left > 0) pps_pulses++;
    end
    if (pps_on && have_last) begin
      pps_checked++;
      if (vif.pps_o !== (left > 0))
        bench_error($sformatf(
                    "pps_o %0b, expected %0b (PPS_WIDTH %0d)", vif.pps_o, left > 0, cfg.pps_width));
    end
    if (left > 0) left--;
    last_sec  = vif.time_bus_o.stamp.sec;
    have_last = 1;
  end
endtask

// MAC TRANSMIT RECORD
// Every beat the MAC takes, with the cycle, for the merge tests
typedef struct {
  int cycle;
  bit dreq;
  bit last;
  bit discard;
  logic [15:0] tag;
} mac_beat_t;

mac_beat_t mac_log[$];
int s_ready_low;  // cycles with s_axis_tready_o low while the MAC is ready and out of reset
int s_offer_cycles;
int eg_first_taken[$];  // cycles in which the merge took an egress first beat
bit eg_in_frame;

task mac_monitor();
  forever begin
    @(posedge vif.clk);
    if (vif.rst_ni !== 1'b1) begin
      eg_in_frame = 0;
      continue;
    end
    if (vif.m_axis_tvalid_o === 1'b1 && vif.m_axis_tready_i === 1'b1)
      mac_log.push_back('{vif.cyc, vif.m_axis_tuser_o.ts_req, vif.m_axis_tlast_o,
                        vif.m_axis_tuser_o.discard, vif.m_axis_tuser_o.tag});
    if (vif.s_axis_tvalid_i === 1'b1) begin
      s_offer_cycles++;
      if (vif.s_axis_tready_o !== 1'b1) s_ready_low++;
    end
    if (vif.s_axis_tvalid_i === 1'b1 && vif.s_axis_tready_o === 1'b1) begin
      if (!eg_in_frame) eg_first_taken.push_back(vif.cyc);
      eg_in_frame = !vif.s_axis_tlast_i;
    end
  end
endtask

// Queues an egress frame of the test, behind the ones queued before
function void eg_push(int bytes, bit discard = 0);
  eg_send(random_frame(bytes), discard);
endfunction

task start_monitors();
  fork
    pps_monitor();
    mac_monitor();
  join_none
endtask

// PHC TIME BY CYCLE
// The image of the reference bench, one cycle after its sampler has updated it
localparam int IMG_RING = 1024;
mfh_ts_time_t img_at[IMG_RING];
logic [EPOCH_W-1:0] epoch_at[IMG_RING];

task img_recorder();
  forever begin
    @(posedge vif.clk);
    #1;
    img_at[(vif.cyc-1)%IMG_RING]   = img;
    epoch_at[(vif.cyc-1)%IMG_RING] = img_epoch;
  end
endtask

// Cycle in which the PHC takes the command written next
task wr_cmd_at(int take_cycle, logic [31:0] cmd, input bit expect_err = 0);
  if (vif.cyc > take_cycle - 3)
    bench_error($sformatf("command for cycle %0d issued too late", take_cycle));
  wait_cycle(take_cycle - 3);
  wr(A_CMD, cmd, expect_err);
  if (!expect_err && (cmd[0] || cmd[1]) && sw_step_cycle != take_cycle)
    bench_error($sformatf("command taken in cycle %0d, planned for %0d", sw_step_cycle, take_cycle
                ));
endtask

task write_step_regs(mfh_ts_step_t v);
  wr(A_STEP_SEC_LO, v.sec[31:0]);
  wr(A_STEP_SEC_HI, {16'h0, v.sec[47:32]});
  wr(A_STEP_NS, {2'b0, v.ns});
  wr(A_STEP_FRAC, v.frac);
endtask

function mfh_ts_step_t time_value(longint sec, longint ns, logic [31:0] frac = 0);
  mfh_ts_step_t v;
  v.set  = 1;
  v.sec  = SEC_W'(sec);
  v.ns   = NS_W'(ns);
  v.frac = frac;
  return v;
endfunction

// Sets the PHC and returns the cycle from which the bus shows the value
task set_phc(longint sec, longint ns, output int from_cycle);
  write_step_regs(time_value(sec, ns));
  wr(A_CMD, CMD_SET);
  from_cycle = sw_step_cycle + 1;
endtask

// Cycles from the cycle showing a PHC value to the first of the next second, rate 0
function int cycles_to_second(longint ns, logic [31:0] frac = 0);
  wide_t left;
  wide_t inc;
  left = (wide_t'(NS_SEC) - wide_t'(ns)) * TICKS_NS - wide_t'({1'b0, frac});
  inc  = wide_t'(cfg.inc_nominal);
  return int'((left + inc - 1) / inc);
endfunction

// RX TAP
// A Sync without a timestamp is counted and not used. Follow_Up and Delay_Resp
// need none. Foreign beats the missing timestamp in the order of checks.
task t_rx_no_ts();
  ptp_msg m;
  err_start(0, 0);
  start_monitors();
  send_rx(my_sync(1).build(), 0);
  expect_cnt(CNT_RX_NO_TS, 1);
  expect_cnt(CNT_SYNC_RX, 0);
  send_rx(my_follow_up(1).build(), 0);
  send_rx(my_delay_resp(0).build(), 0);
  expect_cnt(CNT_RX_NO_TS, 1, "Follow_Up and Delay_Resp need no timestamp");
  expect_cnt(CNT_FOLLOW_UP_UNMATCHED, 1);
  expect_cnt(CNT_DELAY_RESP_UNMATCHED, 1);

  // a two-step Sync without a timestamp leaves nothing awaited
  send_rx(my_sync(2, 1).build(), 0);
  expect_status_bit(6, 0, "AWAIT_FOLLOW_UP");
  send_rx(my_follow_up(2).build(), 1);
  expect_cnt(CNT_RX_NO_TS, 2);
  expect_cnt(CNT_FOLLOW_UP_UNMATCHED, 2);

  // foreign first
  m = my_sync(3);
  m.domain = 8'd25;
  send_rx(m.build(), 0);
  expect_cnt(CNT_RX_FOREIGN, 1);
  expect_cnt(CNT_RX_NO_TS, 2);

  // with a timestamp it is taken
  send_rx(my_sync(4).build(), 1);
  expect_cnt(CNT_SYNC_RX, 1);
  expect_status_bit(5, 1, "MS_VALID");
  expect_reg(A_IRQ_STATUS, IRQ_NEW_SAMPLE | IRQ_STEP | IRQ_ERROR, "IRQ_STATUS");
  readback();
endtask

// Frames marked bad by the MAC, the bad bit first in the order of checks, and
// frames the MAC drops or marks bad just before a Sync
task t_rx_bad();
  ptp_msg m;
  ts_frame f;
  int checked_before;
  err_start(0, 0);
  start_monitors();
  send_rx(my_sync(1).build(), 1, 1);
  expect_cnt(CNT_RX_BAD, 1);
  expect_cnt(CNT_SYNC_RX, 0);
  m = my_sync(2);
  m.version = 4'd1;
  send_rx(m.build(), 1, 1);
  m = my_delay_resp(3);
  m.requesting_port = OTHER_PORT;
  send_rx(m.build(), 1, 1);
  m = my_follow_up(4);
  m.vlan = 1;
  m.length = 100;
  send_rx(m.build(), 1, 1);
  expect_cnt(CNT_RX_BAD, 4);
  expect_cnt(CNT_RX_MALFORMED, 0, "a bad frame is counted once");
  expect_cnt(CNT_RX_FOREIGN, 0, "a bad frame is counted once");

  // frames that are not Sync, Follow_Up or Delay_Resp are not counted
  send_rx(random_frame(300), 1, 1);
  m = my_sync(5);
  m.msg_type = MSG_DELAY_REQ;
  send_rx(m.build(), 1, 1);
  m = my_sync(6);
  m.msg_type = 4'hB;
  send_rx(m.build(), 1, 1);
  expect_cnt(CNT_RX_BAD, 4, "only Sync, Follow_Up and Delay_Resp count");

  // the master's Syncs, each after a frame dropped inside the MAC and one marked bad
  checked_before = ts_rx_checked;
  master.sync_interval = 2048;
  start_master();
  for (int k = 0; k < 12; k++) begin
    rx_item it;
    wide_t  sync_line;
    while (master.next_sync - tau(vif.cyc) > CYC_TICKS * 120) @(negedge vif.clk);
    sync_line = master.next_sync + link_ms;
    it = new();
    m = my_sync(16'(100 + k));
    it.f = m.build();
    it.f.drop = 1;
    it.line = sync_line - ns_ticks(k % 2 ? 40 : 95);
    line_push(it);
    if (k % 3 == 0) begin
      it = new();
      it.f = random_frame(1500, ETYPE_PTP);
      it.f.bad = 1;
      it.line = sync_line - ns_ticks(180);
      line_push(it);
    end
    while (master.syncs_sent <= k) @(negedge vif.clk);
  end
  wait_exchange_done();
  readback();
  if (ts_rx_checked - checked_before < 12)
    bench_error($sformatf(
                "only %0d Sync timestamps checked against the line", ts_rx_checked - checked_before
                ));
endtask

// Malformed frames of every kind, and the limits that are still well formed
task t_rx_malformed();
  ptp_msg m;
  ts_frame f;
  int n;
  err_start(0, 0);
  start_monitors();
  n = 0;
  for (int k = 0; k < 13; k++) begin
    bit ts_ok;
    ts_ok = 1;
    case (k)
      0: begin
        m = my_sync(16'(k));
        m.version = 4'd1;
      end
      1: begin
        m = my_sync(16'(k));
        m.version = 4'd3;
      end
      2: begin
        m = my_sync(16'(k));
        m.msg_length = 16'd45;
      end
      3: begin
        m = my_follow_up(16'(k));
        m.msg_length = 16'd54;
      end
      4: begin
        m = my_delay_resp(16'(k));
        m.msg_length = 16'd44;
      end
      5: begin
        m = my_sync(16'(k));
        m.length = 14 + 43;
      end
      6: begin
        m = my_sync(16'(k));
        m.vlan = 1;
        m.length = 18 + 43;
      end
      7: begin
        m = my_delay_resp(16'(k));
        m.length = 14 + 53;
      end
      8: begin
        m = my_sync(16'(k));
        m.ts_ns = 32'd1_000_000_000;
      end
      9: begin
        m = my_follow_up(16'(k));
        m.ts_ns = 32'hFFFF_FFFF;
      end
      10: begin
        m = my_delay_resp(16'(k));
        m.ts_ns = 32'd1_000_000_005;
      end
      11: begin
        m = my_sync(16'(k));
        m.version = 4'd1;
        m.domain = 8'd99;
      end
      default: begin
        m = my_sync(16'(k));
        m.msg_length = 16'd43;
        ts_ok = 0;
      end
    endcase
    send_rx(m.build(), ts_ok);
    n++;
  end
  expect_cnt(CNT_RX_MALFORMED, n);
  expect_cnt(CNT_RX_FOREIGN, 0, "malformed comes first");
  expect_cnt(CNT_RX_NO_TS, 0, "malformed comes first");
  expect_cnt(CNT_SYNC_RX, 0);

  // well formed at the limits: exactly h + 44 bytes, ns 999,999,999, a tag,
  // and a minor version in the upper half of the version byte
  m = my_sync(16'd40);
  m.length = 14 + 44;
  send_rx(m.build());
  m = my_sync(16'd41);
  m.ts_ns = 32'd999_999_999;
  send_rx(m.build());
  m = my_sync(16'd42);
  m.vlan = 1;
  send_rx(m.build());
  m = my_sync(16'd43);
  f = m.build();
  f.data[0][8*15+:8] = 8'h12;
  send_rx(f);
  expect_cnt(CNT_RX_MALFORMED, n);
  expect_cnt(CNT_SYNC_RX, 4);
  readback();
endtask

// Frames of another domain, master or requester are counted and change nothing
task t_rx_foreign();
  ptp_msg m;
  tx_item it;
  err_start(1, CTRL_DREQ_EN);
  start_monitors();
  m = my_sync(1);
  m.domain = 8'd25;
  send_rx(m.build());
  m = my_sync(2);
  m.source_port = OTHER_PORT;
  send_rx(m.build());
  m = my_sync(3);
  m.source_port = master.port ^ 80'h1;
  send_rx(m.build(), 0);
  m = my_follow_up(4);
  m.source_port = master.port ^ (80'h1 << 40);
  send_rx(m.build());
  m = my_delay_resp(5);
  m.source_port = OTHER_PORT;
  send_rx(m.build());
  m = my_delay_resp(6);
  m.requesting_port = cfg.own_port ^ 80'h100;
  send_rx(m.build());
  expect_cnt(CNT_RX_FOREIGN, 6);
  expect_cnt(CNT_RX_NO_TS, 0, "foreign comes first");
  expect_cnt(CNT_SYNC_RX, 0);

  // a two-step Sync stays awaited through a foreign Follow_Up
  send_rx(my_sync(7, 1).build());
  m = my_follow_up(7);
  m.source_port = OTHER_PORT;
  send_rx(m.build());
  expect_status_bit(6, 1, "AWAIT_FOLLOW_UP");
  send_rx(my_follow_up(7).build());
  expect_cnt(CNT_FOLLOW_UP_RX, 1);
  expect_cnt(CNT_RX_FOREIGN, 7);

  // a Delay_Req stays outstanding through a Delay_Resp for another port
  lose_next_link = 1;
  wait_dreq(it);
  wait_cycles(TX_TO_REF + TX_REPORT + SETTLE);
  m = my_delay_resp(model.dreq_seq);
  m.requesting_port = OTHER_PORT;
  send_rx(m.build());
  expect_status_bit(7, 1, "DREQ_OUTSTANDING");
  send_rx(my_delay_resp(model.dreq_seq).build());
  expect_cnt(CNT_DELAY_RESP_RX, 1);
  expect_cnt(CNT_RX_FOREIGN, 8);
  expect_status_bit(7, 0, "DREQ_OUTSTANDING");
  readback();
endtask

// EXCHANGE
// A two-step Sync replaced before its Follow_Up, Follow_Ups that match
// nothing, one with another sequenceId that ends the wait, and the sum of
// both corrections
task t_sync_replaced();
  ptp_msg m;
  err_start(1, 0);
  start_monitors();
  m = my_sync(10, 1);
  m.correction = 64'sd123_456;
  send_rx(m.build());
  expect_status_bit(6, 1, "AWAIT_FOLLOW_UP");
  m = my_sync(11, 1);
  m.correction = -64'sd70_000;
  send_rx(m.build());
  expect_cnt(CNT_SYNC_DISCARDED, 1);
  expect_cnt(CNT_SYNC_RX, 2);
  expect_status_bit(6, 1, "AWAIT_FOLLOW_UP");
  m = my_follow_up(11);
  m.correction = 64'sd5_000_000;
  send_rx(m.build());
  expect_cnt(CNT_FOLLOW_UP_RX, 1);
  expect_status_bit(6, 0, "AWAIT_FOLLOW_UP");
  readback();

  // none awaited: counted, nothing changes
  send_rx(my_follow_up(11).build());
  expect_cnt(CNT_FOLLOW_UP_UNMATCHED, 1, "a second Follow_Up");
  expect_cnt(CNT_SYNC_DISCARDED, 1);

  // another sequenceId while one is awaited ends the wait
  send_rx(my_sync(12, 1).build());
  send_rx(my_follow_up(13).build());
  expect_cnt(CNT_FOLLOW_UP_UNMATCHED, 2, "another sequenceId");
  expect_cnt(CNT_SYNC_DISCARDED, 2, "the held Sync of a Follow_Up with another sequenceId");
  expect_status_bit(6, 0, "AWAIT_FOLLOW_UP");
  send_rx(my_follow_up(12).build());
  expect_cnt(CNT_FOLLOW_UP_UNMATCHED, 3, "the held Sync was discarded");
  expect_cnt(CNT_FOLLOW_UP_RX, 1);

  // a one-step Sync also replaces an awaited one
  send_rx(my_sync(14, 1).build());
  send_rx(my_sync(15, 0).build());
  expect_cnt(CNT_SYNC_DISCARDED, 3);
  expect_status_bit(6, 0, "AWAIT_FOLLOW_UP");
  send_rx(my_follow_up(14).build());
  expect_cnt(CNT_FOLLOW_UP_UNMATCHED, 4);
  expect_cnt(CNT_FOLLOW_UP_RX, 1);
  readback();
endtask

// Injects a TX timestamp report with any tag
task send_report(logic [15:0] tag);
  tx_item it;
  it = new();
  it.seq = tag;
  it.ref_cycle = -1;
  it.report_cycle = vif.cyc + 2;
  it.report.tag = tag;
  it.report.phase = 8'($urandom());
  it.report.stamp = vif.time_bus_o.stamp;
  tx_pending.push_back(it);
  wait_cycles(4 + SETTLE);
endtask

// Delay_Resp unmatched, duplicated and late, reports stale and missing, and
// Delay_Reqs lost by the MAC or the link
task t_delay_resp_errors();
  tx_item it;
  logic [15:0] seq;
  err_start(0, CTRL_DREQ_EN);
  start_monitors();
  start_master();
  wait_dreq(it);
  wait_exchange_done();
  expect_cnt(CNT_DELAY_RESP_RX, 1);

  // a copy of the answered Delay_Resp
  send_rx(my_delay_resp(it.seq).build());
  expect_cnt(CNT_DELAY_RESP_UNMATCHED, 1, "duplicate");

  // another sequenceId while one is outstanding
  wait_dreq(it);
  send_rx(my_delay_resp(it.seq + 5).build());
  expect_status_bit(7, 1, "DREQ_OUTSTANDING");
  wait_exchange_done();
  expect_cnt(CNT_DELAY_RESP_UNMATCHED, 2);
  expect_cnt(CNT_DELAY_RESP_RX, 2);

  // the link loses one: timeout at the next, then its late answer and report
  lose_next_link = 1;
  wait_dreq(it);
  seq = it.seq;
  wait_dreq(it);
  expect_cnt(CNT_DELAY_RESP_TIMEOUT, 1);
  send_rx(my_delay_resp(seq).build());
  send_report(seq);
  expect_cnt(CNT_DELAY_RESP_UNMATCHED, 3, "answer to a timed-out Delay_Req");
  expect_cnt(CNT_TX_REPORT_STALE, 1, "report of a timed-out Delay_Req");
  wait_exchange_done();

  // the report is lost but the Delay_Req reached the master
  wait_dreq(it);
  it.lose_report = 1;
  wait_exchange_done();
  expect_cnt(CNT_TX_REPORT_MISSING, 1);

  // the report comes after the Delay_Resp
  wait_dreq(it);
  it.report_cycle = it.report_cycle + 2500;
  wait_exchange_done();
  expect_cnt(CNT_TX_REPORT_MISSING, 2);
  expect_cnt(CNT_TX_REPORT_STALE, 2, "report after its Delay_Resp");

  // a second report for a Delay_Req that has its t3
  wait_dreq(it);
  wait_cycles(TX_TO_REF + TX_REPORT + 4);
  send_report(it.seq);
  expect_cnt(CNT_TX_REPORT_STALE, 3, "second report");
  wait_exchange_done();

  // the MAC loses the Delay_Req: no report, no answer
  lose_next_report = 1;
  wait_dreq(it);
  wait_dreq(it);
  expect_cnt(CNT_DELAY_RESP_TIMEOUT, 2);
  wait_exchange_done();
  readback();
  expect_reg(A_IRQ_STATUS, IRQ_NEW_SAMPLE | IRQ_STEP | IRQ_ERROR, "IRQ_STATUS");
endtask

// A discarded egress frame just before each Delay_Req: only the Delay_Req is
// reported, and its t3 is checked against the line
task t_discard_before_dreq();
  tx_item it;
  int d1;
  int tx_before;
  int seen;
  err_start(0, CTRL_DREQ_EN);
  start_monitors();
  eg_gap_pct = 0;
  start_master();
  wait_dreq(it);
  d1 = mac_log[$].cycle;
  tx_before = ts_tx_checked;
  for (int k = 1; k <= 6; k++) begin
    int due;
    due = d1 + k * 4096;
    wait_cycle(due - 60);
    // short discarded frames around the instant the Delay_Req becomes due
    for (int n = 0; n < 40; n++) eg_push($urandom_range(60, 200), 1);
    wait_dreq(it);
  end
  wait_exchange_done();
  seen = 0;
  foreach (mac_log[i]) begin
    if (!mac_log[i].dreq || i == 0 || mac_log[i].cycle < d1 + 4000) continue;
    seen++;
    if (!(mac_log[i-1].last && mac_log[i-1].discard && !mac_log[i-1].dreq))
      bench_error($sformatf("Delay_Req %0d does not follow a discarded frame", mac_log[i].tag));
  end
  if (seen != 6) bench_error($sformatf("%0d Delay_Reqs after discarded frames, expected 6", seen));
  if (ts_tx_checked - tx_before < 6)
    bench_error($sformatf("only %0d t3 checked against the line", ts_tx_checked - tx_before));
  expect_cnt(CNT_DELAY_RESP_RX, 7);
  readback();
endtask

// Steps during an exchange: a Follow_Up awaited, a Delay_Req with its t3, and
// a Sync latched before a step and delivered after it. Hand-made frames keep
// every other exchange closed.
task t_epoch_discard();
  tx_item it;
  mfh_ts_rx_ts_t old_ts;
  err_start(1, 0);
  start_monitors();

  // Follow_Up awaited across an ADJUST
  send_rx(my_sync(16'd1).build());
  send_rx(my_sync(16'd2, 1).build());
  expect_status_bit(5, 1, "MS_VALID");
  write_step_regs(step_of_units(wide_t'(100) <<< 32));
  wr(A_CMD, CMD_ADJUST);
  expect_status_bit(5, 0, "MS_VALID");
  expect_status_bit(6, 1, "AWAIT_FOLLOW_UP");
  send_rx(my_follow_up(16'd2).build());
  expect_cnt(CNT_EPOCH_DISCARD, 1, "Follow_Up of a Sync before the step");
  expect_cnt(CNT_FOLLOW_UP_RX, 0);
  expect_status_bit(6, 0, "AWAIT_FOLLOW_UP");

  // Delay_Req with its t3 across an ADJUST
  wr(A_CTRL, CTRL_DREQ_EN);
  lose_next_link = 1;
  send_rx(my_sync(16'd3).build());
  wait_dreq(it);
  while (!model.dreq_has_t3) @(negedge vif.clk);
  wait_cycles(SETTLE);
  write_step_regs(step_of_units(-(wide_t'(100) <<< 32)));
  wr(A_CMD, CMD_ADJUST);
  wr(A_CTRL, 0);
  expect_status_bit(7, 1, "DREQ_OUTSTANDING");
  send_rx(my_delay_resp(it.seq).build());
  expect_cnt(CNT_EPOCH_DISCARD, 2, "Delay_Resp of a Delay_Req before the step");
  expect_cnt(CNT_DELAY_RESP_RX, 0);
  expect_status_bit(7, 0, "DREQ_OUTSTANDING");

  // a Sync latched before a SET and delivered after it
  old_ts = rx_ts_now(1);
  write_step_regs(time_value(20, 5000));
  wr(A_CMD, CMD_SET);
  begin
    rx_item ri;
    ri = new();
    ri.f = my_sync(16'd900).build();
    ri.rx_ts = old_ts;
    ri.deliver = vif.cyc;
    rx_ready.push_back(ri);
  end
  wait_rx_idle();
  expect_cnt(CNT_EPOCH_DISCARD, 3, "Sync latched before the step");
  expect_cnt(CNT_SYNC_RX, 3);
  readback();
endtask

// Sync timeout once per silence, HOLDOVER from a locked servo, and no
// timeout with SYNC_TIMEOUT at 0
task t_sync_timeout();
  int last;
  logic [31:0] v;
  err_start(0, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN);
  start_monitors();
  start_master();
  run_syncs(40, 0);
  if (model.state != SERVO_LOCKED) bench_error("not LOCKED before the Syncs stop");
  master.sending = 0;
  while (rx_line.size() > 0 || rx_ready.size() > 0 || rx_cur != null) @(negedge vif.clk);
  last = sync_cycles[$];
  wait_cycle(last + 3 * 4096 - 30);
  expect_cnt(CNT_SYNC_TIMEOUT, 0, "before the timeout");
  rd(A_STATUS, v);
  if (v[1:0] != SERVO_LOCKED) bench_error("left LOCKED before the timeout");
  wait_cycle(last + 3 * 4096 + 100);
  expect_cnt(CNT_SYNC_TIMEOUT, 1);
  rd(A_STATUS, v);
  if (v[1:0] != SERVO_HOLDOVER) bench_error($sformatf("state %0d after the timeout", v[1:0]));
  if ($signed(vif.rate_o) != model.integral)
    bench_error($sformatf(
                "rate_o %0d in HOLDOVER, integral %0d", $signed(vif.rate_o), model.integral));
  wait_cycles(3 * 3 * 4096);
  expect_cnt(CNT_SYNC_TIMEOUT, 1, "one timeout per silence");

  // Syncs again: HOLDOVER goes through ACQUIRE
  start_master();
  run_syncs(master.syncs_sent + 12, 1);

  // off
  wr(A_SYNC_TIMEOUT, 0);
  master.sending = 0;
  wait_cycles(4 * 3 * 4096);
  expect_cnt(CNT_SYNC_TIMEOUT, 1, "SYNC_TIMEOUT 0");
endtask

// Path delay outliers, a restart after PD_RESTART in a row, and no restart
// with PD_RESTART 0, in software mode so the link change moves nothing else
task t_pd_outliers();
  err_start(0, CTRL_DREQ_EN);
  start_monitors();
  wr(A_PD_OUTLIER, 32'd100 * 65536);
  wr(A_PD_RESTART, 32'd3);
  start_master();
  run_syncs(8, 1);
  link_ms = link_ms + ns_ticks(2000);
  link_sm = link_sm + ns_ticks(2000);
  run_syncs(master.syncs_sent + 8, 1);
  if (model.counters[CNT_PD_RESTART] < 1) bench_error("the stimulus gave no restart");
  if (model.counters[CNT_PD_OUTLIER] < 3) bench_error("the stimulus gave under 3 outliers");
  wr(A_PD_RESTART, 32'd0);
  link_ms = link_ms - ns_ticks(1500);
  link_sm = link_sm - ns_ticks(1500);
  run_syncs(master.syncs_sent + 8, 1);
  wait_exchange_done();
  expect_cnt(CNT_PD_RESTART, model.counters[CNT_PD_RESTART]);
endtask

// Offsets over STEP_THRESH with STEP_EN clear are clamped, and the PI meets
// its rate clamp, also after RATE_LIMIT is lowered
task t_offset_rate_clamp();
  longint unsigned steps;
  err_start(0, CTRL_SERVO_EN | CTRL_DREQ_EN);
  start_monitors();
  start_master();
  run_syncs(30, 0);
  steps = model.counters[CNT_SERVO_STEP];
  master.start = master.start + ns_ticks(3000);
  run_syncs(master.syncs_sent + 6, 1);
  if (model.counters[CNT_OFFSET_CLAMP] == 0) bench_error("the stimulus gave no clamped offset");
  if (model.counters[CNT_SERVO_STEP] != steps) bench_error("a step with STEP_EN clear");
  if ($signed(vif.rate_o) != model.lim() && $signed(vif.rate_o) != -model.lim())
    bench_error($sformatf("rate_o %0d away from the clamp", $signed(vif.rate_o)));
  wr(A_RATE_LIMIT, 32'd2000);
  run_syncs(master.syncs_sent + 6, 1);
  if ($signed(vif.rate_o) > 2000 || $signed(vif.rate_o) < -2000)
    bench_error($sformatf("rate_o %0d past RATE_LIMIT 2000", $signed(vif.rate_o)));
  wait_exchange_done();
  expect_cnt(CNT_RATE_CLAMP, model.counters[CNT_RATE_CLAMP]);
  expect_cnt(CNT_OFFSET_CLAMP, model.counters[CNT_OFFSET_CLAMP]);
endtask

// SOFTWARE AND SERVO STEPS IN ONE CYCLE
// One run from reset with hand-made frames at fixed cycles: a Sync, the
// Delay_Resp the master gives to the first Delay_Req, and a Sync whose offset
// makes the servo step. With adjust_at >= 0 an ADJUST is taken in that
// cycle. Returns the cycle in which the PHC took the servo's step, or -1.
int step_run_base;

task step_run(int adjust_at, bit drop_expected, output int servo_cycle, output int sync_cycle);
  tx_item it;
  err_start(0, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN);
  step_run_base  = vif.cyc;
  master.sending = 0;
  wait_cycle(step_run_base + 100);
  queue_rx(my_sync(16'd1).build());
  wait_dreq(it);
  wait_exchange_done();
  if (!model.pd_valid) bench_error("no path delay before the stepping Sync");
  write_step_regs(step_of_units(wide_t'(5000) <<< 32));
  wait_cycle(step_run_base + 6000);
  sync_cycle = vif.cyc;
  queue_rx(my_sync(16'd2).build());
  servo_cycle = -1;
  fork
    begin
      if (step_probe.size() > 0) timed_step_run(adjust_at, sync_cycle);
      else if (adjust_at >= 0) wr_cmd_at(sync_cycle + adjust_at, CMD_ADJUST);
    end
    begin
      for (int n = 0; n < 400; n++) begin
        @(posedge vif.clk);
        #1;
        if (vif.time_bus_o.step && vif.cyc - 1 == sw_step_cycle && drop_expected)
          model.step_dropped(vif.cyc - 1);
        if (vif.time_bus_o.step && vif.cyc - 1 != sw_step_cycle && servo_cycle < 0)
          servo_cycle = vif.cyc - 1;
        // a sample the servo dropped for its epoch makes no step the model can see
        if (n == 150 && servo_cycle < 0 && model.steps.size() > 0 && !drop_expected &&
            adjust_at >= 0) begin
          void'(model.steps.pop_front());
          void'(model.step_cycles.pop_front());
          model.epoch = model.epoch - 1;
          model.counters[CNT_EPOCH_DISCARD]++;
        end
      end
    end
  join
  if (servo_cycle >= 0) servo_cycle = servo_cycle - sync_cycle;
endtask

// SET or ADJUST in the cycle the servo steps: software's command acts, the
// servo's step is dropped and counted, and the servo goes on as if it had
// stepped. One cycle either side both steps are taken.
task t_step_dropped();
  int rel;
  int rel_again;
  int sync_cycle;
  logic [31:0] v;
  start_monitors();
  fork
    img_recorder();
  join_none
  step_run(-1, 0, rel, sync_cycle);
  if (rel < 0) begin
    bench_error("the stepping Sync gave no servo step");
    return;
  end
  $display("INFO %s servo step taken %0d cycles after the Sync was queued", test_name, rel);
  expect_cnt(CNT_SERVO_STEP, 1);

  // the same run with an ADJUST in that cycle
  step_run(rel, 1, rel_again, sync_cycle);
  if (rel_again >= 0)
    bench_error($sformatf("servo step taken %0d cycles after the Sync despite the ADJUST", rel_again
                ));
  expect_cnt(CNT_STEP_DROPPED, 1);
  expect_cnt(CNT_SERVO_STEP, 0);
  rd(A_STATUS, v);
  if (v[1:0] != SERVO_ACQUIRE) bench_error($sformatf("state %0d after the dropped step", v[1:0]));
  wait_exchange_done();

  // one cycle late: both taken. One cycle early the servo may finish the
  // sample after the epoch changed and drop it, or step.
  for (int d = -1; d <= 1; d += 2) begin
    step_run(rel + d, 0, rel_again, sync_cycle);
    if (d > 0 || rel_again >= 0) begin
      if (rel_again != rel)
        bench_error($sformatf(
                    "ADJUST %0d cycle(s) off: servo step after %0d cycles, alone after %0d",
                    d,
                    rel_again,
                    rel
                    ));
      expect_cnt(CNT_SERVO_STEP, 1);
      expect_cnt(CNT_EPOCH_DISCARD, 0);
    end else begin
      $display("INFO %s ADJUST one cycle before the servo's step: the sample was dropped",
               test_name);
      expect_cnt(CNT_SERVO_STEP, 0);
      expect_cnt(CNT_EPOCH_DISCARD, 1, "the stepping sample finished after the ADJUST");
    end
    expect_cnt(CNT_STEP_DROPPED, 0);
    wait_exchange_done();
  end
endtask

// PPS, STEPS AND SNAPSHOTS AT A SECOND
task t_pps_rollover();
  int from;
  int roll;
  int w;
  int pulses;
  logic [31:0] v;
  err_start(0, 0);
  start_monitors();
  fork
    img_recorder();
  join_none
  pps_on = 1;

  // a pulse from the first cycle of a second reached by counting
  wr(A_PPS_WIDTH, 10);
  set_phc(5, 999_999_000, from);
  roll = from + cycles_to_second(999_999_000);
  wait_cycle(roll + 40);
  if (pps_pulses != 1) bench_error($sformatf("%0d PPS pulses at the first rollover", pps_pulses));

  // a step taken in the cycle whose count would roll over starts no pulse
  set_phc(6, 999_999_000, from);
  roll = from + cycles_to_second(999_999_000);
  write_step_regs(step_of_units(wide_t'(1) <<< 32));
  wr_cmd_at(roll - 1, CMD_ADJUST);
  wait_cycle(roll + 40);
  if (pps_pulses != 1) bench_error("a step across a second started a pulse");

  // a step neither starts nor ends a pulse
  wr(A_PPS_WIDTH, 100);
  set_phc(7, 999_999_500, from);
  roll = from + cycles_to_second(999_999_500);
  write_step_regs(step_of_units(wide_t'(10) <<< 32));
  wr_cmd_at(roll + 30, CMD_ADJUST);
  wait_cycle(roll + 160);
  if (pps_pulses != 2) bench_error($sformatf("%0d PPS pulses after a step inside one", pps_pulses));

  // a new second during a pulse starts the count again
  wr(A_PPS_WIDTH, 400);
  set_phc(8, 999_999_500, from);
  roll = from + cycles_to_second(999_999_500);
  wait_cycle(roll + 20);
  set_phc(8, 999_999_600, from);
  wait_cycle(from + cycles_to_second(999_999_600) + 450);
  if (pps_pulses != 4)
    bench_error($sformatf("%0d PPS pulses after a second inside one", pps_pulses));

  // off
  wr(A_PPS_WIDTH, 0);
  set_phc(9, 999_999_800, from);
  wait_cycle(from + cycles_to_second(999_999_800) + 20);
  if (pps_pulses != 4) bench_error("a pulse with PPS_WIDTH 0");

  // SNAPSHOT in the cycle a SET is taken holds the time before it
  write_step_regs(time_value(30, 1000));
  wait_cycles(2);
  w = vif.cyc + 6;
  wr_cmd_at(w, CMD_SET | CMD_SNAPSHOT);
  wait_cycles(4);
  check_snapshot(img_at[w%IMG_RING], epoch_at[w%IMG_RING], "SNAPSHOT with SET");
  if (pps_checked < 1000) bench_error($sformatf("pps_o checked in only %0d cycles", pps_checked));
endtask

task check_snapshot(mfh_ts_time_t want, logic [EPOCH_W-1:0] epoch, string what);
  expect_reg(A_SNAP_SEC_LO, want.sec[31:0], {what, ": SNAP_SEC_LO"});
  expect_reg(A_SNAP_SEC_LO + 4, {14'h0, epoch, want.sec[47:32]}, {what, ": SNAP_SEC_HI"});
  expect_reg(A_SNAP_SEC_LO + 8, {2'b0, want.ns}, {what, ": SNAP_NS"});
  expect_reg(A_SNAP_SEC_LO + 12, want.frac, {what, ": SNAP_FRAC"});
endtask

// A snapshot read across a rollover is one time, and it holds until the next
task t_snapshot_atomic();
  int from;
  int w;
  mfh_ts_time_t want;
  logic [EPOCH_W-1:0] epoch;
  logic [31:0] v[4];
  err_start(0, 0);
  start_monitors();
  fork
    img_recorder();
  join_none
  wr(A_RATE, 32'd671_089);
  set_phc(11, 999_999_880, from);
  w = vif.cyc + 4;
  wr_cmd_at(w, CMD_SNAPSHOT);
  wait_cycles(2);
  want  = img_at[w%IMG_RING];
  epoch = epoch_at[w%IMG_RING];
  // the second rolls over between these reads
  rd(A_SNAP_SEC_LO, v[0]);
  wait_cycles(40);
  rd(A_SNAP_SEC_LO + 4, v[1]);
  rd(A_SNAP_SEC_LO + 8, v[2]);
  rd(A_SNAP_SEC_LO + 12, v[3]);
  if (v[0] !== want.sec[31:0] || v[1] !== {14'h0, epoch, want.sec[47:32]} ||
      v[2] !== {2'b0, want.ns} || v[3] !== want.frac)
    bench_error($sformatf(
                "snapshot reads %0d.%09d+%08x epoch %0d, T(w + 1) is %0d.%09d+%08x epoch %0d",
                v[0],
                v[2],
                v[3],
                v[1][17:16],
                want.sec,
                want.ns,
                want.frac,
                epoch
                ));
  if (vif.time_bus_o.stamp.sec == want.sec) bench_error("no rollover between the reads");
  wait_cycles(500);
  check_snapshot(want, epoch, "snapshot 500 cycles on");
  w = vif.cyc + 4;
  wr_cmd_at(w, CMD_SNAPSHOT);
  wait_cycles(2);
  check_snapshot(img_at[w%IMG_RING], epoch_at[w%IMG_RING], "second snapshot");
endtask

// The sample registers hold the copy until the next SAMPLE
task t_sample_freeze();
  logic [31:0] held[26];
  logic [31:0] v;
  int n;
  err_start(0, CTRL_DREQ_EN);
  start_monitors();
  start_master();
  run_syncs(4, 1);
  for (int a = 0; a < 26; a++) rd(A_T1 + 4 * a, held[a]);
  n = model.sample_count;
  while (model.sample_count < n + 4) @(negedge vif.clk);
  wait_cycles(SETTLE);
  for (int a = 0; a < 26; a++) begin
    rd(A_T1 + 4 * a, v);
    if (v !== held[a])
      bench_error($sformatf(
                  "sample register 0x%03x changed without SAMPLE: 0x%08x to 0x%08x",
                  A_T1 + 4 * a,
                  held[a],
                  v
                  ));
  end
  readback();
endtask

// SAMPLE QUEUE
// Five one-step Syncs on five cycles: one sample is processed, two wait and
// two are dropped. The Syncs' timestamps and times are equal, so the
// samples the servo drops leave the last sample as it would be otherwise.
task t_sample_overrun();
  ts_frame f;
  mfh_ts_rx_ts_t ts;
  err_start(0, 0);
  start_monitors();
  f  = my_sync(16'd50).build();
  ts = rx_ts_now(1);
  for (int k = 0; k < 5; k++) begin
    rx_item it;
    it = new();
    it.f = f;
    it.rx_ts = ts;
    it.deliver = vif.cyc;
    rx_ready.push_back(it);
  end
  wait_rx_idle();
  model.counters[CNT_SAMPLE_OVERRUN] += 2;
  expect_cnt(CNT_SYNC_RX, 5);
  expect_cnt(CNT_SAMPLE_OVERRUN, 2);
  readback();
endtask

// TRANSMIT MERGE
// Position of each Delay_Req in the MAC stream: the egress beats before it
// since the cycle from, and the beats around it
function int dreq_index_from(int from);
  foreach (mac_log[i]) if (mac_log[i].dreq && mac_log[i].cycle >= from) return i;
  return -1;
endfunction

// The egress stream under random backpressure, frames up to 9,000 bytes with
// the discard bit, gaps, and Delay_Reqs every 1,000 cycles
task t_merge_backpressure();
  int dreqs;
  err_start(0, CTRL_DREQ_EN, 1000);
  start_monitors();
  eg_gap_pct = 10;
  tready_pct = 55;
  master.sync_interval = 4096;
  start_master();
  while (vif.cyc < 70000) begin
    if (eg_queue.size() < 4) begin
      int r;
      r = $urandom_range(99);
      eg_push(r < 10 ? 9000 : r < 40 ? $urandom_range(60, 127) : $urandom_range(128, 1600),
              $urandom_range(7) == 0);
    end
    @(negedge vif.clk);
  end
  while (eg_queue.size() > 0 || eg_frame != null) @(negedge vif.clk);
  wait_exchange_done();
  dreqs = 0;
  foreach (mac_log[i]) begin
    if (!mac_log[i].dreq) continue;
    dreqs++;
    if (i > 0 && !mac_log[i-1].last) bench_error("Delay_Req after a beat without tlast");
  end
  if (dreqs < 40) bench_error($sformatf("only %0d Delay_Reqs under traffic", dreqs));
  if (eg_beats_in < 20000) bench_error($sformatf("only %0d egress beats", eg_beats_in));
  if (eg_beats_out != eg_beats_in)
    bench_error($sformatf("%0d egress beats in, %0d out", eg_beats_in, eg_beats_out));
  expect_cnt(CNT_DELAY_REQ_TX, dreqs);
  $display("INFO %s %0d egress beats, %0d Delay_Reqs", test_name, eg_beats_in, dreqs);
endtask

// A Delay_Req due during a 9,000-byte frame follows that frame's last beat,
// ahead of the next frame offered back to back, with and without backpressure
task t_merge_dreq_jumbo();
  tx_item it;
  int d1;
  err_start(0, CTRL_DREQ_EN, 4096);
  start_monitors();
  eg_gap_pct = 0;
  start_master();
  wait_dreq(it);
  d1 = mac_log[$].cycle;
  for (int k = 1; k <= 4; k++) begin
    int due;
    int start;
    int i;
    int beats;
    due = d1 + k * 4096;
    tready_pct = (k % 2) ? 100 : 60;
    start = due - ((k % 2) ? 70 : 120);
    wait_cycle(start);
    eg_push(9000);
    eg_push(9000);
    wait_dreq(it);
    while (eg_queue.size() > 0 || eg_frame != null) @(negedge vif.clk);
    wait_cycles(20);
    i = dreq_index_from(start);
    if (i < 0) begin
      bench_error("no Delay_Req during the jumbo frames");
      continue;
    end
    // egress beats of the frames started from this round, before the Delay_Req
    beats = 0;
    for (int j = i - 1; j >= 0 && mac_log[j].cycle >= start && !mac_log[j].dreq; j--) beats++;
    if (beats != 141)
      bench_error(
          $sformatf(
          "round %0d: Delay_Req after %0d egress beats, expected the first frame's 141", k, beats));
    if (i + 1 >= mac_log.size() || mac_log[i+1].dreq)
      bench_error($sformatf("round %0d: no egress beat after the Delay_Req", k));
  end
  tready_pct = 100;
  wait_exchange_done();
endtask

// One-beat egress frames back to back: each Delay_Req goes ahead of the first
// beat offered with it and holds the egress stream for exactly one cycle.
// Two-beat frames: a Delay_Req pending mid-frame waits for the frame's end.
task t_merge_dreq_first();
  int dreqs;
  int low;
  err_start(0, CTRL_DREQ_EN, 1000);
  start_monitors();
  eg_gap_pct = 0;
  tready_pct = 100;
  start_master();
  for (int phase = 0; phase < 2; phase++) begin
    int from;
    int dreqs_from;
    wait_exchange_done();
    from = vif.cyc;
    dreqs_from = dreq_senstamps_before;
    s_ready_low = 0;
    s_offer_cycles = 0;
    while (vif.cyc < from + 12000) begin
      if (eg_queue.size() < 8) eg_push(phase == 0 ? 60 : 100);
      @(negedge vif.clk);
    end
    while (eg_queue.size() > 0 || eg_frame != null) @(negedge vif.clk);
    low   = s_ready_low;
    dreqs = dreq_senstamps_before - dreqs_from;
    if (dreqs < 8) bench_error($sformatf("only %0d Delay_Reqs in phase %0d", dreqs, phase));
    if (low != dreqs)
      bench_error($sformatf(
                  "phase %0d: s_axis_tready_o low in %0d offered cycles for %0d Delay_Reqs",
                  phase,
                  low,
                  dreqs
                  ));
    $display("INFO %s phase %0d: %0d Delay_Reqs, s_axis_tready_o low in %0d of %0d offered cycles",
             test_name, phase, dreqs, low, s_offer_cycles);
  end
  if (eg_beats_out != eg_beats_in)
    bench_error($sformatf("%0d egress beats in, %0d out", eg_beats_in, eg_beats_out));
  wait_exchange_done();
endtask

// INTERRUPTS
task expect_irq(bit want, string what);
  if (vif.irq_o !== want)
    bench_error($sformatf("irq_o %0b, expected %0b: %s", vif.irq_o, want, what));
endtask

// Each IRQ_STATUS bit from its event, write-one-to-clear, and irq_o as the
// OR of the enabled bits from the cycle after each write
task t_irq();
  ptp_msg m;
  logic [31:0] v;
  err_start(0, 0);
  start_monitors();
  expect_reg(A_IRQ_STATUS, IRQ_STEP, "IRQ_STATUS after reset and SET");
  expect_irq(0, "nothing enabled");
  wr(A_IRQ_STATUS, 32'h0000_0003);
  expect_reg(A_IRQ_STATUS, IRQ_STEP, "IRQ_STATUS after clearing other bits");
  wr(A_IRQ_STATUS, IRQ_STEP);
  expect_reg(A_IRQ_STATUS, 0, "IRQ_STATUS after clearing STEP");
  wr(A_IRQ_ENABLE, 32'hFFFF_FFFF);
  expect_reg(A_IRQ_ENABLE, 32'hF, "IRQ_ENABLE");
  expect_irq(0, "enabled, nothing pending");

  // ERROR from an error counter, and not from a counter that is not one
  m = my_sync(1);
  m.domain = 8'd99;
  send_rx(m.build());
  expect_reg(A_IRQ_STATUS, 0, "IRQ_STATUS after a foreign frame");
  send_rx(my_sync(2).build(), 1, 1);
  expect_reg(A_IRQ_STATUS, IRQ_ERROR, "IRQ_STATUS after a bad frame");
  expect_irq(1, "ERROR enabled");
  wr(A_IRQ_ENABLE, 32'h7);
  expect_irq(0, "ERROR disabled, in the cycle after the write");
  wr(A_IRQ_ENABLE, 32'hF);
  expect_irq(1, "ERROR enabled again, in the cycle after the write");
  wr(A_IRQ_STATUS, 0);
  expect_reg(A_IRQ_STATUS, IRQ_ERROR, "IRQ_STATUS after writing 0");
  wr(A_IRQ_STATUS, IRQ_ERROR);
  expect_irq(0, "ERROR cleared, in the cycle after the write");
  expect_reg(A_IRQ_STATUS, 0, "IRQ_STATUS after clearing ERROR");

  // NEW_SAMPLE alone in software mode
  send_rx(my_sync(3).build());
  expect_reg(A_IRQ_STATUS, IRQ_NEW_SAMPLE, "IRQ_STATUS after a sample");
  expect_irq(1, "NEW_SAMPLE");
  wr(A_IRQ_STATUS, 32'hF);

  // STATE_CHANGE and STEP when the servo's first offset steps the PHC
  wr(A_CTRL, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN);
  start_master();
  while (model.state == SERVO_FREE_RUN && vif.cyc < 200000) @(negedge vif.clk);
  wait_cycles(SETTLE);
  master.sending = 0;
  rd(A_IRQ_STATUS, v);
  if (v[3:0] !== 4'(IRQ_NEW_SAMPLE | IRQ_STATE_CHANGE | IRQ_STEP))
    bench_error($sformatf("IRQ_STATUS 0x%0x after the first offset, expected 0x7", v));
  wr(A_IRQ_ENABLE, 0);
  expect_irq(0, "nothing enabled");
  wait_exchange_done();
endtask

// REGISTER MAP
typedef struct {
  int unsigned addr;
  logic [31:0] reset;
  logic [31:0] mask;
} reg_rw_t;

// Raw access with any strobe
task apb_strobe(input int unsigned addr, input logic [31:0] wdata, input logic [3:0] strb,
                output logic err);
  while (apb_busy) @(negedge vif.clk);
  apb_busy = 1;
  @(negedge vif.clk);
  vif.psel_i = 1;
  vif.penable_i = 0;
  vif.pwrite_i = 1;
  vif.paddr_i = TS_APB_AW'(addr);
  vif.pwdata_i = wdata;
  vif.pstrb_i = strb;
  @(negedge vif.clk);
  vif.penable_i = 1;
  @(negedge vif.clk);
  err = apb_err_seen;
  vif.psel_i = 0;
  vif.penable_i = 0;
  vif.pwrite_i = 0;
  apb_busy = 0;
endtask

// Reset values, writable fields, PSLVERR cases with no effect, counter
// clearing and pstrb ignored
task t_regs();
  reg_rw_t rw[$];
  int unsigned ro[$];
  int unsigned unmapped[$];
  logic [31:0] v;
  logic err;
  logic [EPOCH_W-1:0] epoch;
  apply_reset();
  start_monitors();
  rw = '{
      '{'h004, 0, 'hF},
      '{'h014, 0, 'hF},
      '{'h020, 0, 'hFFFF_FFFF},
      '{'h024, 0, 'hFFFF},
      '{'h028, 0, 'h3FFF_FFFF},
      '{'h02C, 0, 'hFFFF_FFFF},
      '{'h040, 3, 'hFF},
      '{'h044, 'h2000_0000, 'hFFFF_FFFF},
      '{'h04C, 13_421_773, 'hFF_FFFF},
      '{'h050, 0, 'hFFFF_FFFF},
      '{'h054, 0, 'hFFFF_FFFF},
      '{'h058, 0, 'hFFFF_FFFF},
      '{'h05C, 31, 'hFF},
      '{'h060, 'h4000_0000, 'hFFFF_FFFF},
      '{'h064, 0, 'hFFFF_FFFF},
      '{'h070, 24, 'hFF},
      '{'h074, 0, 'hFFFF_FFFF},
      '{'h078, 0, 'hFFFF_FFFF},
      '{'h07C, 0, 'hFFFF},
      '{'h080, 0, 'hFFFF_FFFF},
      '{'h084, 0, 'hFFFF_FFFF},
      '{'h088, 0, 'hFFFF},
      '{'h08C, 'hC200_000E, 'hFFFF_FFFF},
      '{'h090, 'h0180, 'hFFFF},
      '{'h094, 0, 'hFFFF_FFFF},
      '{'h098, 0, 'hFFFF},
      '{'h09C, 0, 'hFFFF},
      '{'h0A0, 0, 'hFFFF_FFFF},
      '{'h0A4, 0, 'hFFFF_FFFF},
      '{'h0B0, 4, 'hF},
      '{'h0B4, 0, 'hFFFF_FFFF},
      '{'h0B8, 0, 'hFF},
      '{'h0BC, 0, 'hFFFF_FFFF},
      '{'h0C0, 0, 'h3F},
      '{'h0C4, 0, 'hFFFF_FFFF},
      '{'h0C8, 0, 'h3F},
      '{'h0CC, 65_536_000, 'hFFFF_FFFF},
      '{'h0D0, 65_536, 'hFFFF_FFFF},
      '{'h0D4, 262_144, 'hFFFF_FFFF},
      '{'h0D8, 8, 'hFF}
  };
  ro = '{'h000, 'h008, 'h030, 'h034, 'h038, 'h03C};
  for (int a = 'h100; a <= 'h164; a += 4) ro.push_back(a);
  unmapped = '{
      'h018,
      'h01C,
      'h068,
      'h06C,
      'h0A8,
      'h0AC,
      'h0DC,
      'h0FC,
      'h168,
      'h1FC,
      'h264,
      'h300,
      'hFFC
  };

  // reset values
  expect_reg(A_ID, 32'h4D46_5401, "ID");
  expect_reg(A_STATUS, 0, "STATUS");
  expect_reg(A_CMD, 0, "CMD");
  expect_reg(A_IRQ_STATUS, IRQ_STEP, "IRQ_STATUS after reset");
  expect_reg(A_RATE, 0, "RATE");
  foreach (rw[i]) expect_reg(rw[i].addr, rw[i].reset, $sformatf("0x%03x after reset", rw[i].addr));
  foreach (ro[i]) if (ro[i] >= 'h030) expect_reg(ro[i], 0, $sformatf("0x%03x after reset", ro[i]));
  for (int c = 0; c < TS_COUNTERS; c++)
    expect_reg(A_COUNTER + 4 * c, 0, $sformatf("counter %0d", c));

  // writable fields, then the reset value again
  foreach (rw[i]) begin
    wr(rw[i].addr, 32'hFFFF_FFFF);
    expect_reg(rw[i].addr, rw[i].mask, $sformatf("0x%03x after all ones", rw[i].addr));
    wr(rw[i].addr, 32'h5A5A_A5A5);
    expect_reg(rw[i].addr, 32'h5A5A_A5A5 & rw[i].mask, $sformatf(
               "0x%03x after a pattern", rw[i].addr));
    wr(rw[i].addr, rw[i].reset);
  end

  // read-only and unmapped addresses
  foreach (ro[i]) begin
    logic [31:0] prior;
    rd(ro[i], prior);
    wr(ro[i], 32'hFFFF_FFFF, 1);
    expect_reg(ro[i], prior, $sformatf("read-only 0x%03x after a write", ro[i]));
  end
  foreach (unmapped[i]) begin
    rd(unmapped[i], v, 1);
    wr(unmapped[i], 32'hFFFF_FFFF, 1);
  end

  // RATE in software mode, clamped, and refused while the servo is enabled
  wr(A_RATE, 32'h7FFF_FFFF);
  expect_reg(A_RATE, 32'd13_421_773, "RATE after a write past the limit");
  wr(A_RATE, 32'h8000_0000);
  expect_reg(A_RATE, -32'sd13_421_773, "RATE after a write past minus the limit");
  wr(A_RATE_LIMIT, 32'd1000);
  wr(A_RATE, 32'd5000);
  expect_reg(A_RATE, 32'd1000, "RATE under RATE_LIMIT 1000");
  wr(A_RATE, -32'sd300);
  expect_reg(A_RATE, -32'sd300, "RATE inside the limit");
  if ($signed(vif.rate_o) != -300)
    bench_error($sformatf("rate_o %0d after RATE -300", $signed(vif.rate_o)));
  wr(A_CTRL, CTRL_SERVO_EN);
  wr(A_RATE, 32'd77, 1);
  expect_reg(A_RATE, -32'sd300, "RATE after a refused write");
  wr(A_CTRL, 0);
  wr(A_RATE_LIMIT, 32'd13_421_773);
  wr(A_RATE, 0);

  // refused commands take no step
  wr(A_IRQ_STATUS, 32'hF);
  rd(A_STATUS, v);
  epoch = v[3:2];
  wr(A_CMD, CMD_SET | CMD_ADJUST, 1);
  write_step_regs(time_value(3, 1_000_000_000));
  wr(A_CMD, CMD_SET, 1);
  wr(A_CMD, CMD_ADJUST, 1);
  wr(A_STEP_NS, 32'h3FFF_FFFF);
  wr(A_CMD, CMD_ADJUST | CMD_SNAPSHOT, 1);
  wr(A_CMD, CMD_SNAPSHOT);
  wr(A_CMD, CMD_SAMPLE);
  rd(A_STATUS, v);
  if (v[3:2] != epoch) bench_error("a refused command stepped the PHC");
  expect_reg(A_IRQ_STATUS, 0, "IRQ_STATUS after refused commands");
  wr(A_STEP_NS, 32'd999_999_999);
  wr(A_CMD, CMD_SET);
  expect_reg(A_STATUS, {28'h0, epoch + 2'd1, 2'b00}, "STATUS after a SET");

  // counters: a read leaves the value, a write of any value clears it
  send_rx(my_sync(1).build(), 1, 1);
  expect_cnt(CNT_RX_BAD, 1);
  expect_cnt(CNT_RX_BAD, 1, "a second read");
  wr(A_COUNTER + 4 * CNT_RX_BAD, 32'h1234_5678);
  model.counters[CNT_RX_BAD] = 0;
  expect_cnt(CNT_RX_BAD, 0, "after a write");

  // pstrb is not looked at
  apb_strobe(A_RX_LATENCY, 32'h1122_3344, 4'b0001, err);
  if (err !== 1'b0) bench_error("write with one strobe answered with PSLVERR");
  apply_write(A_RX_LATENCY, 32'h1122_3344);
  model.cfg = cfg;
  expect_reg(A_RX_LATENCY, 32'h1122_3344, "RX_LATENCY after a write with one strobe");
  apb_strobe(A_RX_LATENCY, 32'h0, 4'b0000, err);
  apply_write(A_RX_LATENCY, 32'h0);
  model.cfg = cfg;
  expect_reg(A_RX_LATENCY, 0, "RX_LATENCY after a write with no strobe");
endtask

// SOFTWARE MODE
// RATE taken clamped to the smaller limit, a far ms only counted, and the
// servo started again in FREE_RUN so its next offset steps the PHC
task t_sw_mode_rate();
  logic [31:0] v;
  longint unsigned far_before;
  err_start(0, CTRL_DREQ_EN);
  start_monitors();
  wr(A_RATE_LIMIT, 32'hFF_FFFF);
  wr(A_RATE, 32'h7FFF_FFFF);
  wait_cycles(2);
  if ($signed(vif.rate_o) != 13_421_773)
    bench_error($sformatf("rate_o %0d, expected the 1,000 ppm clamp", $signed(vif.rate_o)));
  wr(A_RATE_LIMIT, 32'd50_000);
  wr(A_RATE, -32'sd60_000);
  wait_cycles(2);
  if ($signed(vif.rate_o) != -50_000)
    bench_error($sformatf("rate_o %0d, expected -RATE_LIMIT", $signed(vif.rate_o)));
  wr(A_RATE, 32'd1234);

  // a far ms steps nothing in software mode
  far_before = model.counters[CNT_FAR_SAMPLE];
  write_step_regs(time_value(2000, 5));
  wr(A_CMD, CMD_SET);
  start_master();
  run_syncs(3, 1);
  if (model.counters[CNT_FAR_SAMPLE] == far_before) bench_error("the stimulus gave no far sample");
  rd(A_STATUS, v);
  if (v[1:0] != SERVO_FREE_RUN) bench_error("software mode left FREE_RUN");
  if ($signed(vif.rate_o) != 1234) bench_error("software mode changed the rate");

  // back near the master, then the servo on
  master.sending = 0;
  wait_exchange_done();
  set_phc_near_master(ns_ticks(-1500));
  start_master();
  run_syncs(master.syncs_sent + 3, 1);
  wr(A_CTRL, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN);
  run_syncs(master.syncs_sent + 4, 1);
  if (model.stat_steps == 0) bench_error("no step after the servo was enabled");
  wait_exchange_done();
endtask

// RESET IN MID-TRAFFIC
task check_reset_outputs(string when);
  if (vif.s_axis_tready_o !== 1'b0) bench_error({"s_axis_tready_o high ", when});
  if (vif.m_axis_tvalid_o !== 1'b0) bench_error({"m_axis_tvalid_o high ", when});
  if (vif.time_bus_o !== mfh_ts_bus_t'{step: 1'b1, stamp: '0})
    bench_error(
        $sformatf(
        "time_bus_o %s step %0b %s", stamp_str(vif.time_bus_o.stamp), vif.time_bus_o.step, when));
  if (vif.time_ns_o !== '0 || vif.time_step_o !== 1'b0)
    bench_error($sformatf("time_ns_o %0d step %0b %s", vif.time_ns_o, vif.time_step_o, when));
  if (vif.pps_o !== 1'b0 || vif.lock_o !== 1'b0 || vif.irq_o !== 1'b0)
    bench_error({"pps_o, lock_o or irq_o high ", when});
  if (vif.rate_o !== '0) bench_error({"rate_o not 0 ", when});
  if (vif.pready_o !== 1'b0) bench_error({"pready_o high ", when});
endtask

// Reset with an egress frame on the MAC port, an RX frame half received and
// exchanges open, the outputs in and after reset, a write in the first cycle
// after reset, and the traffic after it
task t_reset_traffic();
  ptp_msg m;
  int r;
  int first;
  int in_after;
  int out_after;
  logic [31:0] v;
  err_start(1, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN);
  start_monitors();
  wr(A_PPS_WIDTH, 5);
  wr(A_IRQ_ENABLE, 32'hF);
  eg_load_pct = 40;
  eg_gap_pct  = 10;
  tready_pct  = 70;
  start_master();
  run_syncs(20, 0);

  // a two-beat frame on the tap and an egress frame on the MAC port
  m = my_follow_up(16'd999);
  m.length = 100;
  while (rx_cur != null || rx_ready.size() > 0 || rx_line.size() > 0) @(negedge vif.clk);
  queue_rx(m.build());
  while (!(rx_cur != null && rx_beat == 1 && m_in_frame)) @(negedge vif.clk);
  $display("INFO %s reset in cycle %0d with a frame half on the tap and one on the MAC port",
           test_name, vif.cyc);

  // in reset
  vif.rst_ni = 0;
  rx_cur.f.data[0][8*12+:16] = 16'h0000;  // the half frame is not a PTP frame any more
  img_valid = 0;
  for (int n = 0; n < 5; n++) begin
    @(negedge vif.clk);
    check_reset_outputs($sformatf("in reset cycle %0d", n));
  end
  vif.rst_ni = 1;
  r = vif.cyc;
  cfg_reset();
  model.reset();
  model.cfg = cfg;
  step_regs = '{default: '0};
  eg_expect.delete();
  m_in_frame = 0;
  m_prev_stall = 0;
  in_after = eg_beats_in;
  out_after = eg_beats_out;
  @(negedge vif.clk);
  check_reset_outputs("in the cycle the synchronizer still holds reset");

  // a write whose access cycle is the first cycle after reset
  first = r + 2;
  vif.psel_i = 1;
  vif.penable_i = 0;
  vif.pwrite_i = 1;
  vif.paddr_i = TS_APB_AW'(A_PPS_WIDTH);
  vif.pwdata_i = 32'd7;
  vif.pstrb_i = 4'hF;
  @(negedge vif.clk);
  vif.penable_i = 1;
  if (vif.cyc != first)
    bench_error($sformatf("access cycle %0d, first cycle after reset %0d", vif.cyc, first));
  if (vif.time_bus_o !== mfh_ts_bus_t'{step: 1'b1, stamp: '0})
    bench_error("the first cycle after reset is not a step cycle at time zero");
  if (vif.time_ns_o !== '0 || vif.time_step_o !== 1'b0)
    bench_error("time_ns_o set in the first cycle after reset");
  @(negedge vif.clk);
  if (apb_ready_seen !== 1'b1 || apb_err_seen !== 1'b0)
    bench_error($sformatf(
                "access in the first cycle after reset: pready %0b pslverr %0b",
                apb_ready_seen,
                apb_err_seen
                ));
  vif.psel_i = 0;
  vif.penable_i = 0;
  vif.pwrite_i = 0;
  apply_write(A_PPS_WIDTH, 32'd7);
  model.cfg = cfg;
  if (vif.time_bus_o.step !== 1'b0 || vif.time_bus_o.stamp.ns !== 30'd3)
    bench_error("the PHC does not count from the first cycle after reset");

  // time_ns_o: 0 for four cycles, then time zero plus the lead with the step flag
  wait_cycle(first + 3);
  if (vif.time_ns_o !== '0 || vif.time_step_o !== 1'b0)
    bench_error("time_ns_o set before the fifth cycle");
  @(negedge vif.clk);
  if (vif.time_ns_o !== 64'd31 || vif.time_step_o !== 1'b1)
    bench_error($sformatf(
                "fifth cycle after reset: time_ns_o %0d step %0b, expected 31 and 1",
                vif.time_ns_o,
                vif.time_step_o
                ));
  @(negedge vif.clk);
  if (vif.time_ns_o !== 64'd34 || vif.time_step_o !== 1'b0)
    bench_error($sformatf(
                "sixth cycle after reset: time_ns_o %0d step %0b, expected 34 and 0",
                vif.time_ns_o,
                vif.time_step_o
                ));
  expect_reg(A_PPS_WIDTH, 32'd7, "PPS_WIDTH written in the first cycle after reset");
  expect_reg(A_CTRL, 0, "CTRL after reset");
  expect_reg(A_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
  rd(A_STATUS, v);
  if (v !== 0) bench_error($sformatf("STATUS 0x%08x after reset", v));
  for (int c = 0; c < TS_COUNTERS; c++)
    if (c != CNT_RX_FOREIGN && c != CNT_TX_REPORT_STALE && c != CNT_FOLLOW_UP_UNMATCHED &&
        c != CNT_DELAY_RESP_UNMATCHED)
      expect_reg(A_COUNTER + 4 * c, 0, $sformatf("counter %0d after reset", c));

  // traffic again after programming
  program_core(4096);
  wr(A_CTRL, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN);
  run_syncs(master.syncs_sent + 12, 1);
  eg_load_pct = 0;
  while (eg_frame != null) @(negedge vif.clk);
  wait_exchange_done();
  if (eg_beats_out - out_after != eg_beats_in - in_after || eg_expect.size() != 0)
    bench_error(
        $sformatf(
        "after reset %0d egress beats in, %0d out", eg_beats_in - in_after, eg_beats_out - out_after
        ));
endtask

// SAME-CYCLE ROWS
// Where the ports do not fix the cycle in which two requests meet inside the
// core, a sweep of their distance checks that every outcome is one of the
// two the table allows and that the outcome changes once along the sweep.
// The counters the sweep moves are cleared at its end, for the model too.

task clear_counters(mfh_ts_cnt_e list[$]);
  wait_quiet(40);
  foreach (list[i]) begin
    wr(A_COUNTER + 4 * list[i], 32'h0);
    model.counters[list[i]] = 0;
  end
endtask

int last_sweep[$];  // outcomes of the last sweep, for the exact tests

task check_one_change(string what, int outcome[$], int first_kind);
  int changes;
  changes = 0;
  if (outcome.size() == 0) return;
  if (outcome[0] != first_kind)
    bench_error(
        $sformatf(
        "%s: the earliest distance gave outcome %0d, expected %0d", what, outcome[0], first_kind));
  for (int i = 1; i < outcome.size(); i++) if (outcome[i] != outcome[i-1]) changes++;
  if (changes != 1)
    bench_error($sformatf("%s: outcome changed %0d times along the sweep", what, changes));
endtask

function string list_str(int v[$]);
  string text;
  text = "";
  foreach (v[i]) text = {text, $sformatf(" %0d", v[i])};
  return text;
endfunction

// A TX report and a Delay_Resp: report first gives an sm, Delay_Resp first
// gives TX_REPORT_MISSING and a stale report
task t_same_cycle_report_resp();
  tx_item it;
  int outcome[$];
  err_start(0, CTRL_DREQ_EN);
  start_monitors();
  send_rx(my_sync(16'd1).build());
  for (int d = -4; d <= 4; d++) begin
    logic [31:0] rx0, miss0, stale0;
    int last;
    tx_item rep;
    rx_item ri;
    lose_next_link = 1;
    wait_dreq(it);
    it.lose_report = 1;
    wait_cycles(TX_TO_REF + TX_REPORT + 8);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_RX, rx0);
    rd(A_COUNTER + 4 * CNT_TX_REPORT_MISSING, miss0);
    rd(A_COUNTER + 4 * CNT_TX_REPORT_STALE, stale0);
    last = vif.cyc + 20;
    ri = new();
    ri.f = my_delay_resp(it.seq).build();
    ri.rx_ts = rx_ts_now(1);
    ri.deliver = last;
    rx_ready.push_back(ri);
    rep = new();
    rep.seq = it.seq;
    rep.ref_cycle = -1;
    rep.report_cycle = last + d;
    rep.report.tag = it.seq;
    rep.report.phase = 8'd0;
    rep.report.stamp = vif.time_bus_o.stamp;
    tx_pending.push_back(rep);
    wait_cycles(40 + SETTLE);
    begin
      logic [31:0] rx1, miss1, stale1;
      rd(A_COUNTER + 4 * CNT_DELAY_RESP_RX, rx1);
      rd(A_COUNTER + 4 * CNT_TX_REPORT_MISSING, miss1);
      rd(A_COUNTER + 4 * CNT_TX_REPORT_STALE, stale1);
      if (rx1 - rx0 == 1 && miss1 == miss0 && stale1 == stale0) outcome.push_back(0);
      else if (rx1 == rx0 && miss1 - miss0 == 1 && stale1 - stale0 == 1) outcome.push_back(1);
      else begin
        outcome.push_back(2);
        bench_error($sformatf(
                    "report %0d cycles after the Delay_Resp: RX +%0d, MISSING +%0d, STALE +%0d",
                    d,
                    rx1 - rx0,
                    miss1 - miss0,
                    stale1 - stale0
                    ));
      end
    end
  end
  $display("INFO %s report minus Delay_Resp -4 to 4 cycles, outcomes (0 sm, 1 missing):%s",
           test_name, list_str(outcome));
  check_one_change("report and Delay_Resp", outcome, 0);
  last_sweep = outcome;
  wr(A_CTRL, 0);
  clear_counters('{CNT_DELAY_RESP_RX, CNT_TX_REPORT_MISSING, CNT_TX_REPORT_STALE});
endtask

// A Delay_Resp and the next Delay_Req due: Delay_Resp first ends the exchange
// with no timeout, later it is unmatched after a timeout
task t_same_cycle_resp_dreq();
  tx_item it;
  int outcome[$];
  int d_prev;
  err_start(0, CTRL_DREQ_EN);
  start_monitors();
  send_rx(my_sync(16'd1).build());
  lose_next_link = 1;
  wait_dreq(it);
  d_prev = mac_log[$].cycle;
  for (int d = -12; d <= 2; d++) begin
    logic [31:0] rx0, to0, un0, rx1, to1, un1;
    rx_item ri;
    wait_cycles(TX_TO_REF + TX_REPORT + 8);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_RX, rx0);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_TIMEOUT, to0);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_UNMATCHED, un0);
    // the next Delay_Req leaves in d_prev + 4,096 when the port is idle
    ri = new();
    ri.f = my_delay_resp(it.seq).build();
    ri.rx_ts = rx_ts_now(1);
    ri.deliver = d_prev + 4096 + d;
    rx_ready.push_back(ri);
    lose_next_link = 1;
    wait_dreq(it);
    d_prev = mac_log[$].cycle;
    wait_cycles(SETTLE);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_RX, rx1);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_TIMEOUT, to1);
    rd(A_COUNTER + 4 * CNT_DELAY_RESP_UNMATCHED, un1);
    if (rx1 - rx0 == 1 && to1 == to0 && un1 == un0) outcome.push_back(0);
    else if (rx1 == rx0 && to1 - to0 == 1 && un1 - un0 == 1) outcome.push_back(1);
    else begin
      outcome.push_back(2);
      bench_error($sformatf(
                  "Delay_Resp %0d cycles from the Delay_Req: RX +%0d, TIMEOUT +%0d, UNMATCHED +%0d",
                  d,
                  rx1 - rx0,
                  to1 - to0,
                  un1 - un0
                  ));
    end
  end
  $display("INFO %s Delay_Resp minus idle Delay_Req cycle -12 to 2, outcomes (0 sm, 1 timeout):%s",
           test_name, list_str(outcome));
  check_one_change("Delay_Resp and due Delay_Req", outcome, 0);
  wr(A_CTRL, 0);
  clear_counters('{CNT_DELAY_RESP_RX, CNT_DELAY_RESP_TIMEOUT, CNT_DELAY_RESP_UNMATCHED,
                 CNT_TX_REPORT_STALE});
endtask

// Two Syncs of one beat SYNC_TIMEOUT + d cycles apart: the second prevents the
// timeout up to d = 0, the cycle the timeout would fire, and not from d = 1
task t_same_cycle_sync_timeout();
  int outcome[$];
  err_start(0, 0);
  start_monitors();
  wr(A_SYNC_TIMEOUT, 32'd2000);
  for (int d = -3; d <= 3; d++) begin
    logic [31:0] t0, t1;
    int at;
    rx_item ri;
    rd(A_COUNTER + 4 * CNT_SYNC_TIMEOUT, t0);
    at = vif.cyc + 10;
    for (int k = 0; k < 2; k++) begin
      ri = new();
      ri.f = my_sync(16'(10 * d + k)).build();
      ri.rx_ts = rx_ts_now(1);
      ri.deliver = at + k * (2000 + d);
      rx_ready.push_back(ri);
    end
    wait_cycle(at + 2000 + d + SETTLE);
    rd(A_COUNTER + 4 * CNT_SYNC_TIMEOUT, t1);
    outcome.push_back(int'(t1 - t0));
    if (t1 - t0 != (d <= 0 ? 0 : 1))
      bench_error($sformatf(
                  "second Sync %0d cycles after the timeout: %0d timeouts, expected %0d",
                  d,
                  t1 - t0,
                  d <= 0 ? 0 : 1
                  ));
    // the timeout of the second Sync closes the round
    wait_cycles(2000 + 20);
  end
  $display("INFO %s second Sync -3 to 3 cycles from the timeout, timeouts:%s", test_name, list_str(
           outcome));
  wr(A_SYNC_TIMEOUT, 0);
  clear_counters('{CNT_SYNC_TIMEOUT});
endtask

// A counter clear and IRQ_STATUS clear swept across the event of a bad frame
task t_same_cycle_clear();
  int cnt_outcome[$];
  int irq_outcome[$];
  err_start(0, 0);
  start_monitors();
  for (int pass = 0; pass < 2; pass++) begin
    for (int k = 0; k <= 12; k++) begin
      logic [31:0] v;
      int at;
      rx_item ri;
      wr(A_COUNTER + 4 * CNT_RX_BAD, 0);
      wr(A_IRQ_STATUS, 32'hF);
      at = vif.cyc + 10;
      ri = new();
      ri.f = my_sync(16'(k)).build();
      ri.f.bad = 1;
      ri.rx_ts = rx_ts_now(1);
      ri.deliver = at;
      rx_ready.push_back(ri);
      // the clearing write's access cycle is at + k
      wait_cycle(at + k - 2);
      if (pass == 0) wr(A_COUNTER + 4 * CNT_RX_BAD, 0);
      else wr(A_IRQ_STATUS, IRQ_ERROR);
      wait_cycles(SETTLE);
      if (pass == 0) begin
        rd(A_COUNTER + 4 * CNT_RX_BAD, v);
        cnt_outcome.push_back(int'(v));
        if (v > 1) bench_error($sformatf("RX_BAD %0d after one event", v));
      end else begin
        rd(A_IRQ_STATUS, v);
        irq_outcome.push_back(int'(v[3]));
      end
    end
  end
  $display("INFO %s clear 0 to 12 cycles after the bad frame's beat, RX_BAD after:%s", test_name,
           list_str(cnt_outcome));
  $display("INFO %s W1C 0 to 12 cycles after the bad frame's beat, ERROR after:%s", test_name,
           list_str(irq_outcome));
  check_one_change("counter clear", cnt_outcome, 1);
  check_one_change("IRQ_STATUS clear", irq_outcome, 1);
  clear_counters('{CNT_RX_BAD});
endtask

// SERVO_EN cleared around the processing of a sample that steps: the sample
// acts on the enable read at its start, so the step is made or not, and the
// outcome changes once along the sweep. The model decides at the tap, so a
// step the core did not make is taken out of its queue.
task t_same_cycle_servo_en();
  int outcome[$];
  for (int k = 0; k <= 40; k += 4) begin
    tx_item it;
    int sync_at;
    int steps0;
    err_start(0, CTRL_SERVO_EN | CTRL_STEP_EN | CTRL_DREQ_EN);
    master.sending = 0;
    send_rx(my_sync(16'd1).build());
    wait_dreq(it);
    wait_exchange_done();
    wr(A_CTRL, CTRL_SERVO_EN | CTRL_STEP_EN);
    steps0  = steps_seen;
    sync_at = vif.cyc + 10;
    begin
      rx_item ri;
      ri = new();
      ri.f = my_sync(16'd2).build();
      ri.rx_ts = rx_ts_now(1);
      ri.deliver = sync_at;
      rx_ready.push_back(ri);
    end
    wait_cycle(sync_at + k - 2);
    wr(A_CTRL, 0);
    wait_cycle(sync_at + 120);
    outcome.push_back(steps_seen - steps0);
    if (steps_seen == steps0 && model.steps.size() > 0) begin
      void'(model.steps.pop_front());
      void'(model.step_cycles.pop_front());
      model.epoch = model.epoch - 1;
    end
  end
  $display("INFO %s SERVO_EN cleared 0 to 40 cycles after the stepping Sync, steps:%s", test_name,
           list_str(outcome));
  check_one_change("SERVO_EN cleared during a sample", outcome, 0);
endtask

// A step while samples wait in the servo queue: three Syncs on three cycles
// and an ADJUST 0 to 40 cycles after the first. Every sample is of the older
// epoch, so the latest ms is gone after the step whatever the distance, each
// sample is either taken by the exchange and finished before the step or
// counted once in EPOCH_DISCARD, and the discards never rise along the sweep.
// A last run with the ADJUST long after the samples leaves the counters to
// the model.
task t_same_cycle_queue_step();
  int outcome[$];
  for (int k = 0; k <= 44; k += 4) begin
    ts_frame f;
    mfh_ts_rx_ts_t ts;
    logic [31:0] discards, syncs, v;
    int at;
    err_start(0, 0);
    f  = my_sync(16'd60).build();
    ts = rx_ts_now(1);
    at = vif.cyc + 20;
    for (int n = 0; n < 3; n++) inject_rx(f, at, ts);
    write_step_regs(step_of_units(wide_t'(50) <<< 32));
    if (k < 44) wr_cmd_at(at + k + 1, CMD_ADJUST);
    else begin
      wait_cycle(at + 400);
      wr(A_CMD, CMD_ADJUST);
    end
    wait_cycles(SETTLE + 200);
    rd(A_COUNTER + 4 * CNT_EPOCH_DISCARD, discards);
    rd(A_COUNTER + 4 * CNT_SYNC_RX, syncs);
    rd(A_STATUS, v);
    if (v[5] !== 1'b0) bench_error($sformatf("MS_VALID set after an ADJUST %0d cycles on", k));
    if (discards > 3 || discards < 3 - syncs)
      bench_error($sformatf("ADJUST %0d cycles on: EPOCH_DISCARD %0d with %0d Syncs taken", k,
                            discards, syncs));
    if (k == 0 && discards != 3)
      bench_error($sformatf("ADJUST with the first beat: EPOCH_DISCARD %0d, expected 3", discards));
    if (k == 44 && discards != 0)
      bench_error($sformatf("ADJUST after the samples: EPOCH_DISCARD %0d, expected 0", discards));
    if (outcome.size() > 0 && int'(discards) > outcome[$])
      bench_error($sformatf("EPOCH_DISCARD rose to %0d with the ADJUST %0d cycles on", discards, k));
    outcome.push_back(int'(discards));
  end
  $display("INFO %s ADJUST 0 to 40 cycles after three Syncs, EPOCH_DISCARD:%s", test_name,
           list_str(outcome));
endtask

// DISPATCH
task run_err_test(string name);
  case (name)
    "ts_rx_no_ts": t_rx_no_ts();
    "ts_rx_bad": t_rx_bad();
    "ts_rx_malformed": t_rx_malformed();
    "ts_rx_foreign": t_rx_foreign();
    "ts_sync_replaced": t_sync_replaced();
    "ts_delay_resp_errors": t_delay_resp_errors();
    "ts_discard_before_dreq": t_discard_before_dreq();
    "ts_epoch_discard": t_epoch_discard();
    "ts_sync_timeout": begin
      max_cycles = 500_000;
      t_sync_timeout();
    end
    "ts_pd_outliers": t_pd_outliers();
    "ts_offset_rate_clamp": t_offset_rate_clamp();
    "ts_step_dropped": t_step_dropped();
    "ts_pps_rollover": t_pps_rollover();
    "ts_snapshot_atomic": t_snapshot_atomic();
    "ts_sample_freeze": t_sample_freeze();
    "ts_sample_overrun": t_sample_overrun();
    "ts_merge_backpressure": t_merge_backpressure();
    "ts_merge_dreq_jumbo": t_merge_dreq_jumbo();
    "ts_merge_dreq_first": t_merge_dreq_first();
    "ts_irq": t_irq();
    "ts_regs": t_regs();
    "ts_sw_mode_rate": t_sw_mode_rate();
    "ts_reset_traffic": t_reset_traffic();
    "ts_same_cycle_report_resp": t_same_cycle_report_resp();
    "ts_same_cycle_resp_dreq": t_same_cycle_resp_dreq();
    "ts_same_cycle_sync_timeout": t_same_cycle_sync_timeout();
    "ts_same_cycle_clear": t_same_cycle_clear();
    "ts_same_cycle_servo_en": t_same_cycle_servo_en();
    "ts_same_cycle_queue_step": t_same_cycle_queue_step();
    default: run_probe_test(name);
  endcase
endtask
