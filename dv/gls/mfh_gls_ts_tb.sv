`timescale 1ns / 1ps
module mfh_gls_ts_tb;

  // SETUP
  localparam TEST_NAME = "gls_ts_one_exchange";
  localparam RESET_CYCLES = 12;
  localparam WATCHDOG_CYCLES = 3000;
  localparam MAX_ERRORS = 20;
  localparam SERVO_STEP_BOUND = 100;  // cycles from the Sync's last beat to the servo's step

  // Time in 2^-32 ns
  localparam signed [127:0] TICKS_NS = 128'h1_0000_0000;
  localparam signed [127:0] TICKS_SEC = 128'h3B9A_CA00_0000_0000;
  localparam signed [127:0] INC = 128'h3_2000_0000;  // INC_NOMINAL after reset, 3.125 ns
  localparam signed [127:0] TIME_LEAD = 128'h1F_4000_0000;  // 31.25 ns after reset
  localparam signed [127:0] STAMP_SEC = 128'sd65_536_000_000_000;  // one second in 2^-16 ns

  // Registers
  localparam [11:0] A_ID = 12'h000;
  localparam [11:0] A_CTRL = 12'h004;
  localparam [11:0] A_STATUS = 12'h008;
  localparam [11:0] A_CMD = 12'h00C;
  localparam [11:0] A_IRQ_STATUS = 12'h010;
  localparam [11:0] A_IRQ_ENABLE = 12'h014;
  localparam [11:0] A_STEP_SEC_LO = 12'h020;
  localparam [11:0] A_STEP_SEC_HI = 12'h024;
  localparam [11:0] A_STEP_NS = 12'h028;
  localparam [11:0] A_STEP_FRAC = 12'h02C;
  localparam [11:0] A_SNAP = 12'h030;
  localparam [11:0] A_RX_LATENCY = 12'h050;
  localparam [11:0] A_TX_LATENCY = 12'h054;
  localparam [11:0] A_ASYMMETRY = 12'h058;
  localparam [11:0] A_PPS_WIDTH = 12'h064;
  localparam [11:0] A_PARENT_CLOCK_LO = 12'h074;
  localparam [11:0] A_OWN_CLOCK_LO = 12'h080;
  localparam [11:0] A_SRC_MAC_LO = 12'h094;
  localparam [11:0] A_SRC_MAC_HI = 12'h098;
  localparam [11:0] A_DREQ_INTERVAL = 12'h0A0;
  localparam [11:0] A_T1 = 12'h100;
  localparam [11:0] A_T2 = 12'h110;
  localparam [11:0] A_T3 = 12'h120;
  localparam [11:0] A_T4 = 12'h130;
  localparam [11:0] A_MS = 12'h140;
  localparam [11:0] A_SM = 12'h148;
  localparam [11:0] A_PD = 12'h150;
  localparam [11:0] A_OFFSET = 12'h158;
  localparam [11:0] A_SAMPLE_RATE = 12'h160;
  localparam [11:0] A_SAMPLE_FLAGS = 12'h164;
  localparam [11:0] A_COUNTER = 12'h200;
  localparam COUNTERS = 25;

  localparam [31:0] CTRL_SERVO_EN = 32'h1;
  localparam [31:0] CTRL_DREQ_EN = 32'h4;
  localparam [31:0] CMD_SET = 32'h1;
  localparam [31:0] CMD_SNAPSHOT = 32'h4;
  localparam [31:0] CMD_SAMPLE = 32'h8;

  // Link and port settings
  localparam [31:0] RX_LATENCY = 32'd8_090_812;  // 123.456 ns in 2^-16 ns
  localparam [31:0] TX_LATENCY = 32'd2_981_888;  // 45.5 ns
  localparam signed [31:0] ASYMMETRY = -32'sd81_920;  // -1.25 ns
  localparam [31:0] PPS_WIDTH = 32'd4;
  localparam [31:0] DREQ_INTERVAL = 32'd200;
  localparam [7:0] DOMAIN = 8'd24;
  localparam [79:0] PARENT_PORT = 80'h00_1B_19_FF_FE_00_00_01_00_01;
  localparam [79:0] OWN_PORT = 80'h02_00_00_FF_FE_00_00_0A_00_01;
  localparam [47:0] DST_MAC = 48'h01_80_C2_00_00_0E;
  localparam [47:0] SRC_MAC = 48'h02_00_00_00_00_0A;

  // The PHC is set 300 ns before a second, so the rollover and its PPS pulse
  // fall between the first Sync and the Delay_Req.
  localparam [47:0] SET_SEC = 48'd1000;
  localparam [29:0] SET_NS = 30'd999_999_700;

  // Exchange
  localparam [15:0] SYNC_SEQ = 16'h0101;
  localparam [7:0] SYNC_PHASE = 8'h9C;
  localparam [7:0] SYNC2_PHASE = 8'h17;
  localparam [7:0] REPORT_PHASE = 8'h41;
  localparam signed [63:0] SYNC_CORRECTION = 64'sh1_8000;  // 1.5 ns
  localparam signed [63:0] FOLLOW_UP_CORRECTION = 64'sh2000;  // 0.125 ns
  localparam signed [63:0] DELAY_RESP_CORRECTION = 64'sh4000;  // 0.25 ns
  localparam signed [127:0] SYNC_GAP_NS = 128'sd5000;  // t2 - t1 of the two-step Sync
  localparam signed [127:0] SYNC2_GAP_NS = 128'sd4700;  // t2 - t1 of the one-step Sync
  localparam signed [127:0] RESP_GAP_NS = 128'sd4000;  // t4 - t3
  localparam RX_DELIVER = 5;  // cycles from the MAC's latch to the first beat on the tap
  localparam REPORT_LATCH = 3;  // cycles from the Delay_Req taken to the MAC's latch
  localparam REPORT_DELAY = 3;  // cycles from the latch to the report

  // DUT PORTS
  reg          clk;
  reg          rst_ni;
  wire [ 96:0] time_bus_o;
  wire [ 63:0] time_ns_o;
  wire         time_step_o;
  wire         pps_o;
  wire [ 31:0] rate_o;
  wire         lock_o;
  wire         irq_o;
  reg  [511:0] rx_tdata_i;
  reg  [ 63:0] rx_tkeep_i;
  reg          rx_tlast_i;
  reg          rx_tvalid_i;
  reg          rx_tuser_i;
  reg  [104:0] rx_ts_i;
  reg  [511:0] s_axis_tdata_i;
  reg  [ 63:0] s_axis_tkeep_i;
  reg          s_axis_tlast_i;
  reg          s_axis_tuser_i;
  reg          s_axis_tvalid_i;
  wire         s_axis_tready_o;
  wire [511:0] m_axis_tdata_o;
  wire [ 63:0] m_axis_tkeep_o;
  wire         m_axis_tlast_o;
  wire [ 17:0] m_axis_tuser_o;
  wire         m_axis_tvalid_o;
  reg          m_axis_tready_i;
  reg          tx_ts_valid_i;
  reg  [119:0] tx_ts_i;
  reg          psel_i;
  reg          penable_i;
  reg          pwrite_i;
  reg  [ 11:0] paddr_i;
  reg  [ 31:0] pwdata_i;
  reg  [  3:0] pstrb_i;
  reg  [  2:0] pprot_i;
  wire [ 31:0] prdata_o;
  wire         pready_o;
  wire         pslverr_o;

  mfh_ts_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .time_bus_o     (time_bus_o),
      .time_ns_o      (time_ns_o),
      .time_step_o    (time_step_o),
      .pps_o          (pps_o),
      .rate_o         (rate_o),
      .lock_o         (lock_o),
      .irq_o          (irq_o),
      .rx_tdata_i     (rx_tdata_i),
      .rx_tkeep_i     (rx_tkeep_i),
      .rx_tlast_i     (rx_tlast_i),
      .rx_tvalid_i    (rx_tvalid_i),
      .rx_tuser_i     (rx_tuser_i),
      .rx_ts_i        (rx_ts_i),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_rst_ni  (rst_ni),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .tx_ts_valid_i  (tx_ts_valid_i),
      .tx_ts_i        (tx_ts_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o)
  );

  // CLOCK AND CYCLE COUNT
  // Inputs change 0.2 ns after the rising edge that starts their cycle, and
  // outputs are sampled on the falling edge.
  reg     [63:0] cycle;
  integer        errors;
  reg            finished;

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) cycle = cycle + 1;

  task next_cycle;
    begin
      @(posedge clk);
      #0.2;
    end
  endtask

  task wait_until(input [63:0] target);
    begin
      while (cycle < target) next_cycle;
    end
  endtask

  task log_error(input [8*100-1:0] text);
    begin
      errors = errors + 1;
      if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %0s", cycle, text);
    end
  endtask

  // TIME ARITHMETIC
  // A stamp is {seconds 48, nanoseconds 30, fraction 16} without its epoch.
  function [93:0] stamp_of(input signed [127:0] total);
    reg signed [127:0] rest;
    reg signed [127:0] seconds;
    begin
      seconds = total / TICKS_SEC;
      rest = total - seconds * TICKS_SEC;
      stamp_of = {seconds[47:0], rest[61:32], rest[31:16]};
    end
  endfunction

  // Nanoseconds of a stamp, seconds included, in 2^-16 ns
  function signed [127:0] stamp_value(input [93:0] stamp);
    reg signed [127:0] seconds;
    reg signed [127:0] nanoseconds;
    reg signed [127:0] fraction;
    begin
      seconds = {80'b0, stamp[93:46]};
      nanoseconds = {98'b0, stamp[45:16]};
      fraction = {112'b0, stamp[15:0]};
      stamp_value = (seconds * 128'sd1_000_000_000 + nanoseconds) * 128'sd65536 + fraction;
    end
  endfunction

  // Local timestamp from a latched stamp, its phase and a latency in 2^-16 ns
  function [93:0] local_stamp(input [93:0] latched, input [7:0] phase,
                              input signed [127:0] latency);
    reg signed [127:0] value;
    reg signed [127:0] seconds;
    reg signed [127:0] rest;
    begin
      value = stamp_value(latched) + (({120'b0, phase} * INC) >>> 24) + latency;
      seconds = value / STAMP_SEC;
      rest = value - seconds * STAMP_SEC;
      local_stamp = {seconds[47:0], rest[45:16], rest[15:0]};
    end
  endfunction

  // Master timestamp {seconds 48, nanoseconds 30} from whole nanoseconds
  function [77:0] master_split(input signed [127:0] whole);
    reg signed [127:0] seconds;
    reg signed [127:0] nanoseconds;
    begin
      seconds = whole / 128'sd1_000_000_000;
      nanoseconds = whole - seconds * 128'sd1_000_000_000;
      master_split = {seconds[47:0], nanoseconds[29:0]};
    end
  endfunction

  function signed [127:0] whole_ns(input [93:0] stamp);
    whole_ns = stamp_value(stamp) / 128'sd65536;
  endfunction

  // x - y - c in 2^-16 ns, a master timestamp with fraction 0
  function signed [127:0] sample_of(input [93:0] x, input [93:0] y, input signed [63:0] correction);
    reg signed [127:0] wide_correction;
    begin
      wide_correction = {{64{correction[63]}}, correction};
      sample_of = stamp_value(x) - stamp_value(y) - wide_correction;
    end
  endfunction

  // PHC MODEL
  // The PHC counts INC from an anchor, the last reset or step. A SET is placed
  // at the cycle the specification gives, a servo step where the step bit shows
  // it, because the servo's latency is free within its bound.
  reg signed [127:0] anchor_total;
  reg        [ 63:0] anchor_cycle;
  reg        [  1:0] anchor_epoch;
  reg                model_on;
  reg                set_pending;
  reg        [ 63:0] set_cycle;
  reg signed [127:0] set_total;
  reg                servo_step_armed;
  reg signed [127:0] servo_adjust;
  reg        [ 63:0] servo_step_cycle;
  reg signed [127:0] history_total           [0:7];
  reg                history_step            [0:7];
  reg        [ 63:0] first_cycle_after_reset;
  reg        [ 47:0] previous_seconds;
  reg        [ 63:0] rollover_cycle;
  reg                rollover_seen;
  integer            rollovers;
  integer            pps_pulses;
  reg                pps_previous;
  reg        [ 31:0] pps_width;

  function signed [127:0] model_total(input [63:0] at_cycle);
    reg signed [127:0] elapsed;
    begin
      elapsed = {64'b0, at_cycle - anchor_cycle};
      model_total = anchor_total + elapsed * INC;
    end
  endfunction

  always @(negedge clk) begin : phc_check
    reg signed [127:0] expected_total;
    reg [93:0] expected_stamp;
    reg [96:0] expected_bus;
    reg expected_step;
    reg [63:0] expected_ns;
    reg expected_time_step;
    reg expected_pps;
    if (model_on) begin
      if (set_pending && cycle == set_cycle) begin
        anchor_total = set_total;
        anchor_cycle = cycle;
        anchor_epoch = anchor_epoch + 2'd1;
        set_pending  = 1'b0;
      end else if (servo_step_armed && time_bus_o[96] === 1'b1 && cycle != anchor_cycle) begin
        anchor_total = model_total(cycle) + servo_adjust;
        anchor_cycle = cycle;
        anchor_epoch = anchor_epoch + 2'd1;
        servo_step_armed = 1'b0;
        servo_step_cycle = cycle;
      end
      expected_total = model_total(cycle);
      expected_step  = cycle == anchor_cycle;
      expected_stamp = stamp_of(expected_total);
      expected_bus   = {expected_step, anchor_epoch, expected_stamp};
      if (time_bus_o !== expected_bus) begin
        errors = errors + 1;
        if (errors <= MAX_ERRORS) begin
          $display("ERROR cycle %0d: time bus step %b epoch %0d %0d s %0d ns frac 0x%04h", cycle,
                   time_bus_o[96], time_bus_o[95:94], time_bus_o[93:46], time_bus_o[45:16],
                   time_bus_o[15:0]);
          $display("ERROR cycle %0d: expected step %b epoch %0d %0d s %0d ns frac 0x%04h", cycle,
                   expected_step, anchor_epoch, expected_stamp[93:46], expected_stamp[45:16],
                   expected_stamp[15:0]);
        end
      end
      history_total[cycle%8] = expected_total;
      history_step[cycle%8]  = expected_step;

      // time_ns_o four cycles behind, with the lead
      if (cycle < first_cycle_after_reset + 4) begin
        expected_ns = 64'h0;
        expected_time_step = 1'b0;
      end else begin
        expected_ns = 64'((history_total[(cycle-4)%8] + TIME_LEAD) >>> 32);
        expected_time_step = history_step[(cycle-4)%8];
      end
      if (time_ns_o !== expected_ns || time_step_o !== expected_time_step) begin
        errors = errors + 1;
        if (errors <= MAX_ERRORS) begin
          $display("ERROR cycle %0d: time_ns_o %0d step %b, expected %0d step %b", cycle,
                   time_ns_o, time_step_o, expected_ns, expected_time_step);
        end
      end

      // PPS from each second reached by counting
      if (!expected_step && expected_stamp[93:46] != previous_seconds) begin
        rollover_cycle = cycle;
        rollover_seen  = 1'b1;
        rollovers      = rollovers + 1;
      end
      previous_seconds = expected_stamp[93:46];
      expected_pps = rollover_seen && pps_width != 0 && cycle - rollover_cycle < pps_width;
      if (pps_o !== expected_pps) log_error("pps_o differs from the PHC's seconds");
      if (pps_o === 1'b1 && pps_previous !== 1'b1) pps_pulses = pps_pulses + 1;
      pps_previous = pps_o;

      // No sample moves the rate or locks in this case
      if (rate_o !== 32'h0 || lock_o !== 1'b0) log_error("rate_o or lock_o moved");
    end
  end

  // CONTROL OUTPUTS KNOWN
  // Every control output must be 0 or 1 from the last cycles of reset on. Each
  // unknown one is named, with the first and last cycle it was unknown in.
  localparam CONTROLS = 12;

  reg            checking;
  integer        unknown_cycles;
  reg     [63:0] last_unknown_cycle;
  reg     [63:0] control_first_unknown[0:CONTROLS-1];
  reg     [63:0] control_last_unknown [0:CONTROLS-1];
  reg            control_seen_unknown [0:CONTROLS-1];

  function [8*16-1:0] control_name(input integer index);
    case (index)
      0: control_name = "s_axis_tready_o";
      1: control_name = "m_axis_tvalid_o";
      2: control_name = "m_axis_tlast_o";
      3: control_name = "m_axis_tuser_o";
      4: control_name = "time_bus_o step";
      5: control_name = "time_bus_o epoch";
      6: control_name = "time_step_o";
      7: control_name = "pps_o";
      8: control_name = "lock_o";
      9: control_name = "irq_o";
      10: control_name = "pready_o";
      default: control_name = "pslverr_o";
    endcase
  endfunction

  function [17:0] control_value(input integer index);
    case (index)
      0: control_value = {17'b0, s_axis_tready_o};
      1: control_value = {17'b0, m_axis_tvalid_o};
      2: control_value = {17'b0, m_axis_tlast_o};
      3: control_value = m_axis_tuser_o;
      4: control_value = {17'b0, time_bus_o[96]};
      5: control_value = {16'b0, time_bus_o[95:94]};
      6: control_value = {17'b0, time_step_o};
      7: control_value = {17'b0, pps_o};
      8: control_value = {17'b0, lock_o};
      9: control_value = {17'b0, irq_o};
      10: control_value = {17'b0, pready_o};
      default: control_value = {17'b0, pslverr_o};
    endcase
  endfunction

  always @(negedge clk) begin : known_check
    integer index;
    reg any;
    reg [17:0] value;
    any = 1'b0;
    for (index = 0; index < CONTROLS; index = index + 1) begin
      value = control_value(index);
      if (^value === 1'bx) begin
        any = 1'b1;
        if (checking) begin
          if (!control_seen_unknown[index]) control_first_unknown[index] = cycle;
          control_seen_unknown[index] = 1'b1;
          control_last_unknown[index] = cycle;
        end
        if (checking && unknown_cycles < MAX_ERRORS) begin
          $display("ERROR cycle %0d: control output %0s unknown (%b)", cycle, control_name(index),
                   value);
        end
      end
    end
    if (any) begin
      last_unknown_cycle = cycle;
      if (checking) begin
        unknown_cycles = unknown_cycles + 1;
        errors = errors + 1;
      end
    end
  end

  // APB MASTER
  `include "gls_apb_master.svh"

  task apb_expect(input [11:0] addr, input [31:0] expected);
    reg [31:0] data;
    reg slverr;
    begin
      apb_access(1'b0, addr, 32'h0, data, slverr);
      if (slverr !== 1'b0 || data !== expected) begin
        $display("ERROR cycle %0d: register 0x%03h reads 0x%08h (PSLVERR %b), expected 0x%08h",
                 cycle, addr, data, slverr, expected);
        errors = errors + 1;
      end
    end
  endtask

  task write_port(input [11:0] addr, input [79:0] port);
    begin
      apb_write(addr, port[47:16]);
      apb_write(addr + 12'h4, port[79:48]);
      apb_write(addr + 12'h8, {16'h0, port[15:0]});
    end
  endtask

  // Four registers of a sample time, with its epoch in the second
  task expect_time(input [11:0] addr, input [1:0] epoch, input [93:0] stamp);
    begin
      apb_expect(addr, stamp[77:46]);
      apb_expect(addr + 12'h4, {14'h0, epoch, stamp[93:78]});
      apb_expect(addr + 12'h8, {2'b0, stamp[45:16]});
      apb_expect(addr + 12'hC, {16'h0, stamp[15:0]});
    end
  endtask

  task expect_difference(input [11:0] addr, input signed [127:0] value);
    begin
      apb_expect(addr, value[31:0]);
      apb_expect(addr + 12'h4, {{16{value[47]}}, value[47:32]});
    end
  endtask

  // PTP FRAMES ON THE RECEIVE TAP
  // One or two beats, byte 0 in tdata[7:0], without a tag
  reg [7:0] frame[0:127];
  integer frame_length;

  task put_field(input integer at, input integer count, input [127:0] value);
    integer index;
    begin
      for (index = 0; index < count; index = index + 1) begin
        frame[at+index] = value[8*(count-1-index)+:8];
      end
    end
  endtask

  task build_ptp(input [3:0] msg_type, input two_step, input signed [63:0] correction,
                 input [15:0] seq_id, input [77:0] body, input [7:0] control);
    integer index;
    begin
      for (index = 0; index < 128; index = index + 1) frame[index] = 8'h00;
      put_field(0, 6, DST_MAC);
      put_field(6, 6, 48'h00_1B_19_00_00_01);
      put_field(12, 2, 16'h88F7);
      put_field(14, 1, {4'h0, msg_type});
      put_field(15, 1, 8'h02);
      put_field(16, 2, msg_type == 4'h9 ? 16'd54 : 16'd44);
      put_field(18, 1, DOMAIN);
      put_field(20, 1, {6'b0, two_step, 1'b0});
      put_field(22, 8, correction);
      put_field(34, 10, PARENT_PORT);
      put_field(44, 2, seq_id);
      put_field(46, 1, control);
      put_field(47, 1, 8'h7F);
      put_field(48, 6, body[77:30]);
      put_field(54, 4, {2'b0, body[29:0]});
      if (msg_type == 4'h9) begin
        put_field(58, 10, OWN_PORT);
        frame_length = 68;
      end else begin
        frame_length = 60;
      end
    end
  endtask

  task send_rx(input [104:0] rx_ts);
    integer beat;
    integer lane_byte;
    integer beats;
    begin
      beats = (frame_length + 63) / 64;
      for (beat = 0; beat < beats; beat = beat + 1) begin
        for (lane_byte = 0; lane_byte < 64; lane_byte = lane_byte + 1) begin
          rx_tdata_i[8*lane_byte+:8] = frame[64*beat+lane_byte];
          rx_tkeep_i[lane_byte] = 64 * beat + lane_byte < frame_length;
        end
        rx_tlast_i  = beat == beats - 1;
        rx_tvalid_i = 1'b1;
        rx_ts_i     = beat == 0 ? rx_ts : 105'h0;
        next_cycle;
      end
      rx_tdata_i  = 512'h0;
      rx_tkeep_i  = 64'h0;
      rx_tlast_i  = 1'b0;
      rx_tvalid_i = 1'b0;
      rx_ts_i     = 105'h0;
    end
  endtask

  // The MAC latches the time bus at its reference point
  reg [95:0] latched;

  task mac_latch;
    begin
      @(negedge clk);
      latched = time_bus_o[95:0];
      next_cycle;
    end
  endtask

  // EGRESS SOURCE
  // One two-beat frame with the discard bit set passes the merge unchanged.
  localparam EGRESS_BEATS = 2;
  localparam [63:0] EGRESS_LAST_KEEP = 64'h0000_000F_FFFF_FFFF;

  function [511:0] egress_beat(input integer beat);
    integer lane;
    begin
      for (lane = 0; lane < 16; lane = lane + 1) begin
        egress_beat[32*lane+:32] = {8'hE5, 8'(beat), 8'(lane), 8'h3C};
      end
    end
  endfunction

  task send_egress;
    integer beat;
    begin
      for (beat = 0; beat < EGRESS_BEATS; beat = beat + 1) begin
        s_axis_tdata_i  = egress_beat(beat);
        s_axis_tkeep_i  = beat == EGRESS_BEATS - 1 ? EGRESS_LAST_KEEP : {64{1'b1}};
        s_axis_tlast_i  = beat == EGRESS_BEATS - 1;
        s_axis_tuser_i  = 1'b1;
        s_axis_tvalid_i = 1'b1;
        @(negedge clk);
        while (s_axis_tready_o !== 1'b1) begin
          next_cycle;
          @(negedge clk);
        end
        next_cycle;
      end
      s_axis_tdata_i  = 512'h0;
      s_axis_tkeep_i  = 64'h0;
      s_axis_tlast_i  = 1'b0;
      s_axis_tuser_i  = 1'b0;
      s_axis_tvalid_i = 1'b0;
    end
  endtask

  // MAC TRANSMIT SINK
  // The egress frame first, then exactly one Delay_Req with sequenceId 0.
  integer    egress_seen;
  integer    delay_reqs_seen;
  reg [63:0] delay_req_cycle;
  reg [511:0] delay_req_data;


  always @(negedge clk) begin : transmit_sink
    if (checking && m_axis_tvalid_o === 1'b1 && m_axis_tready_i === 1'b1) begin
      if (m_axis_tuser_o[17] === 1'b1) begin
        if (delay_reqs_seen != 0 || egress_seen != EGRESS_BEATS) begin
          log_error("Delay_Req out of turn");
        end
        if (m_axis_tdata_o !== delay_req_data || m_axis_tkeep_o !== 64'h0FFF_FFFF_FFFF_FFFF ||
            m_axis_tlast_o !== 1'b1 || m_axis_tuser_o !== {1'b1, 16'h0000, 1'b0}) begin
          $display("ERROR cycle %0d: Delay_Req data %h keep %h last %b user %h", cycle,
                   m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o);
          errors = errors + 1;
        end
        delay_reqs_seen = delay_reqs_seen + 1;
        delay_req_cycle = cycle;
      end else if (egress_seen < EGRESS_BEATS) begin
        if (m_axis_tdata_o !== egress_beat(
                egress_seen
            ) || m_axis_tkeep_o !== (egress_seen == EGRESS_BEATS - 1 ?
                                     EGRESS_LAST_KEEP : {64{1'b1}}) || m_axis_tlast_o !== (
                egress_seen == EGRESS_BEATS - 1) || m_axis_tuser_o !== {1'b0, 16'h0000, 1'b1}) begin
          $display("ERROR cycle %0d: egress beat %0d data %h keep %h last %b user %h", cycle,
                   egress_seen, m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o);
          errors = errors + 1;
        end
        egress_seen = egress_seen + 1;
      end else begin
        log_error("unexpected beat on the MAC transmit port");
      end
    end
  end

  // PROGRESS AND WATCHDOG
  // Lines are flushed because a gate-level run is slow.
  always @(negedge clk) begin
    if (cycle % 200 == 0) begin
      $display("cycle %0d, %0d errors", cycle, errors);
      $fflush;
    end
  end

  always @(posedge clk) begin
    if (!finished && cycle >= WATCHDOG_CYCLES) begin
      $display("ERROR cycle %0d: watchdog, the test did not finish", cycle);
      $display("FAIL %0s watchdog after %0d cycles", TEST_NAME, WATCHDOG_CYCLES);
      $finish;
    end
  end

  // TEST
  reg [31:0] expected_counter[0:COUNTERS-1];

  initial begin : test
    reg [93:0] t1;
    reg [93:0] t2;
    reg [93:0] t3;
    reg [93:0] t4;
    reg [93:0] t1_second;
    reg [93:0] t2_second;
    reg [77:0] master_time;
    reg [1:0] second_sync_epoch;
    reg [1:0] report_epoch;
    reg signed [127:0] ms_first;
    reg signed [127:0] sm;
    reg signed [127:0] pair_sum;
    reg signed [127:0] path_delay;
    reg signed [127:0] ms_second;
    reg signed [127:0] offset;
    reg signed [127:0] snapshot_total;
    reg [93:0] snapshot_stamp;
    reg [63:0] sync_last_beat;
    reg [63:0] snapshot_cycle;
    integer index;
    integer counter;

    errors = 0;
    finished = 1'b0;
    checking = 1'b0;
    unknown_cycles = 0;
    last_unknown_cycle = 0;
    model_on = 1'b0;
    set_pending = 1'b0;
    servo_step_armed = 1'b0;
    servo_step_cycle = 0;
    rollover_seen = 1'b0;
    rollovers = 0;
    pps_pulses = 0;
    pps_previous = 1'b0;
    pps_width = 0;
    egress_seen = 0;
    delay_reqs_seen = 0;
    delay_req_cycle = 0;
    first_cycle_after_reset = 64'hFFFF_FFFF_FFFF_FFFF;
    for (index = 0; index < CONTROLS; index = index + 1) control_seen_unknown[index] = 1'b0;

    for (counter = 0; counter < COUNTERS; counter = counter + 1) expected_counter[counter] = 0;
    expected_counter[0]  = 2;  // SYNC_RX
    expected_counter[1]  = 1;  // FOLLOW_UP_RX
    expected_counter[2]  = 1;  // DELAY_REQ_TX
    expected_counter[3]  = 1;  // DELAY_RESP_RX
    expected_counter[22] = 1;  // SERVO_STEP

    // Delay_Req beat the merge must send, sequenceId 0
    for (index = 0; index < 128; index = index + 1) frame[index] = 8'h00;
    put_field(0, 6, DST_MAC);
    put_field(6, 6, SRC_MAC);
    put_field(12, 2, 16'h88F7);
    put_field(14, 1, 8'h01);
    put_field(15, 1, 8'h02);
    put_field(16, 2, 16'd44);
    put_field(18, 1, DOMAIN);
    put_field(34, 10, OWN_PORT);
    put_field(44, 2, 16'h0000);
    put_field(46, 1, 8'h01);
    put_field(47, 1, 8'h7F);
    for (index = 0; index < 64; index = index + 1) delay_req_data[8*index+:8] = frame[index];

    // RESET FROM X
    // Every input is X until reset has been asserted for a few cycles.
    rst_ni = 1'bx;
    #1.0;
    rst_ni = 1'b0;
    repeat (4) next_cycle;
    rx_tdata_i = 512'h0;
    rx_tkeep_i = 64'h0;
    rx_tlast_i = 1'b0;
    rx_tvalid_i = 1'b0;
    rx_tuser_i = 1'b0;
    rx_ts_i = 105'h0;
    s_axis_tdata_i = 512'h0;
    s_axis_tkeep_i = 64'h0;
    s_axis_tlast_i = 1'b0;
    s_axis_tuser_i = 1'b0;
    s_axis_tvalid_i = 1'b0;
    m_axis_tready_i = 1'b1;
    tx_ts_valid_i = 1'b0;
    tx_ts_i = 120'h0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = 12'h0;
    pwdata_i = 32'h0;
    pstrb_i = 4'hF;
    pprot_i = 3'h0;
    checking = 1'b1;
    repeat (RESET_CYCLES - 4) next_cycle;

    @(negedge clk);
    if (s_axis_tready_o !== 1'b0 || m_axis_tvalid_o !== 1'b0 || pready_o !== 1'b0 ||
        irq_o !== 1'b0 || pps_o !== 1'b0 || lock_o !== 1'b0 || rate_o !== 32'h0 ||
        time_ns_o !== 64'h0 || time_step_o !== 1'b0 || time_bus_o !== {1'b1, 96'h0}) begin
      log_error("ports not at their reset values in reset");
    end

    // The internal reset is released two edges after rst_ni.
    next_cycle;
    rst_ni = 1'b1;
    first_cycle_after_reset = cycle + 2;
    anchor_total = 0;
    anchor_cycle = first_cycle_after_reset;
    anchor_epoch = 2'd0;
    previous_seconds = 48'h0;
    next_cycle;
    next_cycle;
    model_on = 1'b1;

    // CONFIGURATION
    apb_expect(A_ID, 32'h4D46_5401);
    write_port(A_PARENT_CLOCK_LO, PARENT_PORT);
    write_port(A_OWN_CLOCK_LO, OWN_PORT);
    apb_write(A_SRC_MAC_LO, SRC_MAC[31:0]);
    apb_write(A_SRC_MAC_HI, {16'h0, SRC_MAC[47:32]});
    apb_write(A_RX_LATENCY, RX_LATENCY);
    apb_write(A_TX_LATENCY, TX_LATENCY);
    apb_write(A_ASYMMETRY, ASYMMETRY);
    apb_write(A_DREQ_INTERVAL, DREQ_INTERVAL);
    apb_write(A_IRQ_ENABLE, 32'hF);
    apb_write(A_PPS_WIDTH, PPS_WIDTH);
    pps_width = PPS_WIDTH;

    send_egress;

    // SET
    apb_write(A_STEP_SEC_LO, SET_SEC[31:0]);
    apb_write(A_STEP_SEC_HI, {16'h0, SET_SEC[47:32]});
    apb_write(A_STEP_NS, {2'b0, SET_NS});
    apb_write(A_STEP_FRAC, 32'h0);
    apb_write(A_CMD, CMD_SET);
    set_total   = {80'b0, SET_SEC} * TICKS_SEC + {98'b0, SET_NS} * TICKS_NS;
    set_cycle   = last_access_cycle + 2;
    set_pending = 1'b1;
    apb_write(A_CTRL, CTRL_SERVO_EN | CTRL_DREQ_EN);
    $display("SET taken in cycle %0d", set_cycle - 1);

    // TWO-STEP SYNC AND FOLLOW_UP
    mac_latch;
    t2 = local_stamp(latched[93:0], SYNC_PHASE, -{96'b0, RX_LATENCY});
    repeat (RX_DELIVER - 1) next_cycle;
    build_ptp(4'h0, 1'b1, SYNC_CORRECTION, SYNC_SEQ, 78'h0, 8'h00);
    send_rx({1'b1, SYNC_PHASE, latched});
    sync_last_beat = cycle - 1;
    repeat (10) next_cycle;
    master_time = master_split(whole_ns(t2) - SYNC_GAP_NS);
    t1 = {master_time, 16'h0};
    build_ptp(4'h8, 1'b0, FOLLOW_UP_CORRECTION, SYNC_SEQ, master_time, 8'h02);
    send_rx(105'h0);
    ms_first = sample_of(t2, t1, SYNC_CORRECTION + FOLLOW_UP_CORRECTION);
    $display("Sync: t2 %0d s %0d ns, ms %0d (2^-16 ns)", t2[93:46], t2[45:16], ms_first);

    // DELAY_REQ, REPORT AND DELAY_RESP
    // The Delay_Req is due DREQ_INTERVAL cycles after the Sync was taken, four
    // cycles after its last beat, and then waits at most the merge's own stages.
    while (delay_reqs_seen == 0 && cycle < sync_last_beat + 4 + DREQ_INTERVAL + 8) next_cycle;
    if (delay_reqs_seen != 1) begin
      log_error("no Delay_Req within 8 cycles of its due cycle");
    end else begin
      if (delay_req_cycle < sync_last_beat + 4 + DREQ_INTERVAL) begin
        log_error("Delay_Req before its due cycle");
      end
      $display("Delay_Req due in cycle %0d, taken by the MAC in cycle %0d",
               sync_last_beat + 4 + DREQ_INTERVAL, delay_req_cycle);
    end
    wait_until(delay_req_cycle + REPORT_LATCH);
    mac_latch;
    t3 = local_stamp(latched[93:0], REPORT_PHASE, {96'b0, TX_LATENCY});
    report_epoch = latched[95:94];
    repeat (REPORT_DELAY - 1) next_cycle;
    tx_ts_valid_i = 1'b1;
    tx_ts_i = {16'h0000, REPORT_PHASE, latched};
    next_cycle;
    tx_ts_valid_i = 1'b0;
    tx_ts_i = 120'h0;
    repeat (12) next_cycle;
    master_time = master_split(whole_ns(t3) + RESP_GAP_NS);
    t4 = {master_time, 16'h0};
    build_ptp(4'h9, 1'b0, DELAY_RESP_CORRECTION, 16'h0000, master_time, 8'h03);
    send_rx(105'h0);
    sm = sample_of(t4, t3, DELAY_RESP_CORRECTION);
    pair_sum = ms_first + sm;
    path_delay = pair_sum >>> 1;
    $display("Delay_Resp: t3 %0d s %0d ns, sm %0d, path delay %0d (2^-16 ns)", t3[93:46],
             t3[45:16], sm, path_delay);
    repeat (8) next_cycle;

    // The timer stops, so no second Delay_Req is due.
    apb_write(A_CTRL, CTRL_SERVO_EN);

    // ONE-STEP SYNC
    // Its offset is the servo's first, which steps the PHC by minus the offset.
    mac_latch;
    t2_second = local_stamp(latched[93:0], SYNC2_PHASE, -{96'b0, RX_LATENCY});
    second_sync_epoch = latched[95:94];
    repeat (RX_DELIVER - 1) next_cycle;
    master_time = master_split(whole_ns(t2_second) - SYNC2_GAP_NS);
    t1_second = {master_time, 16'h0};
    ms_second = sample_of(t2_second, t1_second, 64'sh0);
    offset = ms_second - path_delay - {{96{ASYMMETRY[31]}}, ASYMMETRY};
    servo_adjust = -offset * 128'sd65536;
    servo_step_armed = 1'b1;
    build_ptp(4'h0, 1'b0, 64'sh0, SYNC_SEQ + 16'h1, master_time, 8'h00);
    send_rx({1'b1, SYNC2_PHASE, latched});
    sync_last_beat = cycle - 1;
    $display("second Sync: ms %0d, offset %0d (2^-16 ns)", ms_second, offset);
    wait_until(sync_last_beat + SERVO_STEP_BOUND);
    if (servo_step_armed) begin
      log_error("no servo step within the bound after the second Sync");
      servo_step_armed = 1'b0;
    end else begin
      $display("servo step cycle %0d, %0d cycles after the Sync's last beat", servo_step_cycle,
               servo_step_cycle - sync_last_beat);
    end

    // SNAPSHOT AND LAST SAMPLE
    apb_write(A_CMD, CMD_SNAPSHOT);
    snapshot_cycle = last_access_cycle + 1;
    next_cycle;
    snapshot_total = history_total[snapshot_cycle%8];
    snapshot_stamp = stamp_of(snapshot_total);
    apb_expect(A_SNAP, snapshot_stamp[77:46]);
    apb_expect(A_SNAP + 12'h4, {14'h0, anchor_epoch, snapshot_stamp[93:78]});
    apb_expect(A_SNAP + 12'h8, {2'b0, snapshot_stamp[45:16]});
    apb_expect(A_SNAP + 12'hC, snapshot_total[31:0]);

    apb_write(A_CMD, CMD_SAMPLE);
    expect_time(A_T1, 2'd0, t1_second);
    expect_time(A_T2, second_sync_epoch, t2_second);
    expect_time(A_T3, report_epoch, t3);
    expect_time(A_T4, 2'd0, t4);
    expect_difference(A_MS, ms_second);
    expect_difference(A_SM, sm);
    expect_difference(A_PD, path_delay);
    expect_difference(A_OFFSET, offset);
    apb_expect(A_SAMPLE_RATE, 32'h0);
    apb_expect(A_SAMPLE_FLAGS, 32'h4);

    // STATE, INTERRUPTS AND COUNTERS
    // ACQUIRE in epoch 2 with a path delay, and the latest ms forgotten at the step
    apb_expect(A_STATUS, 32'h19);
    apb_expect(A_IRQ_STATUS, 32'h7);
    @(negedge clk);
    if (irq_o !== 1'b1) log_error("irq_o low with IRQ_STATUS set and enabled");
    next_cycle;
    apb_write(A_IRQ_STATUS, 32'hF);
    apb_expect(A_IRQ_STATUS, 32'h0);
    @(negedge clk);
    if (irq_o !== 1'b0) log_error("irq_o high after IRQ_STATUS was cleared");
    next_cycle;
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      apb_expect(A_COUNTER + 12'(4 * counter), expected_counter[counter]);
    end

    // The case must have crossed one second with its pulse and stepped twice.
    if (rollovers != 1 || pps_pulses != 1) begin
      $display("ERROR: %0d second rollovers and %0d PPS pulses, expected one of each", rollovers,
               pps_pulses);
      errors = errors + 1;
    end
    if (anchor_epoch != 2'd2) log_error("the PHC did not step exactly twice");
    if (egress_seen != EGRESS_BEATS || delay_reqs_seen != 1) begin
      $display("ERROR: %0d egress beats and %0d Delay_Reqs seen, expected %0d and 1", egress_seen,
               delay_reqs_seen, EGRESS_BEATS);
      errors = errors + 1;
    end

    for (index = 0; index < CONTROLS; index = index + 1) begin
      if (control_seen_unknown[index]) begin
        $display("ERROR: control output %0s unknown from cycle %0d to cycle %0d", control_name(
                 index), control_first_unknown[index], control_last_unknown[index]);
      end
    end

    repeat (4) next_cycle;
    finished = 1'b1;
    if (errors == 0) begin
      $display(
          "PASS %0s %0d cycles, control outputs known from cycle %0d (reset released in cycle %0d), servo step after %0d cycles",
          TEST_NAME, cycle, last_unknown_cycle + 1, first_cycle_after_reset - 2,
          servo_step_cycle - sync_last_beat);
    end else begin
      $display("FAIL %0s %0d errors, %0d cycles with an unknown control output", TEST_NAME, errors,
               unknown_cycles);
    end
    $finish;
  end

endmodule
