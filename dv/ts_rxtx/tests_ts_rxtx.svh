// RESET
// Reset is asserted and released just after a rising edge, so the drivers
// see it settled at the falling edge. Work in flight in the units is lost.
task automatic reset_pulse(int unsigned cycles);
  @(posedge clk);
  #0.5;
  rst_n = 1'b0;
  rx_expect.delete();
  tx_expect.delete();
  dreq_expect.delete();
  t3_expect.delete();
  in_egress = out_egress;
  in_between = 1'b1;
  out_between = 1'b1;
  repeat (cycles) begin
    @(posedge clk);
    if (s_tready || m_tvalid || msg_valid || t3_valid || rx_cnt_ev != '0 || tx_cnt_ev != '0) begin
      error("an output is active in reset");
    end
  end
  #0.5;
  rst_n = 1'b1;
endtask

// The MAC keeps sending during reset. The first beat after it starts a new
// frame, so the rest of a cut frame is a frame of its own.
task automatic cut_rx_frame();
  RxFrame tail;
  int unsigned first;
  if (rx_frame == null || rx_beat == 0) return;
  tail = new();
  first = rx_beat * TS_KEEP_W;
  tail.bytes = new[rx_frame.bytes.size() - first];
  foreach (tail.bytes[index]) tail.bytes[index] = rx_frame.bytes[first+index];
  tail.bad = rx_frame.bad;
  tail.ts = mfh_ts_rx_ts_t'({$urandom, $urandom, $urandom, $urandom});
  tail.label = {rx_frame.label, "_tail"};
  rx_frame = tail;
  rx_beat = 0;
endtask

// RX FRAME MIX
function automatic PtpSpec good_spec(bit vlan);
  int unsigned kinds[3] = '{MSG_SYNC, MSG_FOLLOW_UP, MSG_DELAY_RESP};
  PtpSpec spec = new(kinds[$urandom%3], vlan);
  return spec;
endfunction

// A frame of any kind: good messages, each defect, other messages and
// other traffic, one beat to many
function automatic RxFrame random_rx_frame(int unsigned beats_hint);
  PtpSpec spec = good_spec(1'($urandom));
  case ($urandom % 16)
    0: spec.bad = 1'b1;
    1: spec.version = pick(0, 15);
    2: spec.msg_length = pick(40, 60);
    3: spec.frame_length = pick(1, spec.h() + spec.right_length());
    4: spec.body_ns = 32'(1_000_000_000 + ($urandom % 8));
    5: spec.domain = 8'($urandom);
    6: spec.source_port[pick(0, 79)] ^= 1'b1;
    7: spec.requesting_port[pick(0, 79)] ^= 1'b1;
    8: spec.ts_valid = 1'b0;
    9: spec.msg_type = pick(0, 15);
    10: spec.ethertype = 16'($urandom);
    11: return random_bytes_frame(pick(1, 200));
    default: ;
  endcase
  if (spec.frame_length < 0 && beats_hint > 1) begin
    spec.frame_length = pick((beats_hint - 1) * TS_KEEP_W + 1, beats_hint * TS_KEEP_W);
  end
  return spec.build();
endfunction

function automatic int unsigned random_beats();
  case ($urandom % 6)
    0, 1: return 1;
    2, 3: return 2;
    default: return pick(3, 25);
  endcase
endfunction

// RX TESTS
task automatic test_rx_messages(bit vlan, string name);
  begin_test();
  randomize_cfg(vlan);
  for (int round = 0; round < 40; round++) begin
    PtpSpec sync_one = new(MSG_SYNC, vlan);
    PtpSpec sync_two = new(MSG_SYNC, vlan);
    PtpSpec follow_up = new(MSG_FOLLOW_UP, vlan);
    PtpSpec resp = new(MSG_DELAY_RESP, vlan);
    sync_one.two_step = 1'b0;
    sync_two.two_step = 1'b1;
    rx_send(sync_one.build(), "sync_one_step");
    rx_send(sync_two.build(), "sync_two_step");
    rx_send(follow_up.build(), "follow_up");
    rx_send(resp.build(), "delay_resp");
  end
  rx_counts.delete();
  rx_drain();
  if (rx_counts[RX_MSG] != 160) error($sformatf("%0d messages, expected 160", rx_counts[RX_MSG]));
  end_test(name, $sformatf(" (%0d messages)", rx_counts[RX_MSG]));
endtask

// Each check alone and next to the one it must win over. The model's
// outcome is compared with the intended one so that every case does what
// its name says.
task automatic rx_case(PtpSpec spec, rx_outcome_e intended, string label);
  RxFrame      frame = spec.build();
  mfh_ts_msg_t unused;
  rx_outcome_e outcome = classify(frame, unused);
  if (outcome != intended) begin
    error($sformatf("case %s builds outcome %s, not %s", label, outcome.name(), intended.name()));
  end
  rx_send(frame, label);
endtask

task automatic test_rx_checks(bit vlan, string name);
  PtpSpec spec;
  int unsigned h = vlan ? 18 : 14;
  begin_test();
  randomize_cfg(vlan);
  rx_counts.delete();

  spec = new(MSG_SYNC, vlan);
  spec.ethertype = 16'h0800;
  rx_case(spec, RX_IGNORE, "other_ethertype");
  spec = new(4'hB, vlan);
  rx_case(spec, RX_IGNORE, "announce");
  spec = new(MSG_DELAY_REQ, vlan);
  rx_case(spec, RX_IGNORE, "delay_req");
  spec = new(4'hB, vlan);
  spec.bad = 1'b1;
  rx_case(spec, RX_IGNORE, "bad_announce");

  spec = new(MSG_SYNC, vlan);
  spec.bad = 1'b1;
  rx_case(spec, RX_BAD, "bad_sync");
  spec = new(MSG_DELAY_RESP, vlan);
  spec.bad = 1'b1;
  spec.version = 3;
  spec.domain = ~cfg.domain;
  rx_case(spec, RX_BAD, "bad_over_malformed");

  spec = new(MSG_SYNC, vlan);
  spec.version = 1;
  rx_case(spec, RX_MALFORMED, "version_1");
  spec = new(MSG_FOLLOW_UP, vlan);
  spec.msg_length = 54;
  rx_case(spec, RX_MALFORMED, "follow_up_length_54");
  spec = new(MSG_DELAY_RESP, vlan);
  spec.msg_length = 44;
  rx_case(spec, RX_MALFORMED, "delay_resp_length_44");
  spec = new(MSG_SYNC, vlan);
  spec.frame_length = h + 43;
  rx_case(spec, RX_MALFORMED, "sync_one_byte_short");
  spec = new(MSG_SYNC, vlan);
  spec.frame_length = h + 44;
  rx_case(spec, RX_MSG, "sync_exact_length");
  spec = new(MSG_DELAY_RESP, vlan);
  spec.frame_length = h + 53;
  rx_case(spec, RX_MALFORMED, "delay_resp_one_byte_short");
  spec = new(MSG_DELAY_RESP, vlan);
  spec.frame_length = h + 54;
  rx_case(spec, RX_MSG, "delay_resp_exact_length");
  spec = new(MSG_FOLLOW_UP, vlan);
  spec.body_ns = 32'd1_000_000_000;
  rx_case(spec, RX_MALFORMED, "body_ns_one_second");
  spec = new(MSG_FOLLOW_UP, vlan);
  spec.body_ns = 32'd999_999_999;
  rx_case(spec, RX_MSG, "body_ns_largest");
  spec = new(MSG_SYNC, vlan);
  spec.frame_length = h + 1;
  rx_case(spec, RX_MALFORMED, "sync_type_byte_only");
  spec = new(MSG_SYNC, vlan);
  spec.frame_length = h;
  rx_case(spec, RX_IGNORE, "runt_without_type");
  spec = new(MSG_SYNC, vlan);
  spec.version = 3;
  spec.domain = ~cfg.domain;
  spec.ts_valid = 1'b0;
  rx_case(spec, RX_MALFORMED, "malformed_over_foreign");

  spec = new(MSG_SYNC, vlan);
  spec.domain = cfg.domain ^ 8'h80;
  rx_case(spec, RX_FOREIGN, "domain");
  spec = new(MSG_FOLLOW_UP, vlan);
  spec.source_port[0] ^= 1'b1;
  rx_case(spec, RX_FOREIGN, "source_port_number");
  spec = new(MSG_DELAY_RESP, vlan);
  spec.source_port[79] ^= 1'b1;
  rx_case(spec, RX_FOREIGN, "source_clock_identity");
  spec = new(MSG_DELAY_RESP, vlan);
  spec.requesting_port[40] ^= 1'b1;
  rx_case(spec, RX_FOREIGN, "requesting_port");
  spec = new(MSG_FOLLOW_UP, vlan);
  spec.requesting_port[40] ^= 1'b1;
  rx_case(spec, RX_MSG, "requesting_port_not_checked");
  spec = new(MSG_SYNC, vlan);
  spec.domain = ~cfg.domain;
  spec.ts_valid = 1'b0;
  rx_case(spec, RX_FOREIGN, "foreign_over_no_ts");

  spec = new(MSG_SYNC, vlan);
  spec.ts_valid = 1'b0;
  rx_case(spec, RX_NO_TS, "sync_no_ts");
  spec = new(MSG_FOLLOW_UP, vlan);
  spec.ts_valid = 1'b0;
  rx_case(spec, RX_MSG, "follow_up_no_ts");
  spec = new(MSG_DELAY_RESP, vlan);
  spec.ts_valid = 1'b0;
  rx_case(spec, RX_MSG, "delay_resp_no_ts");

  rx_drain();
  end_test(name, $sformatf(" (bad %0d, malformed %0d, foreign %0d, no_ts %0d, messages %0d)",
                           rx_counts[RX_BAD], rx_counts[RX_MALFORMED], rx_counts[RX_FOREIGN],
                           rx_counts[RX_NO_TS], rx_counts[RX_MSG]));
endtask

task automatic test_rx_lengths();
  begin_test();
  randomize_cfg(1'b0);
  rx_counts.delete();
  // one-beat Syncs in every cycle
  for (int index = 0; index < 64; index++) begin
    PtpSpec spec = new(MSG_SYNC, 1'($urandom));
    rx_send(spec.build(), "one_beat_sync");
  end
  // two-beat Delay_Resps in every other cycle
  for (int index = 0; index < 64; index++) begin
    PtpSpec spec = new(MSG_DELAY_RESP, 1'($urandom));
    spec.frame_length = pick(spec.h() + 54, 128);
    rx_send(spec.build(), "two_beat_delay_resp");
  end
  for (int index = 0; index < 1500; index++) begin
    rx_send(random_rx_frame(random_beats()), "mixed");
  end
  rx_drain();
  end_test("rx_lengths_back_to_back", $sformatf(
           " (%0d messages, %0d bad, %0d malformed, %0d foreign, %0d no_ts, %0d ignored)",
           rx_counts[RX_MSG], rx_counts[RX_BAD], rx_counts[RX_MALFORMED], rx_counts[RX_FOREIGN],
           rx_counts[RX_NO_TS], rx_counts[RX_IGNORE]));
endtask

task automatic test_rx_gaps();
  begin_test();
  randomize_cfg(1'b1);
  rx_gap_pct = 30;
  for (int index = 0; index < 800; index++) rx_send(random_rx_frame(random_beats()), "gapped");
  rx_drain();
  end_test("rx_idle_cycles");
endtask

task automatic test_rx_phase();
  begin_test();
  for (int round = 0; round < 8; round++) begin
    randomize_cfg(1'($urandom));
    rx_counts.delete();
    for (int index = 0; index < 300; index++) begin
      PtpSpec spec = new(MSG_SYNC, 1'($urandom));
      rx_send(spec.build(), "phase");
    end
    rx_drain();
    if (rx_counts[RX_MSG] != 300) error("not every Sync was taken");
  end
  end_test("rx_t2_random_phase", " (2400 Syncs, 8 settings)");
endtask

// Frames the MAC marked bad, of every length, just before a Sync. The Sync
// must carry its own timestamp.
task automatic test_rx_bad_before_sync();
  begin_test();
  randomize_cfg(1'b0);
  for (int index = 0; index < 100; index++) begin
    PtpSpec bad_frame = good_spec(1'($urandom));
    PtpSpec sync = new(MSG_SYNC, 1'($urandom));
    bad_frame.bad = 1'b1;
    bad_frame.frame_length = pick(60, 1600);
    rx_send(bad_frame.build(), "bad_frame");
    rx_send(sync.build(), "sync_after_bad");
  end
  rx_drain();
  end_test("rx_bad_frame_before_sync");
endtask

task automatic test_rx_reset();
  begin_test();
  randomize_cfg(1'b1);
  for (int round = 0; round < 4; round++) begin
    for (int index = 0; index < 60; index++) rx_send(random_rx_frame(pick(3, 10)), "before_reset");
    repeat (pick(50, 200)) @(posedge clk);
    while (!(rx_frame != null && rx_beat > 0)) @(posedge clk);
    reset_pulse(pick(1, 5));
    rx_drain();
  end
  end_test("rx_reset_mid_frame");
endtask

// TX TESTS
task automatic tx_random_traffic(int unsigned frames);
  for (int index = 0; index < frames; index++) tx_send(random_tx_frame(random_frame_beats()));
endtask

task automatic test_tx_full_rate();
  longint start;
  longint beats;
  begin_test();
  randomize_cfg(1'b0);
  tx_random_traffic(300);
  beats = 0;
  foreach (tx_queue[index]) beats += tx_queue[index].data.size();
  start = cycle;
  tx_drain();
  end_test("tx_full_rate", $sformatf(" (%0d beats, %0d cycles with drain, %0d bubbles)", beats,
                                      cycle - start, bubbles));
endtask

task automatic test_tx_backpressure();
  int unsigned ready[4] = '{10, 50, 90, 70};
  int unsigned gap[4] = '{0, 0, 30, 10};
  begin_test();
  randomize_cfg(1'b1);
  for (int round = 0; round < 4; round++) begin
    tx_ready_pct = ready[round];
    tx_gap_pct = gap[round];
    report_pct = 5;
    tx_random_traffic(150);
    tx_drain();
  end
  end_test("tx_random_backpressure", $sformatf(" (%0d bubbles)", bubbles));
endtask

task automatic test_tx_dreq_random();
  int unsigned requests = 0;
  logic [SEQ_W-1:0] seq = SEQ_W'($urandom);
  begin_test();
  randomize_cfg(1'($urandom));
  tx_ready_pct = 70;
  tx_gap_pct = 10;
  tx_random_traffic(600);
  // each request after the one before has left, so none is replaced
  while (tx_queue.size() > 20) begin
    while (dreq_expect.size() != 0) @(posedge clk);
    repeat (pick(1, 100)) @(posedge clk);
    dreq_pulse(seq);
    seq++;
    requests++;
  end
  tx_drain();
  if (dreq_sent != requests) error($sformatf("%0d Delay_Reqs for %0d requests", dreq_sent, requests));
  if (dreq_counted != dreq_sent) error("DELAY_REQ_TX count differs");
  end_test("tx_dreq_between_frames", $sformatf(" (%0d Delay_Reqs)", dreq_sent));
endtask

// The Delay_Req becomes pending in the cycle an egress first beat is first
// offered, between frames. The beat must wait that cycle.
task automatic test_tx_dreq_first_beat();
  int unsigned waited = 0;
  begin_test();
  randomize_cfg(1'b0);
  for (int round = 0; round < 20; round++) begin
    tx_ready_pct = (round < 10) ? 100 : 40;
    tx_drain();
    @(posedge clk);
    #0.5;
    dreq_valid = 1'b1;
    dreq_seq = SEQ_W'(round);
    @(posedge clk);
    #0.5;
    dreq_valid = 1'b0;
    tx_send(random_tx_frame(pick(1, 4)));
    @(posedge clk);
    if (!s_tvalid) error("first beat not offered in the cycle the Delay_Req is pending");
    else if (s_tready) error("first beat taken in the cycle a Delay_Req is pending");
    else waited++;
  end
  // and the other order: a first beat taken one cycle before the request
  for (int round = 0; round < 20; round++) begin
    tx_drain();
    tx_send(random_tx_frame(pick(1, 4)));
    @(posedge clk);
    #0.5;
    dreq_valid = 1'b1;
    dreq_seq = SEQ_W'(100 + round);
    @(posedge clk);
    #0.5;
    dreq_valid = 1'b0;
  end
  tx_drain();
  if (dreq_sent != 40) error($sformatf("%0d Delay_Reqs for 40 requests", dreq_sent));
  end_test("tx_dreq_first_beat_same_cycle");
endtask

// A 9,000-byte frame is 141 beats. A request in its middle leaves right
// after its last beat.
task automatic test_tx_dreq_jumbo();
  TxFrame jumbo;
  int unsigned at;
  begin_test();
  randomize_cfg(1'b1);
  for (int round = 0; round < 4; round++) begin
    tx_ready_pct = (round % 2 == 0) ? 100 : 60;
    tx_drain();
    jumbo = random_tx_frame(141);
    jumbo.keep[140] = TS_KEEP_W'((128'd1 << (JUMBO_BYTES - 140 * TS_KEEP_W)) - 1);
    tx_send(jumbo);
    tx_random_traffic(3);
    at = pick(1, 100);
    while (!(tx_frame == jumbo && tx_beat >= at)) @(posedge clk);
    dreq_pulse(SEQ_W'(round));
  end
  tx_drain();
  if (dreq_sent != 4) error($sformatf("%0d Delay_Reqs for 4 requests", dreq_sent));
  end_test("tx_dreq_during_jumbo_frame");
endtask

task automatic test_tx_dreq_replaced();
  begin_test();
  randomize_cfg(1'b0);
  tx_ready_pct = 50;
  tx_send(random_tx_frame(40));
  tx_random_traffic(2);
  while (!(tx_frame != null && tx_beat >= 5)) @(posedge clk);
  dreq_pulse(16'h1111);
  repeat (3) @(posedge clk);
  dreq_pulse(16'h2222);
  tx_drain();
  if (dreq_sent != 1) error($sformatf("%0d Delay_Reqs, only the replacement should leave", dreq_sent));
  end_test("tx_dreq_replaced");
endtask

task automatic test_tx_dreq_contents(bit vlan, string name);
  begin_test();
  for (int round = 0; round < 16; round++) begin
    randomize_cfg(vlan);
    tx_ready_pct = pick(30, 100);
    tx_random_traffic(3);
    repeat (pick(1, 20)) @(posedge clk);
    dreq_pulse(SEQ_W'($urandom));
    tx_drain();
  end
  if (dreq_sent != 16) error($sformatf("%0d Delay_Reqs for 16 requests", dreq_sent));
  end_test(name);
endtask

task automatic test_tx_reports();
  begin_test();
  for (int round = 0; round < 8; round++) begin
    randomize_cfg(1'b0);
    if (round == 0) cfg.tx_latency = '1;
    if (round == 1) cfg.inc_nominal = '1;
    report_pct = 30;
    repeat (500) @(posedge clk);
    report_pct = 0;
    tx_drain();
  end
  end_test("tx_reports_to_t3");
endtask

task automatic test_tx_reset();
  begin_test();
  randomize_cfg(1'b1);
  tx_ready_pct = 60;
  report_pct = 5;
  for (int round = 0; round < 4; round++) begin
    tx_send(random_tx_frame(pick(10, 30)));
    tx_random_traffic(5);
    while (!(tx_frame != null && tx_beat >= 3)) @(posedge clk);
    if (round % 2 == 1) dreq_pulse(SEQ_W'(round));
    reset_pulse(pick(1, 5));
    // the cut frame's next beat is offered in the first cycle after reset
    @(posedge clk);
    if (!s_tvalid) error("no beat offered in the first cycle after reset");
    report_pct = 0;
    tx_drain();
    report_pct = 5;
  end
  report_pct = 0;
  end_test("tx_reset_mid_frame");
endtask

// SCHEDULER RESET
// The scheduler drops its frame at once when it is reset. The merge sees the
// reset on egress_run_i some cycles later and sees its end some cycles after
// the scheduler, as through the synchronizers of mfh_ts_top.
task automatic sched_reset_begin(int unsigned lag);
  @(posedge clk);
  #0.5;
  sched_reset = 1'b1;
  repeat (lag) @(posedge clk);
  #0.5;
  egress_run = 1'b0;
endtask

task automatic sched_reset_end(int unsigned lag);
  @(posedge clk);
  #0.5;
  sched_reset = 1'b0;
  repeat (lag) @(posedge clk);
  #0.5;
  egress_run = 1'b1;
endtask

task automatic test_tx_sched_reset();
  TxFrame jumbo;
  int unsigned sent;
  begin_test();
  randomize_cfg(1'b0);

  // A 141-beat frame cut after 40 beats, a Delay_Req in the next cycle, the
  // scheduler idle for 20,000 cycles, then a 3-beat frame
  jumbo = random_tx_frame(141);
  tx_send(jumbo);
  while (!(tx_frame == jumbo && tx_beat >= 40)) @(posedge clk);
  sched_reset_begin(2);
  dreq_pulse(16'h0AAA);
  repeat (20_000) @(posedge clk);
  if (closes_seen != 1) error("the cut frame was not closed");
  if (dreq_sent != 1) error("no Delay_Req while the scheduler was in reset");
  sched_reset_end(2);
  tx_send(random_tx_frame(3));
  tx_drain();

  // Cuts at any beat, with backpressure, short resets and Delay_Reqs around
  for (int round = 0; round < 60; round++) begin
    TxFrame frame = random_tx_frame(pick(1, 12));
    tx_ready_pct = (round % 3 == 0) ? 100 : pick(5, 90);
    tx_gap_pct = (round % 4 == 0) ? 0 : pick(0, 30);
    tx_send(frame);
    tx_random_traffic(pick(0, 2));
    sent = pick(0, frame.data.size() - 1);
    while (!(tx_frame == frame && tx_beat >= sent) && tx_queue.size() != 0) @(posedge clk);
    if (chance(50)) dreq_pulse(SEQ_W'(round));
    sched_reset_begin(pick(0, 2));
    if (chance(30)) dreq_pulse(SEQ_W'(1000 + round));
    repeat (pick(0, 20)) @(posedge clk);
    sched_reset_end(pick(0, 2));
    tx_random_traffic(pick(1, 3));
    if (chance(30)) dreq_pulse(SEQ_W'(2000 + round));
    tx_drain();
  end
  if (closes_seen != closes) error($sformatf("%0d frames closed, expected %0d", closes_seen, closes));
  end_test("tx_scheduler_reset_mid_frame", $sformatf(" (%0d frames closed, %0d Delay_Reqs)", closes,
                                                      dreq_sent));
endtask

// RUN
initial begin
  void'($urandom(SEED));
  rst_n = 1'b0;
  cycle = 0;
  cfg = '0;
  rx_latency = -1;
  t3_latency = -1;
  dreq_valid = 1'b0;
  dreq_seq = '0;
  s_tvalid = 1'b0;
  s_taken = 1'b0;
  sched_reset = 1'b0;
  egress_run = 1'b1;
  m_tready = 1'b0;
  in_between = 1'b1;
  out_between = 1'b1;
  begin_test();
  repeat (4) @(posedge clk);
  #0.5;
  rst_n = 1'b1;

  test_rx_messages(1'b0, "rx_messages_untagged");
  test_rx_messages(1'b1, "rx_messages_tagged");
  test_rx_checks(1'b0, "rx_checks_untagged");
  test_rx_checks(1'b1, "rx_checks_tagged");
  test_rx_lengths();
  test_rx_gaps();
  test_rx_phase();
  test_rx_bad_before_sync();
  test_rx_reset();

  test_tx_full_rate();
  test_tx_backpressure();
  test_tx_dreq_random();
  test_tx_dreq_first_beat();
  test_tx_dreq_jumbo();
  test_tx_dreq_replaced();
  test_tx_dreq_contents(1'b0, "tx_dreq_contents_untagged");
  test_tx_dreq_contents(1'b1, "tx_dreq_contents_tagged");
  test_tx_reports();
  test_tx_reset();
  test_tx_sched_reset();

  print_totals();
  $finish;
end

initial begin
  repeat (WATCHDOG) @(posedge clk);
  $display("FAIL ts_rxtx_watchdog no end after %0d cycles", WATCHDOG);
  print_totals(1);
  $finish;
end
