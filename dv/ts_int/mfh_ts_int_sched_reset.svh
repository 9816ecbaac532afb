// EGRESS THROUGH THE MERGE
// Every beat the core takes from the scheduler reaches the MAC in order and
// unchanged, Delay_Reqs aside. A frame that the scheduler's reset cuts ends
// at the MAC, after every beat taken before the reset, with one closing beat
// of the merge's own: tdata 0, tkeep 0, tlast and the discard bit.
typedef struct packed {
  logic [TS_BEAT_W-1:0] data;
  logic [TS_KEEP_W-1:0] keep;
  logic last;
  logic user;
  logic cut;  // the scheduler's reset cut the frame here, no beat
} merge_beat_t;

typedef struct {
  mfh_hdr_t hdr;
  int first_cycle;
  int last_cycle;
  int beats;
  bit discard;
  bit closed_by_cut;
} mac_frame_t;

localparam int RESET_CYCLES = 16;  // the scheduler's rst_ni low

merge_beat_t merge_q[$];
bit in_open;  // a frame of the scheduler is open at the core's input
int in_frame_beats;  // beats of that frame taken
int in_beats_total;
int in_last_cycle;  // cycle of the last beat taken
mfh_hdr_t in_hdr;  // header of the frame open at the input
int cut_cycle;  // cycle in which the scheduler's reset cut a frame
int cut_pending;  // cuts not yet closed at the MAC
int close_cycle;
int close_extra;
int ready_from;  // first cycle after the scheduler's reset with s_axis_tready_o high
int ready_in_reset = -1;  // last cycle s_axis_tready_o was found high in a reset
mac_frame_t mac_frames[$];
mac_frame_t mac_cur;
bit mac_open;
int dreq_cycles[$];  // cycles the MAC took a Delay_Req
int merge_errors;

function automatic void merge_error(string text);
  merge_errors++;
  env.bench_error(text);
endfunction

function automatic void merge_out(int c, merge_beat_t beat);
  merge_beat_t front;
  if (!mac_open) begin
    mac_cur = '{hdr: hdr_unpack(beat.data), first_cycle: c, last_cycle: -1, beats: 0, discard: 0,
                closed_by_cut: 0};
    mac_open = 1;
  end
  mac_cur.beats++;
  if (beat.last) begin
    mac_cur.last_cycle = c;
    mac_cur.discard = beat.user;
    mac_open = 0;
  end
  if (merge_q.size() == 0) begin
    merge_error($sformatf("MAC beat in cycle %0d with no beat of the scheduler behind it", c));
    if (beat.last) mac_frames.push_back(mac_cur);
    return;
  end

  // the close of a cut frame
  if (merge_q[0].cut && beat.last && beat.user) begin
    if (beat.data !== '0 || beat.keep !== '0)
      merge_error($sformatf("cycle %0d: closing beat carries data or tkeep", c));
    close_extra++;
    void'(merge_q.pop_front());
    close_cycle = c;
    cut_pending--;
    mac_cur.closed_by_cut = 1;
    mac_frames.push_back(mac_cur);
    return;
  end
  if (beat.last) mac_frames.push_back(mac_cur);

  if (merge_q[0].cut) begin
    merge_error($sformatf(
                "the frame cut by the scheduler's reset in cycle %0d did not end with tlast and the discard bit",
                cut_cycle
                ));
    void'(merge_q.pop_front());
    cut_pending--;
    if (merge_q.size() == 0) return;
  end
  front = merge_q.pop_front();
  if ({front.data, front.keep, front.last, front.user} !== {beat.data, beat.keep, beat.last, beat.user})
    merge_error($sformatf(
                "cycle %0d: MAC beat differs from the scheduler's (tlast %0b discard %0b, expected %0b %0b)",
                c,
                beat.last,
                beat.user,
                front.last,
                front.user
                ));
endfunction

always @(posedge tb.clk) begin
  merge_beat_t b;
  bit valid, ready;
  if (tsif.rst_ni !== 1'b1) begin
    merge_q.delete();
    in_open = 0;
    in_frame_beats = 0;
    mac_open = 0;
    cut_pending = 0;
  end else begin
    // the scheduler's reset cuts the frame open at the input
    if (tb.rst_ni !== 1'b1 && in_open) begin
      b = '0;
      b.cut = 1;
      merge_q.push_back(b);
      in_open = 0;
      cut_cycle = tb.cyc;
      cut_pending++;
    end
    if (ul_on && tb.rst_ni !== 1'b1 && tb.cyc - env.rst_low_from >= S_RST_SYNC_MAX &&
        ts_s_tready !== 1'b0 && ready_in_reset < env.rst_low_from) begin
      ready_in_reset = tb.cyc;
      merge_error($sformatf("s_axis_tready_o high %0d cycles into the scheduler's reset",
                            tb.cyc - env.rst_low_from));
    end
    if (tb.rst_ni === 1'b1 && ts_s_tready === 1'b1 && ready_from < 0) ready_from = tb.cyc;

    if (tb.m_axis_tvalid_o === 1'b1 && ts_s_tready === 1'b1 && tb.rst_ni === 1'b1) begin
      if (!in_open) begin
        in_frame_beats = 0;
        in_hdr = hdr_unpack(tb.m_axis_tdata_o);
      end
      b = '{tb.m_axis_tdata_o, tb.m_axis_tkeep_o, tb.m_axis_tlast_o, tb.m_axis_tuser_o, 1'b0};
      merge_q.push_back(b);
      in_open = !tb.m_axis_tlast_o;
      in_frame_beats++;
      in_beats_total++;
      in_last_cycle = tb.cyc;
    end

    valid = (tsif.m_axis_tvalid_o === 1'b1);
    ready = (tsif.m_axis_tready_i === 1'b1);
    if (valid && ready && tsif.m_axis_tuser_o.ts_req) dreq_cycles.push_back(tb.cyc);
    if (valid && ready && !tsif.m_axis_tuser_o.ts_req && ul_on) begin
      b = '{tsif.m_axis_tdata_o, tsif.m_axis_tkeep_o, tsif.m_axis_tlast_o,
            tsif.m_axis_tuser_o.discard, 1'b0};
      merge_out(tb.cyc, b);
    end
  end
end

// SCHEDULER RESET ALONE
// The scheduler's rst_ni falls at the falling edge now, so that a beat
// offered in this cycle is not taken, and rises after cycles cycles. The
// core's rst_ni stays high.
task automatic sched_reset(int cycles);
  reset_alone = 1;
  tb.rst_ni = 0;
  env.rst_low_from = tb.cyc;
  env.rst_release = 32'h7FFF_FFFF;
  repeat (cycles) @(negedge tb.clk);
  tb.rst_ni = 1;
  ready_from = -1;
  env.rst_release = tb.cyc + 2;
  env.shadow = new();
  env.cfg_active = new();
  env.busy_expected = 0;
  env.irq_enable_shadow = 0;
  env.ctrl_enable = 0;
  env.model.commit_pending = 0;
  env.model.apply_slot_q.delete();
  env.model.apply_cfg_q.delete();
  env.seq_reset();
  @(negedge tb.clk);
  reset_alone = 0;
endtask

// Reset of both blocks. The core runs in software mode with its PHC set
// near the master's time, so Delay_Reqs leave every 4,096 cycles and the
// scheduler's time never steps after the SET.
task automatic start_both();
  env.apply_reset();
  tenv.cfg_reset();
  tenv.model.reset();
  tenv.model.cfg = tenv.cfg;
  tenv.step_regs = '{default: '0};
  tenv.eg_load_pct = 0;
  tenv.rx_other_pct = 0;
  tenv.tready_pct = 100;
  tenv.eg_external = 1;
  tenv.master.ppb = 0;
  tenv.master.two_step = 1;
  tenv.master.noise_ticks = longint'(ps_ticks(250));
  tenv.master.start = wide_t'(1000) * TICKS_SEC + ns_ticks(987_654_321);
  tenv.link_ms = ns_ticks(1500) + ps_ticks(317);
  tenv.link_sm = tenv.link_ms;
  tenv.wait_cycles(8);
  tenv.program_core(4096);
  tenv.set_phc_near_master('0);
  tenv.wr(mfh_ts_tb_env_pkg::A_CTRL, CTRL_DREQ_EN);
  tenv.first_sync_cycle = -1;
  tenv.start_master();
  tenv.dreq_timing_check = 1;
  ul_on = 1;
  env.tready_mode = TREADY_HIGH;
  env.wait_ready();
  relation_on = 1;
endtask

// One stream of 200 PRBs, so an MTU of 9,000 gives a frame of 187 PRBs (141
// beats) and one of 13
function automatic tb_cfg reset_cfg();
  tb_cfg c;
  c = env.ul_cfg(200, 1, 12000);
  c.w[W_MTU] = 9000;
  env.set_deadlines(c, 30000);
  return c;
endfunction

task automatic sched_up();
  env.wait_ready();
  env.commit_ok(reset_cfg());
  env.enable_schedule();
endtask

// First symbol whose descriptor can still be sent at its window open and
// whose combiner beats can start at or after cycle from
function automatic tb_sym symbol_from(int from);
  tb_sym s;
  s = env.sym(env.enable_q, env.enable_i);
  while (env.cycle_at(s.w_ns) - 4 <= tb.cyc + 8 || env.cycle_at(s.s_ns) + 8 < from)
    s = env.sym_after(s);
  return s;
endfunction

// Latest symbol whose combiner beats can start by cycle by, or null
function automatic tb_sym symbol_by(int by);
  tb_sym s, next;
  s = env.sym(env.enable_q, env.enable_i);
  while (env.cycle_at(s.w_ns) - 4 <= tb.cyc + 8) s = env.sym_after(s);
  if (env.cycle_at(s.s_ns) + 8 > by) return null;
  next = env.sym_after(s);
  while (env.cycle_at(next.s_ns) + 8 <= by) begin
    s = next;
    next = env.sym_after(s);
  end
  return s;
endfunction

// A section of prbs PRBs on stream 0, its combiner symbol from cycle start
task automatic ul_section(tb_sym s, int unsigned prbs, int start);
  env.wait_cycle(env.cycle_at(s.w_ns) - 4);
  env.ul_describe(s, 0, 0, 0, prbs);
  env.comb_send(s, start);
endtask

// Waits for the first beat of the next frame at the core's input
task automatic wait_in_frame(output int first_cycle, input int give_up = 40000);
  int start;
  int beats_before;
  start = tb.cyc;
  beats_before = in_beats_total;
  while (in_beats_total == beats_before && tb.cyc - start < give_up) @(negedge tb.clk);
  first_cycle = in_last_cycle;
  if (in_beats_total == beats_before) env.bench_error("no frame of the scheduler reached the core");
endtask

task automatic wait_in_idle();
  while (in_open || !env.comb_idle()) @(negedge tb.clk);
  env.wait_cycles(200);
endtask

// A short frame whose first-beat latency from its combiner start, less the
// K columns, places the long frame's beats on chosen cycles
task automatic warm_up(output int latency);
  tb_sym s;
  int start, first;
  s = symbol_from(0);
  start = env.cycle_at(s.s_ns) + 8;
  ul_section(s, 3, start);
  wait_in_frame(first);
  latency = first - start - int'(s.cfg.k_res());
  wait_in_idle();
  $display("INFO %s first beat %0d cycles after the last combiner column", env.test_name, latency);
endtask

// The long frame with its beat 40 taken in cycle target - 1, so that the
// reset falls in cycle target, or 4,096 cycles on where no symbol fits
task automatic long_frame_to(inout int target, input int latency, output int cut);
  tb_sym s;
  int start, first, k;
  k = 12 * 200;
  s = null;
  while (s == null) begin
    s = symbol_by(target - 40 - latency - k);
    if (s == null) target += 4096;
  end
  start = target - 40 - latency - k;
  ul_section(s, 200, start);
  wait_in_frame(first);
  while (in_frame_beats < 40 && in_open) @(negedge tb.clk);
  if (in_hdr.prb_count != 16'd187 || in_frame_beats != 40)
    env.bench_error($sformatf("frame of %0d PRBs with %0d beats taken before the reset",
                              in_hdr.prb_count, in_frame_beats));
  cut = tb.cyc;
endtask

// Delay_Reqs the MAC took in cycles from a to b
function automatic int dreqs_between(int a, int b);
  int n;
  n = 0;
  foreach (dreq_cycles[i]) if (dreq_cycles[i] >= a && dreq_cycles[i] <= b) n++;
  return n;
endfunction

function automatic int first_dreq_from(int a);
  foreach (dreq_cycles[i]) if (dreq_cycles[i] >= a) return dreq_cycles[i];
  return -1;
endfunction

// The next frame at the MAC after cycle from is the scheduler's short frame of
// symbol s, whole and with its own header
task automatic expect_own_frame(int from, tb_sym s);
  int n;
  n = -1;
  foreach (mac_frames[i])
    if (mac_frames[i].first_cycle > from) begin
      n = i;
      break;
    end
  if (n < 0) begin
    env.bench_error("no frame reached the MAC after the scheduler's reset");
    return;
  end
  if (mac_frames[n].hdr.msg != 8'h04 || mac_frames[n].hdr.stream != 8'd0 ||
      mac_frames[n].hdr.symbol != 16'(s.label) || mac_frames[n].hdr.prb_count != 16'd3 ||
      mac_frames[n].hdr.seq != 16'd0 || mac_frames[n].beats != 3 || mac_frames[n].discard ||
      mac_frames[n].closed_by_cut)
    env.bench_error($sformatf(
                    "first MAC frame after the reset: type %0d stream %0d symbol %0d, %0d PRBs, sequence %0d, %0d beats, discard %0b, expected symbol %0d, 3 PRBs, sequence 0, 3 beats",
                    mac_frames[n].hdr.msg,
                    mac_frames[n].hdr.stream,
                    mac_frames[n].hdr.symbol,
                    mac_frames[n].hdr.prb_count,
                    mac_frames[n].hdr.seq,
                    mac_frames[n].beats,
                    mac_frames[n].discard,
                    s.label
                    ));
endtask

// The cut frame ended at the MAC with its close
task automatic expect_closed(int cut, int limit);
  int n;
  n = -1;
  foreach (mac_frames[i]) if (mac_frames[i].first_cycle < cut && mac_frames[i].last_cycle >= cut) n = i;
  if (n < 0 && mac_open && mac_cur.first_cycle < cut) begin
    env.bench_error($sformatf("the frame cut in cycle %0d is still open at the MAC after %0d beats",
                              cut, mac_cur.beats));
    return;
  end
  if (n < 0 || !mac_frames[n].closed_by_cut) begin
    if (n < 0) env.bench_error($sformatf("the frame cut in cycle %0d has no close at the MAC", cut));
    else
      env.bench_error($sformatf(
                      "the frame cut in cycle %0d ended at the MAC in cycle %0d after %0d beats, discard %0b, with no close",
                      cut,
                      mac_frames[n].last_cycle,
                      mac_frames[n].beats,
                      mac_frames[n].discard
                      ));
    return;
  end
  $display(
      "INFO %s cut frame closed in cycle %0d, %0d cycles after the reset, with %0d beats",
      env.test_name, mac_frames[n].last_cycle, mac_frames[n].last_cycle - cut, mac_frames[n].beats);
  if (limit > 0 && mac_frames[n].last_cycle - cut > limit)
    env.bench_error($sformatf("cut frame closed %0d cycles after the reset, at most %0d expected",
                              mac_frames[n].last_cycle - cut, limit));
endtask

// A long frame cut by the scheduler's reset after 40 beats, with a Delay_Req
// about to fall due. The scheduler stays idle for 20,000 cycles and then
// sends a frame of 3 beats.
task automatic t_sched_reset_midframe();
  int latency, cut, target, idle_end, resp0, resp1, dreqs, first_in;
  tb_sym s;
  start_both();
  sched_up();
  warm_up(latency);

  // The exchange takes the first Sync 4 cycles after its beat, and the next
  // Delay_Req falls due in the cycle after the reset.
  target = tenv.first_sync_cycle + 4 + (tenv.model.dreq_count + 1) * 4096 - 1;
  long_frame_to(target, latency, cut);
  sched_reset(RESET_CYCLES);
  resp0 = int'(tenv.model.counters[CNT_DELAY_RESP_RX]);
  $display("INFO %s reset in cycle %0d after 40 beats, next Delay_Req due in cycle %0d",
           env.test_name, cut, target + 1);

  // idle for 20,000 cycles, then a frame of 3 beats
  idle_end = cut + 20_000;
  sched_up();
  s = symbol_from(idle_end - 12 * 200);
  ul_section(s, 3, env.cycle_at(s.s_ns) + 8);
  env.wait_cycle(idle_end);
  resp1 = int'(tenv.model.counters[CNT_DELAY_RESP_RX]);
  dreqs = dreqs_between(cut, idle_end);
  wait_in_frame(first_in);
  wait_in_idle();

  $display("INFO %s Delay_Reqs in the 20,000 cycles after the reset %0d, Delay_Resps %0d",
           env.test_name, dreqs, resp1 - resp0);
  if (first_in < idle_end) env.bench_error("the scheduler sent a frame within 20,000 cycles");
  if (dreqs < 4)
    env.bench_error($sformatf("%0d Delay_Reqs left in the 20,000 cycles after the reset", dreqs));
  if (resp1 - resp0 < 3)
    env.bench_error($sformatf("%0d Delay_Resps formed an sm in the 20,000 cycles after the reset",
                              resp1 - resp0));
  expect_closed(cut, CLOSE_MAX);
  expect_own_frame(cut, s);
endtask

// The scheduler's reset while no frame is open, then a combiner beat and a
// MAC frame in the first cycle after it and an APB access whose setup is in
// that cycle. Nothing reaches the MAC for the reset, and s_axis_tready_o is
// low during it and high again after it.
task automatic t_sched_reset_idle();
  int latency, at, rel, first_in, ready_at;
  tb_sym s;
  logic [31:0] v;
  start_both();
  sched_up();
  warm_up(latency);
  s = symbol_from(0);
  at = tb.cyc;
  fork
    sched_reset(RESET_CYCLES);
    begin
      while (tb.rst_ni !== 1'b1) @(negedge tb.clk);
      env.wait_cycle(env.rst_release - 1);
      begin
        comb_job j = new();
        j.label = s.label;
        j.start_cycle = env.rst_release;
        j.exact = 1;
        j.beats = 20;
        j.first = 1;
        env.comb_q.push_back(j);
      end
      env.send(cplane(3, 0, s.label, 0, 0, 4, 0), env.rst_release, 1);
      env.reg_read(mfh_top_tb_cfg_pkg::A_ID, v);
    end
  join
  rel = env.rst_release;
  env.wait_cycle(rel + S_RST_SYNC_MAX + 9);
  ready_at = ready_from;
  if (ready_at < 0 || ready_at > rel + S_RST_SYNC_MAX + 8)
    env.bench_error($sformatf("s_axis_tready_o still low %0d cycles after the scheduler's reset",
                              S_RST_SYNC_MAX + 8));
  $display("INFO %s reset in cycle %0d, released in cycle %0d, s_axis_tready_o high from cycle %0d",
           env.test_name, at, rel, ready_at);
  void'(env.next_seq(3, 0));
  env.read_counters();
  sched_up();
  s = symbol_from(0);
  ul_section(s, 3, env.cycle_at(s.s_ns) + 8);
  wait_in_frame(first_in);
  wait_in_idle();
  if (close_extra > 0) env.bench_error("a close reached the MAC with no frame cut");
  expect_own_frame(at, s);
endtask

// The MAC holds tready low from 8 cycles after beat 40 of the long frame,
// the scheduler's reset comes while it does, and tready rises 100 cycles
// later. The beat on the port stays until taken, and the frame then ends
// with its close.
task automatic t_sched_reset_stalled();
  int latency, target, cut, hold_end, first_in;
  tb_sym s;
  start_both();
  sched_up();
  warm_up(latency);
  target = tb.cyc + 6000;
  long_frame_to(target, latency, cut);
  tenv.tready_hold = 1;
  env.wait_cycles(8);
  cut = tb.cyc;
  sched_reset(RESET_CYCLES);
  env.wait_cycle(cut + 100);
  hold_end = tb.cyc;
  tenv.tready_hold = 0;
  sched_up();
  s = symbol_from(0);
  ul_section(s, 3, env.cycle_at(s.s_ns) + 8);
  wait_in_frame(first_in);
  wait_in_idle();
  expect_closed(cut, 0);
  if (close_cycle > hold_end + 4)
    env.bench_error($sformatf("cut frame closed %0d cycles after the MAC took beats again",
                              close_cycle - hold_end));
  expect_own_frame(cut, s);
endtask
