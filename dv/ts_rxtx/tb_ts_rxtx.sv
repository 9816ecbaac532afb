// Unit testbench of mfh_ts_rx and mfh_ts_tx with MAC, scheduler and exchange models.
`timescale 1ns / 1ps

module tb_ts_rxtx;
  import mfh_ts_pkg::*;
  import mfh_unit_result_pkg::*;

  parameter int unsigned SEED = 1;

  localparam int WATCHDOG = 400_000;
  localparam int MAX_REPORTS = 10;  // error lines printed per test
  localparam int MAX_RX_LATENCY = 8;
  localparam longint ONE_SECOND = 64'd1_000_000_000 * 65536;
  localparam int JUMBO_BYTES = 9000;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  mfh_ts_cfg_t                         cfg;
  logic              [  TS_BEAT_W-1:0] rx_tdata;
  logic              [  TS_KEEP_W-1:0] rx_tkeep;
  logic                                rx_tlast;
  logic                                rx_tvalid;
  logic                                rx_tuser;
  mfh_ts_rx_ts_t                       rx_ts;
  logic                                msg_valid;
  mfh_ts_msg_t                         msg;
  logic              [TS_COUNTERS-1:0] rx_cnt_ev;

  logic              [  TS_BEAT_W-1:0] s_tdata;
  logic              [  TS_KEEP_W-1:0] s_tkeep;
  logic                                s_tlast;
  logic                                s_tuser;
  logic                                s_tvalid;
  logic                                s_tready;
  logic                                egress_run;  // the scheduler is out of reset, synchronized
  logic              [  TS_BEAT_W-1:0] m_tdata;
  logic              [  TS_KEEP_W-1:0] m_tkeep;
  logic                                m_tlast;
  mfh_ts_tx_user_t                     m_tuser;
  logic                                m_tvalid;
  logic                                m_tready;
  logic                                report_valid;
  mfh_ts_tx_report_t                   report;
  logic                                dreq_valid;
  logic              [      SEQ_W-1:0] dreq_seq;
  logic                                t3_valid;
  mfh_ts_t3_t                          t3;
  logic              [TS_COUNTERS-1:0] tx_cnt_ev;

  mfh_ts_rx u_rx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .rx_tdata_i (rx_tdata),
      .rx_tkeep_i (rx_tkeep),
      .rx_tlast_i (rx_tlast),
      .rx_tvalid_i(rx_tvalid),
      .rx_tuser_i (rx_tuser),
      .rx_ts_i    (rx_ts),
      .msg_valid_o(msg_valid),
      .msg_o      (msg),
      .cnt_ev_o   (rx_cnt_ev)
  );

  mfh_ts_tx u_tx (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tkeep_i (s_tkeep),
      .s_axis_tlast_i (s_tlast),
      .s_axis_tuser_i (s_tuser),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .egress_run_i   (egress_run),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tkeep_o (m_tkeep),
      .m_axis_tlast_o (m_tlast),
      .m_axis_tuser_o (m_tuser),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tready_i(m_tready),
      .tx_ts_valid_i  (report_valid),
      .tx_ts_i        (report),
      .dreq_valid_i   (dreq_valid),
      .dreq_seq_i     (dreq_seq),
      .t3_valid_o     (t3_valid),
      .t3_o           (t3),
      .cnt_ev_o       (tx_cnt_ev)
  );

  // The proof's port-level order check runs here on every TX test, on a
  // beat chosen at random whenever none is watched
  logic track;

  always @(negedge clk) track = 1'($urandom);

  ts_tx_order_check u_order_check (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tkeep_i (s_tkeep),
      .s_axis_tlast_i (s_tlast),
      .s_axis_tuser_i (s_tuser),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_i(s_tready),
      .egress_run_i   (egress_run),
      .close_i        (u_tx.send_close),
      .m_axis_tdata_i (m_tdata),
      .m_axis_tkeep_i (m_tkeep),
      .m_axis_tlast_i (m_tlast),
      .m_axis_tuser_i (m_tuser),
      .m_axis_tvalid_i(m_tvalid),
      .m_axis_tready_i(m_tready),
      .track_i        (track),
      .inflight_o     (),
      .track_valid_o  (),
      .track_ahead_o  (),
      .track_data_o   (),
      .track_keep_o   (),
      .track_last_o   (),
      .track_discard_o(),
      .m_between_o    (),
      .in_between_o   (),
      .cut_o          ()
  );

  // ERRORS
  int errors;

  function automatic void error(string text);
    if (errors < MAX_REPORTS) $display("  error at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // RANDOM HELPERS
  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [79:0] random80();
    return 80'({$urandom, $urandom, $urandom});
  endfunction

  function automatic logic [TS_BEAT_W-1:0] random_beat();
    logic [TS_BEAT_W-1:0] value;
    for (int word = 0; word < TS_BEAT_W / 32; word++) value[32*word+:32] = $urandom;
    return value;
  endfunction

  // A stamp as the PHC bus would latch it, nanoseconds below 10^9
  function automatic mfh_ts_stamp_t random_stamp();
    mfh_ts_stamp_t stamp;
    stamp.epoch = EPOCH_W'($urandom);
    stamp.sec   = SEC_W'({$urandom, $urandom});
    case ($urandom % 4)
      0: stamp.ns = NS_W'(pick(0, 3));
      1: stamp.ns = NS_W'(999_999_996 + pick(0, 3));
      default: stamp.ns = NS_W'($urandom % 1_000_000_000);
    endcase
    stamp.frac = SFRAC_W'($urandom);
    return stamp;
  endfunction

  // TIMESTAMP ARITHMETIC
  // I(p) = (p x INC_NOMINAL) >> 24, then one normalization step
  function automatic mfh_ts_stamp_t expect_stamp(mfh_ts_stamp_t latched, int unsigned phase,
                                                 logic [INC_W-1:0] inc, longint correction);
    mfh_ts_stamp_t               result;
    longint                      value;
    longint unsigned             product;
    logic            [SEC_W-1:0] sec;
    product = longint'(phase) * longint'(inc);
    value = longint'(latched.ns) * 65536 + longint'(latched.frac) + longint'(product >> 24) +
        correction;
    sec = latched.sec;
    if (value < 0) begin
      value += ONE_SECOND;
      sec -= 1;
    end else if (value >= ONE_SECOND) begin
      value -= ONE_SECOND;
      sec += 1;
    end
    result.epoch = latched.epoch;
    result.sec = sec;
    result.ns = NS_W'(value / 65536);
    result.frac = SFRAC_W'(value % 65536);
    return result;
  endfunction

  // CONFIGURATION
  function automatic logic [INC_W-1:0] random_increment();
    longint nominal = 64'd3 << 32 | 64'h2000_0000;  // 3.125 ns
    case ($urandom % 3)
      0: return INC_W'(nominal);
      1: return INC_W'(nominal + longint'($urandom % 26_843_547) - 13_421_773);
      default: return {INC_NS_W'($urandom), FRAC_W'($urandom)};
    endcase
  endfunction

  task automatic randomize_cfg(bit vlan);
    cfg = '0;
    cfg.vlan_en = vlan;
    cfg.inc_nominal = random_increment();
    cfg.rx_latency = chance(30) ? LAT_W'($urandom) : LAT_W'($urandom % 2_000_000);
    cfg.tx_latency = chance(30) ? LAT_W'($urandom) : LAT_W'($urandom % 2_000_000);
    cfg.domain = 8'($urandom);
    cfg.parent_port = random80();
    cfg.own_port = random80();
    cfg.dst_mac = MAC_W'({$urandom, $urandom});
    cfg.src_mac = MAC_W'({$urandom, $urandom});
    cfg.vlan_tci = 16'($urandom);
  endtask

  // RX FRAMES
  typedef enum int {
    RX_IGNORE,
    RX_MSG,
    RX_BAD,
    RX_MALFORMED,
    RX_FOREIGN,
    RX_NO_TS
  } rx_outcome_e;

  class RxFrame;
    byte unsigned  bytes [];
    bit            bad;
    mfh_ts_rx_ts_t ts;
    string         label;
  endclass

  // One PTP message, fields as the master would send them, with defects set
  // by the tests
  class PtpSpec;
    logic [15:0] ethertype = ETYPE_PTP;
    bit vlan;
    int unsigned msg_type;
    int unsigned version = 2;
    int msg_length = -1;  // the right one
    logic [7:0] domain;
    logic [79:0] source_port;
    logic [79:0] requesting_port;
    logic [15:0] seq;
    logic [63:0] correction;
    logic [47:0] body_sec;
    logic [31:0] body_ns;
    bit two_step;
    int frame_length = -1;  // the message padded to 60 bytes
    bit bad;
    bit ts_valid = 1'b1;

    function new(int unsigned kind, bit tagged_frame);
      msg_type = kind;
      vlan = tagged_frame;
      domain = cfg.domain;
      source_port = cfg.parent_port;
      requesting_port = cfg.own_port;
      seq = 16'($urandom);
      correction = {$urandom, $urandom};
      body_sec = SEC_W'({$urandom, $urandom});
      body_ns = $urandom % 1_000_000_000;
      two_step = 1'($urandom);
    endfunction

    function int unsigned h();
      return vlan ? 18 : 14;
    endfunction

    function int unsigned right_length();
      return msg_type == MSG_DELAY_RESP ? 54 : 44;
    endfunction

    function RxFrame build();
      RxFrame       frame = new();
      int unsigned  length;
      byte unsigned message       [72];
      length = (frame_length >= 0) ? frame_length :
          ((h() + right_length() < 60) ? 60 : h() + right_length());
      foreach (message[index]) message[index] = 8'($urandom);
      put(message, 12, 2, vlan ? ETYPE_VLAN : ethertype);
      if (vlan) put(message, 16, 2, ethertype);
      message[h()]   = 8'({4'($urandom), 4'(msg_type)});
      message[h()+1] = 8'({4'($urandom), 4'(version)});
      put(message, h() + 2, 2, msg_length >= 0 ? msg_length : right_length());
      message[h()+4] = domain;
      message[h()+6] = 8'({6'($urandom), two_step, 1'($urandom)});
      put(message, h() + 8, 8, correction);
      put(message, h() + 20, 10, source_port);
      put(message, h() + 30, 2, seq);
      put(message, h() + 34, 6, body_sec);
      put(message, h() + 40, 4, body_ns);
      put(message, h() + 44, 10, requesting_port);
      frame.bytes = new[length];
      foreach (frame.bytes[index]) begin
        frame.bytes[index] = (index < 72) ? message[index] : 8'($urandom);
      end
      frame.bad = bad;
      frame.ts.valid = ts_valid;
      frame.ts.phase = PHASE_W'($urandom);
      frame.ts.stamp = random_stamp();
      return frame;
    endfunction

    static function void put(ref byte unsigned bytes[72], input int first, input int count,
                             input logic [79:0] value);
      for (int index = 0; index < count; index++) begin
        bytes[first+index] = value[8*(count-1-index)+:8];
      end
    endfunction
  endclass

  function automatic RxFrame random_bytes_frame(int unsigned length);
    RxFrame frame = new();
    frame.bytes = new[length];
    foreach (frame.bytes[index]) frame.bytes[index] = 8'($urandom);
    frame.bad = chance(10);
    frame.ts.valid = chance(90);
    frame.ts.phase = PHASE_W'($urandom);
    frame.ts.stamp = random_stamp();
    return frame;
  endfunction

  // RX REFERENCE
  function automatic longint unsigned field(RxFrame frame, int first, int count);
    longint unsigned value = 0;
    for (int index = 0; index < count; index++) begin
      value = (value << 8) | ((first + index < frame.bytes.size()) ? frame.bytes[first+index] : 0);
    end
    return value;
  endfunction

  function automatic logic [79:0] port_field(RxFrame frame, int first);
    return {16'(field(frame, first, 2)), 64'(field(frame, first + 2, 8))};
  endfunction

  function automatic rx_outcome_e classify(RxFrame frame, output mfh_ts_msg_t expected);
    int unsigned length = frame.bytes.size();
    int unsigned h;
    int unsigned msg_type;
    int unsigned right_length;
    expected = '0;
    if (length >= 14 && field(frame, 12, 2) == ETYPE_PTP) h = 14;
    else if (length >= 18 && field(frame, 12, 2) == ETYPE_VLAN && field(frame, 16, 2) == ETYPE_PTP)
      h = 18;
    else return RX_IGNORE;
    if (length < h + 1) return RX_IGNORE;
    msg_type = frame.bytes[h] & 4'hF;
    if (!(msg_type inside {MSG_SYNC, MSG_FOLLOW_UP, MSG_DELAY_RESP})) return RX_IGNORE;
    if (frame.bad) return RX_BAD;
    right_length = (msg_type == MSG_DELAY_RESP) ? 54 : 44;
    if ((field(
            frame, h + 1, 1
        ) & 4'hF) != 2 || field(
            frame, h + 2, 2
        ) != right_length || length < h + right_length || field(
            frame, h + 40, 4
        ) >= 1_000_000_000)
      return RX_MALFORMED;
    if (field(
            frame, h + 4, 1
        ) != cfg.domain || port_field(
            frame, h + 20
        ) != cfg.parent_port || (msg_type == MSG_DELAY_RESP && port_field(
            frame, h + 44
        ) != cfg.own_port))
      return RX_FOREIGN;
    if (msg_type == MSG_SYNC && !frame.ts.valid) return RX_NO_TS;
    expected.msg_type = mfh_ts_msg_e'(msg_type);
    expected.two_step = (msg_type == MSG_SYNC) && frame.bytes[h+6][1];
    expected.correction = field(frame, h + 8, 8);
    expected.seq_id = field(frame, h + 30, 2);
    expected.body.sec = field(frame, h + 34, 6);
    expected.body.ns = field(frame, h + 40, 4);
    expected.rx_stamp =
        expect_stamp(frame.ts.stamp, frame.ts.phase, cfg.inc_nominal, -longint'(cfg.rx_latency));
    return RX_MSG;
  endfunction

  // RX DRIVER
  // Beats go out in every cycle unless rx_gap_pct asks for idle cycles.
  // Bytes past a frame's end, ts on later beats and tuser on earlier beats
  // are random.
  typedef struct {
    rx_outcome_e outcome;
    mfh_ts_msg_t msg;
    longint      last_cycle;
    string       label;
  } rx_expect_t;

  RxFrame rx_queue[$];
  rx_expect_t rx_expect[$];
  RxFrame rx_frame;
  RxFrame rx_last_frame;  // frame whose last beat is on the port
  int rx_beat;
  int rx_gap_pct;
  int rx_latency;  // measured from the first outcome, then held
  int rx_counts[rx_outcome_e];

  task automatic rx_drive_idle();
    rx_tvalid = 1'b0;
    rx_tdata  = random_beat();
    rx_tkeep  = TS_KEEP_W'($urandom);
    rx_tlast  = 1'($urandom);
    rx_tuser  = 1'($urandom);
    rx_ts     = mfh_ts_rx_ts_t'({$urandom, $urandom, $urandom, $urandom});
  endtask

  bit rx_in_reset;  // reset seen at a falling edge and no beat sent since

  always @(negedge clk) begin
    if (!rst_n) begin
      rx_in_reset = 1'b1;
    end else if (rx_in_reset) begin
      rx_in_reset = 1'b0;
      cut_rx_frame();
    end
    if (rx_frame == null && rx_queue.size() != 0) begin
      rx_frame = rx_queue.pop_front();
      rx_beat  = 0;
    end
    if (rx_frame == null || chance(rx_gap_pct)) begin
      rx_drive_idle();
    end else begin
      int unsigned beats;
      int unsigned first;
      beats = (rx_frame.bytes.size() + TS_KEEP_W - 1) / TS_KEEP_W;
      first = rx_beat * TS_KEEP_W;
      rx_tvalid = 1'b1;
      rx_tdata = random_beat();
      rx_tkeep = '0;
      for (int index = 0; index < TS_KEEP_W; index++) begin
        if (first + index < rx_frame.bytes.size()) begin
          rx_tdata[8*index+:8] = rx_frame.bytes[first+index];
          rx_tkeep[index] = 1'b1;
        end
      end
      rx_tlast = (rx_beat == beats - 1);
      rx_tuser = rx_tlast ? rx_frame.bad : 1'($urandom);
      rx_ts = (rx_beat == 0) ? rx_frame.ts : mfh_ts_rx_ts_t'({$urandom, $urandom, $urandom, $urandom});
      rx_beat++;
      if (rx_tlast) begin
        rx_last_frame = rx_frame;
        rx_frame = null;
      end
    end
  end

  // RX MONITOR
  // Every frame's last beat gives the model's outcome, and every output is
  // matched to the oldest outcome that is not ignored.
  always @(posedge clk) begin
    if (rst_n) rx_monitor();
  end

  function automatic void rx_monitor();
    rx_outcome_e outcome;
    mfh_ts_msg_t expected;
    int          latency;
    if (msg_valid || (rx_cnt_ev != '0)) begin
      if (rx_expect.size() == 0) begin
        error($sformatf("RX output with no frame due (msg %0b, events %h)", msg_valid, rx_cnt_ev));
      end else begin
        rx_expect_t head = rx_expect.pop_front();
        latency = int'(cycle - head.last_cycle);
        if (rx_latency < 0) rx_latency = latency;
        if (latency != rx_latency || latency > MAX_RX_LATENCY) begin
          error($sformatf(
                "%s: decided %0d cycles after its last beat, others took %0d",
                head.label,
                latency,
                rx_latency
                ));
        end
        check_rx_output(head);
      end
    end
    while (rx_expect.size() != 0 && cycle - rx_expect[0].last_cycle >=
           ((rx_latency < 0) ? MAX_RX_LATENCY : rx_latency)) begin
      error($sformatf(
            "%s: no output for outcome %s", rx_expect[0].label, rx_expect[0].outcome.name()));
      void'(rx_expect.pop_front());
    end
    if (rx_tvalid && rx_tlast && rx_last_frame != null) begin
      outcome = classify(rx_last_frame, expected);
      rx_counts[outcome]++;
      if (outcome != RX_IGNORE) begin
        rx_expect.push_back('{outcome, expected, cycle, rx_last_frame.label});
      end
      rx_last_frame = null;
    end
  endfunction

  function automatic void check_rx_output(rx_expect_t head);
    logic [TS_COUNTERS-1:0] events = '0;
    case (head.outcome)
      RX_BAD: events[CNT_RX_BAD] = 1'b1;
      RX_MALFORMED: events[CNT_RX_MALFORMED] = 1'b1;
      RX_FOREIGN: events[CNT_RX_FOREIGN] = 1'b1;
      RX_NO_TS: events[CNT_RX_NO_TS] = 1'b1;
      default: ;
    endcase
    if (rx_cnt_ev != events || msg_valid != (head.outcome == RX_MSG)) begin
      error($sformatf(
            "%s: expected %s, got msg_valid %0b events %h",
            head.label,
            head.outcome.name(),
            msg_valid,
            rx_cnt_ev
            ));
    end else if (head.outcome == RX_MSG) begin
      mfh_ts_msg_t got = msg;
      if (head.msg.msg_type != MSG_SYNC) begin
        got.rx_stamp = head.msg.rx_stamp;
        got.two_step = head.msg.two_step;
      end
      if (got != head.msg) begin
        error($sformatf("%s: message %p, expected %p", head.label, msg, head.msg));
      end
    end
  endfunction

  // RX RUNS
  task automatic rx_send(RxFrame frame, string label);
    frame.label = label;
    rx_queue.push_back(frame);
  endtask

  task automatic rx_drain();
    int limit = 0;
    // look just after an edge, when the monitors have run
    do begin
      @(posedge clk);
      #1;
      limit++;
    end while ((rx_queue.size() != 0 || rx_frame != null || rx_expect.size() != 0) &&
               limit < 100_000);
    repeat (MAX_RX_LATENCY + 2) @(posedge clk);
  endtask

  // TX MODELS
  class TxFrame;
    logic [TS_BEAT_W-1:0] data   [];
    logic [TS_KEEP_W-1:0] keep   [];
    bit                   discard[];
  endclass

  typedef struct {
    logic [TS_BEAT_W-1:0] data;
    logic [TS_KEEP_W-1:0] keep;
    logic                 last;
    logic                 discard;
  } tx_beat_t;

  typedef struct {
    logic [SEQ_W-1:0] seq;
    longint           position;  // egress beats the MAC sees before it
  } dreq_expect_t;

  function automatic TxFrame random_tx_frame(int unsigned beats);
    TxFrame frame = new();
    int unsigned last_bytes = pick(1, TS_KEEP_W);
    bit discard = chance(20);
    frame.data = new[beats];
    frame.keep = new[beats];
    frame.discard = new[beats];
    foreach (frame.data[index]) begin
      frame.data[index] = random_beat();
      frame.keep[index] = '1;
      frame.discard[index] = chance(5) ? 1'($urandom) : discard;
    end
    frame.keep[beats-1] = TS_KEEP_W'((128'd1 << last_bytes) - 1);
    return frame;
  endfunction

  function automatic int unsigned random_frame_beats();
    case ($urandom % 8)
      0, 1, 2: return 1;
      3: return 2;
      4, 5: return pick(3, 8);
      default: return pick(9, 40);
    endcase
  endfunction

  // SCHEDULER MODEL
  // Offers beats in order and holds each one until it is taken. tx_gap_pct
  // leaves the port idle between beats.
  TxFrame tx_queue[$];
  TxFrame tx_frame;
  int tx_beat;
  int tx_gap_pct;
  int tx_ready_pct;
  bit s_taken;
  bit sched_reset;  // the scheduler is in reset, drops its frame and offers nothing

  always @(negedge clk) begin
    bit ready_before;
    if (sched_reset) begin
      s_taken  = 1'b0;
      s_tvalid = 1'b0;
      tx_frame = null;
    end
    if (s_taken) begin
      s_taken = 1'b0;
      tx_beat++;
      if (tx_beat == tx_frame.data.size()) tx_frame = null;
      s_tvalid = 1'b0;
    end
    if (!s_tvalid && !sched_reset) begin
      if (tx_frame == null && tx_queue.size() != 0) begin
        tx_frame = tx_queue.pop_front();
        tx_beat  = 0;
      end
      if (tx_frame != null && !chance(tx_gap_pct)) begin
        s_tvalid = 1'b1;
        s_tdata  = tx_frame.data[tx_beat];
        s_tkeep  = tx_frame.keep[tx_beat];
        s_tlast  = (tx_beat == tx_frame.data.size() - 1);
        s_tuser  = tx_frame.discard[tx_beat];
      end else begin
        s_tdata = random_beat();
        s_tkeep = TS_KEEP_W'($urandom);
        s_tlast = 1'($urandom);
        s_tuser = 1'($urandom);
      end
    end

    // MAC ready, with a check that it does not reach s_axis_tready_o
    ready_before = s_tready;
    m_tready = chance(tx_ready_pct);
    #0.1;
    if (rst_n && s_tready !== ready_before) error("s_axis_tready_o follows m_axis_tready_i");
  end

  // TX MONITOR
  tx_beat_t tx_expect[$];
  dreq_expect_t dreq_expect[$];
  longint in_egress;  // egress beats taken from the scheduler
  longint out_egress;  // egress beats taken by the MAC
  bit in_between;
  int in_frame_left;  // beats of the frame in progress still to be taken
  bit out_between;
  int dreq_sent;
  int dreq_counted;
  int bubbles;  // cycles with no beat for the MAC after the scheduler offered one
  bit offered_before;  // the scheduler offered a beat in the cycle before
  int reset_age;  // cycles since reset ended

  always @(posedge clk) reset_age <= rst_n ? reset_age + 1 : 0;
  bit expect_vlan_dreq;

  // A frame open at the merge's input when the merge sees the scheduler's
  // reset is ended by a beat with no bytes, last and discard set, and a
  // Delay_Req waiting for that frame follows it.
  int closes;
  int closes_seen;  // beats with no bytes at the MAC, which only a close gives here

  function automatic void tx_monitor();
    if (!egress_run && !in_between) begin
      foreach (dreq_expect[index]) begin
        if (dreq_expect[index].position > in_egress) dreq_expect[index].position = in_egress + 1;
      end
      tx_expect.push_back('{'0, '0, 1'b1, 1'b1});
      in_egress++;
      in_between = 1'b1;
      closes++;
    end
    if (s_tvalid && s_tready) begin
      tx_expect.push_back('{s_tdata, s_tkeep, s_tlast, s_tuser});
      in_egress++;
      in_between = s_tlast;
      in_frame_left = tx_frame.data.size() - tx_beat - 1;
      s_taken = 1'b1;
    end
    if (dreq_valid) begin
      dreq_expect.push_back('{dreq_seq, in_egress + (in_between ? 0 : in_frame_left)});
    end
    if (tx_cnt_ev[CNT_DELAY_REQ_TX]) dreq_counted++;
    if ((tx_cnt_ev & ~(TS_COUNTERS'(1) << CNT_DELAY_REQ_TX)) != '0)
      error("TX counts another unit's event");
    if (tx_cnt_ev[CNT_DELAY_REQ_TX] != (m_tvalid && m_tready && m_tuser.ts_req)) begin
      error("DELAY_REQ_TX not in the cycle the MAC takes the Delay_Req");
    end
    if (offered_before && reset_age >= 2 && !m_tvalid) begin
      bubbles++;
      error("no beat for the MAC although the scheduler offered one in the cycle before");
    end
    offered_before = s_tvalid && egress_run;
    if (m_tvalid && m_tready) begin
      if (m_tuser.ts_req) check_dreq();
      else check_egress();
    end
  endfunction

  function automatic void check_egress();
    tx_beat_t head;
    if (tx_expect.size() == 0) begin
      error("egress beat out that was never taken in");
      return;
    end
    head = tx_expect.pop_front();
    if (m_tdata != head.data || m_tkeep != head.keep || m_tlast != head.last ||
        m_tuser.discard != head.discard || m_tuser.tag != '0) begin
      error($sformatf(
            "egress beat %0d changed: keep %h last %0b user %h, expected keep %h last %0b discard %0b",
            out_egress,
            m_tkeep,
            m_tlast,
            m_tuser,
            head.keep,
            head.last,
            head.discard
            ));
    end
    out_egress++;
    out_between = m_tlast;
    if (m_tkeep == '0) closes_seen++;
  endfunction

  function automatic void check_dreq();
    dreq_expect_t    due;
    logic [TS_BEAT_W-1:0] data;
    logic [TS_KEEP_W-1:0] keep;
    dreq_sent++;
    if (!out_between) error("Delay_Req inside an egress frame");
    // a request replaced before it left is skipped
    while (dreq_expect.size() > 1 && dreq_expect[0].seq != m_tuser.tag)
    void'(dreq_expect.pop_front());
    if (dreq_expect.size() == 0 || dreq_expect[0].seq != m_tuser.tag) begin
      error($sformatf("Delay_Req %0d was not requested", m_tuser.tag));
      return;
    end
    due = dreq_expect.pop_front();
    if (out_egress != due.position) begin
      error($sformatf(
            "Delay_Req %0d after %0d egress beats, due after %0d", due.seq, out_egress, due.position
            ));
    end
    expected_dreq(due.seq, data, keep);
    if (m_tdata != data || m_tkeep != keep || !m_tlast || m_tuser.discard) begin
      error($sformatf(
            "Delay_Req %0d beat differs: keep %h last %0b discard %0b",
            due.seq,
            m_tkeep,
            m_tlast,
            m_tuser.discard
            ));
      for (int index = 0; index < TS_KEEP_W; index++) begin
        if (m_tdata[8*index+:8] != data[8*index+:8] && errors < MAX_REPORTS) begin
          $display("    byte %0d is %h, expected %h", index, m_tdata[8*index+:8], data[8*index+:8]);
        end
      end
    end
  endfunction

  // Delay_Req frame as laid out byte by byte in the specification
  function automatic void expected_dreq(logic [SEQ_W-1:0] seq, output logic [TS_BEAT_W-1:0] data,
                                        output logic [TS_KEEP_W-1:0] keep);
    byte unsigned frame[64];
    int unsigned h = cfg.vlan_en ? 18 : 14;
    foreach (frame[index]) frame[index] = 0;
    for (int index = 0; index < 6; index++) begin
      frame[index]   = cfg.dst_mac[8*(5-index)+:8];
      frame[6+index] = cfg.src_mac[8*(5-index)+:8];
    end
    if (cfg.vlan_en) begin
      frame[12] = 8'h81;
      frame[13] = 8'h00;
      frame[14] = cfg.vlan_tci[15:8];
      frame[15] = cfg.vlan_tci[7:0];
    end
    frame[h-2] = 8'h88;
    frame[h-1] = 8'hF7;
    frame[h]   = 8'h01;
    frame[h+1] = 8'h02;
    frame[h+2] = 8'd0;
    frame[h+3] = 8'd44;
    frame[h+4] = cfg.domain;
    for (int index = 0; index < 10; index++) frame[h+20+index] = cfg.own_port[8*(9-index)+:8];
    frame[h+30] = seq[15:8];
    frame[h+31] = seq[7:0];
    frame[h+32] = 8'h01;
    frame[h+33] = 8'h7F;
    foreach (frame[index]) data[8*index+:8] = frame[index];
    keep = '0;
    for (int index = 0; index < (cfg.vlan_en ? 62 : 60); index++) keep[index] = 1'b1;
  endfunction

  // REPORT MODEL
  typedef struct {
    mfh_ts_t3_t t3;
    longint     cycle;
  } t3_expect_t;

  t3_expect_t t3_expect[$];
  int t3_latency;
  int report_pct;

  always @(negedge clk) begin
    report_valid = rst_n && chance(report_pct);
    report.tag   = SEQ_W'($urandom);
    report.phase = PHASE_W'($urandom);
    report.stamp = random_stamp();
  end

  function automatic void report_monitor();
    if (t3_valid) begin
      if (t3_expect.size() == 0) begin
        error("t3 without a report");
      end else begin
        t3_expect_t head = t3_expect.pop_front();
        if (t3_latency < 0) t3_latency = int'(cycle - head.cycle);
        if (cycle - head.cycle != t3_latency) error("t3 latency changed");
        if (t3 != head.t3) error($sformatf("t3 %p, expected %p", t3, head.t3));
      end
    end
    if (report_valid) begin
      mfh_ts_t3_t expected;
      expected.tag = report.tag;
      expected.stamp =
          expect_stamp(report.stamp, report.phase, cfg.inc_nominal, longint'(cfg.tx_latency));
      t3_expect.push_back('{expected, cycle});
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      tx_monitor();
      report_monitor();
    end else begin
      offered_before = 1'b0;
    end
  end

  // TX RUNS
  task automatic tx_send(TxFrame frame);
    tx_queue.push_back(frame);
  endtask

  task automatic dreq_pulse(logic [SEQ_W-1:0] seq);
    @(negedge clk);
    dreq_valid = 1'b1;
    dreq_seq   = seq;
    @(negedge clk);
    dreq_valid = 1'b0;
    dreq_seq   = SEQ_W'($urandom);
  endtask

  task automatic tx_drain();
    int limit = 0;
    do begin
      @(posedge clk);
      #1;
      limit++;
    end while ((tx_queue.size() != 0 || tx_frame != null || tx_expect.size() != 0 ||
                dreq_expect.size() != 0 || t3_expect.size() != 0) && limit < 100_000);
    repeat (4) @(posedge clk);
    if (tx_expect.size() != 0) error($sformatf("%0d egress beats never left", tx_expect.size()));
    if (dreq_expect.size() != 0) error($sformatf("%0d Delay_Reqs never left", dreq_expect.size()));
    if (t3_expect.size() != 0) error($sformatf("%0d reports gave no t3", t3_expect.size()));
  endtask

  task automatic begin_test();
    errors = 0;
    rx_gap_pct = 0;
    tx_gap_pct = 0;
    tx_ready_pct = 100;
    report_pct = 0;
    dreq_sent = 0;
    dreq_counted = 0;
    bubbles = 0;
    closes = 0;
    closes_seen = 0;
  endtask

  task automatic end_test(string name, string detail = "");
    test_result(name, count_failure(errors, "errors"), detail);
  endtask

  `include "tests_ts_rxtx.svh"

endmodule
