`timescale 1ns / 1ps
module mfh_gls_tb;

  // SETUP
  localparam TEST_NAME = "gls_one_symbol";
  localparam LAYERS = 2;
  localparam PRBS = 2;
  localparam K = 12 * PRBS;
  localparam RX_EARLY = 3000;
  localparam RX_LATE = 2000;
  localparam PLAYOUT_ADVANCE = 1000;
  localparam SLOT_PERIOD = 500000;
  localparam HOLDOFF = 11000;  // first window after an enable, ns
  localparam ENABLE_CYCLE = 1000;
  localparam WATCHDOG_CYCLES = 9000;
  localparam RESET_CYCLES = 12;
  localparam SECTIONS = 2;
  localparam MAX_ERRORS = 20;
  localparam UL_STREAM = 1;
  localparam UL_SECTION = 8'h22;
  localparam UL_START = 1;
  localparam UL_COUNT = 1;
  localparam UL_BYTES = 32 + 48 * UL_COUNT;
  localparam UL_BEATS = (UL_BYTES + 63) / 64;
  localparam UL_START_LAT = 8;
  localparam UL_DEADLINE = 50000;
  localparam [47:0] MAC_DA = 48'h02_11_22_33_44_55;
  localparam [47:0] MAC_SA = 48'h02_66_77_88_99_AA;

  // The run starts near 1,000 s so that slot and symbol numbers are large, and
  // is placed so that the first scheduled window opens 150 ns after the holdoff.
  localparam [63:0] BASE_SLOT = 64'd2_000_000;
  localparam BASE_INDEX = 5;

  reg  [ 63:0] sym_offset         [0:13];
  reg  [ 63:0] time_zero;

  // DUT PORTS
  reg          clk;
  reg          rst_ni;
  reg  [ 63:0] time_ns_i;
  reg          time_step_i;
  reg  [511:0] s_axis_tdata_i;
  reg  [ 63:0] s_axis_tkeep_i;
  reg          s_axis_tlast_i;
  reg          s_axis_tvalid_i;
  wire         s_axis_tready_o;
  wire [511:0] m_axis_tdata_o;
  wire [ 63:0] m_axis_tkeep_o;
  wire         m_axis_tlast_o;
  wire         m_axis_tuser_o;
  wire         m_axis_tvalid_o;
  reg          m_axis_tready_i;
  wire [511:0] pre_data_o;
  wire         pre_valid_o;
  wire         pre_first_o;
  wire         pre_last_o;
  wire         pre_abort_o;
  wire [ 15:0] pre_symbol_o;
  reg  [511:0] comb_data_i;
  reg          comb_valid_i;
  reg          comb_first_i;
  reg  [ 15:0] comb_symbol_i;
  wire         comb_ready_o;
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
  wire         irq_o;

`ifdef GLS
  mfh_top dut (
`else
  mfh_top #(
      .MAX_PRB_P(64)
  ) dut (
`endif
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .time_ns_i      (time_ns_i),
      .time_step_i    (time_step_i),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .pre_data_o     (pre_data_o),
      .pre_valid_o    (pre_valid_o),
      .pre_first_o    (pre_first_o),
      .pre_last_o     (pre_last_o),
      .pre_abort_o    (pre_abort_o),
      .pre_symbol_o   (pre_symbol_o),
      .comb_data_i    (comb_data_i),
      .comb_valid_i   (comb_valid_i),
      .comb_first_i   (comb_first_i),
      .comb_symbol_i  (comb_symbol_i),
      .comb_ready_o   (comb_ready_o),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o)
  );

  // CLOCK, CYCLE COUNT AND TIME SOURCE
  // Inputs change 0.2 ns after the rising edge that starts their cycle, and
  // outputs are sampled on the falling edge.
  reg [63:0] cycle;
  reg        time_running;
  integer    errors;
  integer    unknown_cycles;
  reg        checking;
  reg        finished;

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle = cycle + 1;
    #0.1;
    if (time_running) begin
      time_ns_i = time_at(cycle);
    end
  end

  function [63:0] time_at(input [63:0] at_cycle);
    time_at = time_zero + (at_cycle * 25) / 8;
  endfunction

  // Block time of a cycle is time_ns_i of six cycles earlier.
  function [63:0] block_time(input [63:0] at_cycle);
    block_time = time_at(at_cycle - 6);
  endfunction

  function [63:0] first_cycle_at(input [63:0] instant);
    first_cycle_at = 6 + (8 * (instant - time_zero) + 24) / 25;
  endfunction

  task next_cycle;
    begin
      @(posedge clk);
      #0.2;
    end
  endtask

  task log_error(input [8*96-1:0] text);
    begin
      errors = errors + 1;
      if (errors <= MAX_ERRORS) begin
        $display("ERROR cycle %0d: %0s", cycle, text);
      end
    end
  endtask

  // CONTROL OUTPUTS KNOWN
  wire [11:0] controls = {
    pre_valid_o,
    pre_first_o,
    pre_last_o,
    pre_abort_o,
    m_axis_tvalid_o,
    m_axis_tlast_o,
    m_axis_tuser_o,
    s_axis_tready_o,
    comb_ready_o,
    pready_o,
    pslverr_o,
    irq_o
  };

  always @(negedge clk) begin
    if (checking && ^controls === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      errors = errors + 1;
      if (unknown_cycles <= MAX_ERRORS) begin
        $display(
            "ERROR cycle %0d: unknown control output pre valid/first/last/abort %b%b%b%b m_axis valid/last/user %b%b%b s_axis ready %b comb ready %b pready %b pslverr %b irq %b",
            cycle, pre_valid_o, pre_first_o, pre_last_o, pre_abort_o, m_axis_tvalid_o,
            m_axis_tlast_o, m_axis_tuser_o, s_axis_tready_o, comb_ready_o, pready_o, pslverr_o,
            irq_o);
      end
    end
  end

  // Ports that are 1 in every cycle outside reset, from the first cycle after it
  reg [63:0] first_cycle_after_reset;

  always @(negedge clk) begin
    if (checking && cycle >= first_cycle_after_reset) begin
      if (s_axis_tready_o !== 1'b1 || comb_ready_o !== 1'b1 || pready_o !== 1'b1) begin
        log_error("s_axis_tready_o, comb_ready_o or pready_o low outside reset");
      end
    end
  end

  // APB MASTER
  `include "gls_apb_master.svh"

  task apb_read(input [11:0] addr, output [31:0] data);
    reg slverr;
    begin
      apb_access(1'b0, addr, 32'h0, data, slverr);
      if (slverr !== 1'b0) begin
        $display("ERROR cycle %0d: read of 0x%03h answered with PSLVERR %b", cycle, addr, slverr);
        errors = errors + 1;
      end
    end
  endtask

  task apb_expect(input [11:0] addr, input [31:0] expected, input [31:0] mask);
    reg [31:0] data;
    begin
      apb_read(addr, data);
      if ((data & mask) !== (expected & mask)) begin
        $display("ERROR cycle %0d: register 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
                 cycle, addr, data, expected, mask);
        errors = errors + 1;
      end
    end
  endtask

  // SECTIONS AND IQ
  reg [3:0] sect_stream[0:SECTIONS-1];
  reg [7:0] sect_id[0:SECTIONS-1];
  reg [15:0] sect_start[0:SECTIONS-1];
  reg [15:0] sect_count[0:SECTIONS-1];

  function [31:0] iq(input [3:0] stream, input [15:0] k);
    iq = {4'h9, stream, k[7:0], 4'h5, stream, ~k[7:0]};
  endfunction

  function [31:0] expected_re(input integer layer, input integer k);
    integer section;
    begin
      expected_re = 32'h0;
      for (section = 0; section < SECTIONS; section = section + 1) begin
        if (layer < LAYERS && layer == sect_stream[section] &&
            k >= 12 * sect_start[section] &&
            k < 12 * (sect_start[section] + sect_count[section])) begin
          expected_re = iq(sect_stream[section], k);
        end
      end
    end
  endfunction

  // MAC SOURCE
  reg [7:0] frame[0:1023];
  integer frame_length;

  task build_header(input [7:0] msg_type, input [3:0] stream, input [15:0] symbol,
                    input [7:0] section, input [15:0] start, input [15:0] count,
                    input [15:0] seq);
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < 1024; byte_index = byte_index + 1) begin
        frame[byte_index] = 8'h00;
      end
      for (byte_index = 0; byte_index < 6; byte_index = byte_index + 1) begin
        frame[byte_index]     = 8'h02 + byte_index;
        frame[6+byte_index] = 8'h40 + byte_index;
      end
      frame[12] = 8'h88;
      frame[13] = 8'hB5;
      frame[14] = msg_type;
      frame[15] = {4'h0, stream};
      frame[16] = symbol[15:8];
      frame[17] = symbol[7:0];
      frame[18] = section;
      frame[20] = start[15:8];
      frame[21] = start[7:0];
      frame[22] = count[15:8];
      frame[23] = count[7:0];
      frame[24] = seq[15:8];
      frame[25] = seq[7:0];
    end
  endtask

  // A C-plane frame is padded to 60 bytes, as the sending MAC does.
  task build_c_plane(input integer section, input [15:0] symbol, input [15:0] seq);
    begin
      build_header(8'h02, sect_stream[section], symbol, sect_id[section], sect_start[section],
                   sect_count[section], seq);
      frame_length = 60;
    end
  endtask

  task build_u_plane(input integer section, input [15:0] symbol, input [15:0] seq);
    integer re;
    reg [31:0] value;
    begin
      build_header(8'h01, sect_stream[section], symbol, sect_id[section], sect_start[section],
                   sect_count[section], seq);
      for (re = 0; re < 12 * sect_count[section]; re = re + 1) begin
        value = iq(sect_stream[section], 12 * sect_start[section] + re);
        frame[32+4*re]   = value[7:0];
        frame[32+4*re+1] = value[15:8];
        frame[32+4*re+2] = value[23:16];
        frame[32+4*re+3] = value[31:24];
      end
      frame_length = 32 + 48 * sect_count[section];
    end
  endtask

  // Beats go out back to back. tvalid stays high into the next frame.
  task send_frame;
    integer beat;
    integer lane_byte;
    integer beats;
    integer remaining;
    begin
      beats = (frame_length + 63) / 64;
      for (beat = 0; beat < beats; beat = beat + 1) begin
        remaining = frame_length - 64 * beat;
        for (lane_byte = 0; lane_byte < 64; lane_byte = lane_byte + 1) begin
          s_axis_tdata_i[8*lane_byte+:8] = frame[64*beat+lane_byte];
          s_axis_tkeep_i[lane_byte] = (beat < beats - 1) || (lane_byte < remaining);
        end
        s_axis_tlast_i  = (beat == beats - 1);
        s_axis_tvalid_i = 1'b1;
        next_cycle;
      end
    end
  endtask

  task mac_idle;
    begin
      s_axis_tdata_i  = 512'h0;
      s_axis_tkeep_i  = 64'h0;
      s_axis_tlast_i  = 1'b0;
      s_axis_tvalid_i = 1'b0;
    end
  endtask

  // PRECODER SINK
  // Outside the symbol every beat must be idle and zero, in_symbol it one beat per
  // RE with each layer's IQ in its own lane.
  reg [63:0] play_cycle;
  reg        play_known;
  reg [15:0] play_symbol;
  integer    beats_checked;

  always @(negedge clk) begin : precoder_sink
    integer re;
    integer layer;
    reg [511:0] expected_beat;
    reg in_symbol;
    if (checking && cycle >= first_cycle_after_reset) begin
      in_symbol = play_known && cycle >= play_cycle && cycle < play_cycle + K;
      if (!in_symbol) begin
        if (pre_valid_o !== 1'b0 || pre_first_o !== 1'b0 || pre_last_o !== 1'b0 ||
            pre_abort_o !== 1'b0 || pre_data_o !== 512'h0 || pre_symbol_o !== 16'h0) begin
          log_error("precoder port not idle and zero outside the symbol");
        end
      end else begin
        re = cycle - play_cycle;
        for (layer = 0; layer < 16; layer = layer + 1) begin
          expected_beat[32*layer+:32] = expected_re(layer, re);
        end
        if (pre_valid_o !== 1'b1 || pre_first_o !== (re == 0) || pre_last_o !== (re == K - 1) ||
            pre_abort_o !== 1'b0 || pre_symbol_o !== play_symbol) begin
          $display(
              "ERROR cycle %0d: RE %0d valid/first/last/abort %b%b%b%b symbol 0x%04h, expected 1%b%b0 0x%04h",
              cycle, re, pre_valid_o, pre_first_o, pre_last_o, pre_abort_o, pre_symbol_o, re == 0,
              re == K - 1, play_symbol);
          errors = errors + 1;
        end
        if (pre_data_o !== expected_beat) begin
          for (layer = 0; layer < 16; layer = layer + 1) begin
            if (pre_data_o[32*layer+:32] !== expected_beat[32*layer+:32] && errors < MAX_ERRORS) begin
              $display("ERROR cycle %0d: RE %0d layer %0d is 0x%08h, expected 0x%08h", cycle, re,
                       layer, pre_data_o[32*layer+:32], expected_beat[32*layer+:32]);
            end
          end
          errors = errors + 1;
        end
        beats_checked = beats_checked + 1;
      end
    end
  end

  // MAC TRANSMIT SINK
  // One UL frame is expected, with m_axis_tready_i high throughout.
  reg [63:0] ul_start;
  reg        ul_known;
  integer    ul_beats_seen;

  function [31:0] ul_iq(input [3:0] lane, input [15:0] k);
    ul_iq = {4'h3, lane, k[7:0], 4'hC, lane, k[7:0] ^ 8'h5A};
  endfunction

  function [7:0] ul_header_byte(input integer index);
    begin
      ul_header_byte = 8'h00;
      if (index < 6) ul_header_byte = MAC_DA[8*(5-index)+:8];
      else if (index < 12) ul_header_byte = MAC_SA[8*(11-index)+:8];
      else if (index == 12) ul_header_byte = 8'h88;
      else if (index == 13) ul_header_byte = 8'hB5;
      else if (index == 14) ul_header_byte = 8'h04;
      else if (index == 15) ul_header_byte = UL_STREAM;
      else if (index == 16) ul_header_byte = play_symbol[15:8];
      else if (index == 17) ul_header_byte = play_symbol[7:0];
      else if (index == 18) ul_header_byte = UL_SECTION;
      else if (index == 21) ul_header_byte = UL_START;
      else if (index == 23) ul_header_byte = UL_COUNT;
    end
  endfunction

  always @(negedge clk) begin : transmit_sink
    integer lane;
    integer lane_byte;
    integer k;
    reg [511:0] expected_data;
    reg [63:0] expected_keep;
    if (checking && cycle >= first_cycle_after_reset && m_axis_tvalid_o === 1'b1) begin
      if (!ul_known || ul_beats_seen >= UL_BEATS) begin
        log_error("UL beat outside the expected frame");
      end else begin
        if (ul_beats_seen == 0 && cycle < first_cycle_at(ul_start) + UL_START_LAT) begin
          log_error("UL frame offered before S(n) + UL_TX_OPEN plus the start latency");
        end
        if (ul_beats_seen == UL_BEATS - 1 && block_time(cycle) > ul_start + UL_DEADLINE) begin
          log_error("UL frame ended after its deadline");
        end
        for (lane = 0; lane < 16; lane = lane + 1) begin
          k = 12 * UL_START - 8 + 16 * ul_beats_seen + lane;
          if (ul_beats_seen == 0 && lane < 8) begin
            for (lane_byte = 0; lane_byte < 4; lane_byte = lane_byte + 1) begin
              expected_data[32*lane+8*lane_byte+:8] = ul_header_byte(4 * lane + lane_byte);
            end
          end else if (k >= 12 * UL_START && k < 12 * (UL_START + UL_COUNT)) begin
            expected_data[32*lane+:32] = ul_iq(UL_STREAM, k);
          end else begin
            expected_data[32*lane+:32] = 32'h0;
          end
        end
        for (lane_byte = 0; lane_byte < 64; lane_byte = lane_byte + 1) begin
          expected_keep[lane_byte] = 64 * ul_beats_seen + lane_byte < UL_BYTES;
        end
        if (m_axis_tdata_o !== expected_data || m_axis_tkeep_o !== expected_keep ||
            m_axis_tlast_o !== (ul_beats_seen == UL_BEATS - 1) || m_axis_tuser_o !== 1'b0) begin
          $display("ERROR cycle %0d: UL beat %0d data %h keep %h last %b user %b", cycle,
                   ul_beats_seen, m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o);
          $display("ERROR cycle %0d: expected data %h keep %h", cycle, expected_data,
                   expected_keep);
          errors = errors + 1;
        end
        ul_beats_seen = ul_beats_seen + 1;
      end
    end
  end

  // PROGRESS AND WATCHDOG
  // Lines are flushed because a gate-level run can take most of an hour.
  always @(posedge clk) begin
    if (cycle % 500 == 0) begin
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
  // Counters expected after the symbol: RX_FRAMES 5, RX_ACCEPT_U 2, RX_ACCEPT_C 3,
  // DL_PLAYED 1, UL_PACKETS 1, UL_BYTES 80, all others 0.
  reg [31:0] expected_counter[0:20];

  initial begin : test
    reg [63:0] slot;
    reg [63:0] start;
    reg [63:0] window_open;
    reg [63:0] window_close;
    reg [63:0] playout;
    reg [63:0] enable_time;
    reg [63:0] send_cycle;
    reg [31:0] data;
    integer index;
    integer counter;
    integer section;
    integer column;
    integer lane;

    errors = 0;
    unknown_cycles = 0;
    checking = 1'b0;
    finished = 1'b0;
    play_known = 1'b0;
    play_cycle = 0;
    play_symbol = 0;
    beats_checked = 0;
    ul_known = 1'b0;
    ul_start = 0;
    ul_beats_seen = 0;
    time_running = 1'b0;
    first_cycle_after_reset = 64'hFFFF_FFFF_FFFF_FFFF;

    sym_offset[0] = 0;
    sym_offset[1] = 36198;
    sym_offset[2] = 71875;
    sym_offset[3] = 107552;
    sym_offset[4] = 143229;
    sym_offset[5] = 178906;
    sym_offset[6] = 214583;
    sym_offset[7] = 250260;
    sym_offset[8] = 285937;
    sym_offset[9] = 321614;
    sym_offset[10] = 357291;
    sym_offset[11] = 392968;
    sym_offset[12] = 428645;
    sym_offset[13] = 464322;

    // Layer 0 over the whole carrier, layer 1 over PRB 1 only
    sect_stream[0] = 4'd0;
    sect_id[0] = 8'h10;
    sect_start[0] = 16'd0;
    sect_count[0] = 16'd2;
    sect_stream[1] = 4'd1;
    sect_id[1] = 8'h03;
    sect_start[1] = 16'd1;
    sect_count[1] = 16'd1;

    for (counter = 0; counter < 21; counter = counter + 1) expected_counter[counter] = 0;
    expected_counter[0] = 5;
    expected_counter[1] = 2;
    expected_counter[2] = 3;
    expected_counter[13] = 1;
    expected_counter[18] = 1;
    expected_counter[19] = UL_BYTES;

    start = BASE_SLOT * SLOT_PERIOD + sym_offset[BASE_INDEX];
    time_zero = start - PLAYOUT_ADVANCE - RX_EARLY - HOLDOFF - 150 -
        ((ENABLE_CYCLE + 1 - 6) * 25) / 8;

    // RESET FROM X
    // Every input is X until reset has been asserted for a few cycles.
    rst_ni = 1'bx;
    #1.0;
    rst_ni = 1'b0;
    repeat (4) next_cycle;
    time_running = 1'b1;
    time_ns_i = time_at(cycle);
    time_step_i = 1'b0;
    mac_idle;
    m_axis_tready_i = 1'b1;
    comb_data_i = 512'h0;
    comb_valid_i = 1'b0;
    comb_first_i = 1'b0;
    comb_symbol_i = 16'h0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = 12'h0;
    pwdata_i = 32'h0;
    pstrb_i = 4'hF;
    pprot_i = 3'h0;
    repeat (RESET_CYCLES - 4) next_cycle;

    @(negedge clk);
    if (s_axis_tready_o !== 1'b0 || m_axis_tvalid_o !== 1'b0 || pre_valid_o !== 1'b0 ||
        comb_ready_o !== 1'b0 || pready_o !== 1'b0 || irq_o !== 1'b0) begin
      log_error("ports not at their reset values in reset");
    end

    next_cycle;
    rst_ni = 1'b1;
    checking = 1'b1;
    first_cycle_after_reset = cycle + 2;
    next_cycle;
    next_cycle;

    // CONFIGURATION
    apb_expect(12'h000, 32'h4D46_4801, 32'hFFFF_FFFF);
    apb_write(12'h014, 32'h0000_003F);
    apb_write(12'h100, (LAYERS << 16) | PRBS);
    apb_write(12'h108, PLAYOUT_ADVANCE);
    apb_write(12'h10C, RX_EARLY);
    apb_write(12'h120, MAC_DA[31:0]);
    apb_write(12'h124, MAC_DA[47:32]);
    apb_write(12'h128, MAC_SA[31:0]);
    apb_write(12'h12C, MAC_SA[47:32]);
    apb_write(12'h004, 32'h0000_0002);
    apb_read(12'h008, data);
    while (data[1] !== 1'b0) begin
      if (^data === 1'bx) begin
        log_error("STATUS unknown");
        data = 0;
      end else begin
        apb_read(12'h008, data);
      end
    end
    apb_expect(12'h018, 32'h0, 32'hFFFF_FFFF);
    apb_expect(12'h200, (LAYERS << 16) | PRBS, 32'hFFFF_FFFF);
    apb_expect(12'h208, PLAYOUT_ADVANCE, 32'hFFFF_FFFF);
    apb_expect(12'h20C, RX_EARLY, 32'hFFFF_FFFF);
    apb_expect(12'h010, 32'h1, 32'h3);
    @(negedge clk);
    if (irq_o !== 1'b1) log_error("irq_o low with IRQ_STATUS.APPLIED set and enabled");
    next_cycle;
    apb_write(12'h010, 32'h1);
    @(negedge clk);
    if (irq_o !== 1'b0) log_error("irq_o high after IRQ_STATUS.APPLIED was cleared");
    next_cycle;

    // ENABLE
    // The setup phase goes one cycle ahead, so the access lands on ENABLE_CYCLE
    // when the configuration has finished by then.
    while (cycle + 1 < ENABLE_CYCLE) next_cycle;
    apb_write(12'h004, 32'h1);
    enable_time = block_time(last_access_cycle + 1);
    $display("enable access in cycle %0d, T_a %0d ns", last_access_cycle, enable_time);

    // First symbol with W(n) >= T_a + 11,000 ns
    slot = (enable_time + HOLDOFF) / SLOT_PERIOD - 1;
    index = 0;
    window_open = slot * SLOT_PERIOD + sym_offset[0] - PLAYOUT_ADVANCE - RX_EARLY;
    while (window_open < enable_time + HOLDOFF) begin
      index = index + 1;
      if (index == 14) begin
        index = 0;
        slot  = slot + 1;
      end
      window_open = slot * SLOT_PERIOD + sym_offset[index] - PLAYOUT_ADVANCE - RX_EARLY;
    end
    start = slot * SLOT_PERIOD + sym_offset[index];
    playout = start - PLAYOUT_ADVANCE;
    window_close = playout - RX_LATE;
    play_symbol = (14 * slot + index) & 16'hFFFF;
    play_cycle = first_cycle_at(playout);
    play_known = 1'b1;
    ul_start = start;
    ul_known = 1'b1;
    $display("symbol 0x%04h (slot %0d, index %0d): window cycles %0d to %0d, play-out cycle %0d",
             play_symbol, slot, index, first_cycle_at(window_open), first_cycle_at(window_close),
             play_cycle);

    apb_expect(12'h008, 32'h1, 32'h3);

    // DESCRIPTORS AND DATA
    send_cycle = first_cycle_at(window_open + 50);
    while (cycle < send_cycle) next_cycle;
    for (section = 0; section < SECTIONS; section = section + 1) begin
      build_c_plane(section, play_symbol, 16'h0100 + section);
      send_frame;
    end
    for (section = 0; section < SECTIONS; section = section + 1) begin
      build_u_plane(section, play_symbol, 16'h0A00 + section);
      send_frame;
    end
    build_header(8'h03, UL_STREAM, play_symbol, UL_SECTION, UL_START, UL_COUNT, 16'h0C00);
    frame_length = 60;
    send_frame;
    mac_idle;
    if (cycle >= first_cycle_at(window_close)) log_error("frames sent after the window closed");

    // COMBINER
    for (column = 0; column < K; column = column + 1) begin
      comb_valid_i  = 1'b1;
      comb_first_i  = (column == 0);
      comb_symbol_i = play_symbol;
      for (lane = 0; lane < 16; lane = lane + 1) comb_data_i[32*lane+:32] = ul_iq(lane, column);
      next_cycle;
    end
    comb_valid_i  = 1'b0;
    comb_first_i  = 1'b0;
    comb_symbol_i = 16'h0;
    comb_data_i   = 512'h0;

    // PLAY-OUT, UL FRAME AND COUNTERS
    while (cycle < play_cycle + K + 8 || ul_beats_seen < UL_BEATS) next_cycle;
    repeat (8) next_cycle;
    for (counter = 0; counter < 21; counter = counter + 1) begin
      apb_expect(12'h300 + 4 * counter, expected_counter[counter], 32'hFFFF_FFFF);
    end

    apb_expect(12'h008, 32'h5, 32'h7);

    if (beats_checked != K) begin
      $display("ERROR: %0d precoder beats checked, expected %0d", beats_checked, K);
      errors = errors + 1;
    end
    if (ul_beats_seen != UL_BEATS) begin
      $display("ERROR: %0d UL beats seen, expected %0d", ul_beats_seen, UL_BEATS);
      errors = errors + 1;
    end
    repeat (4) next_cycle;
    finished = 1'b1;
    if (errors == 0) begin
      $display(
          "PASS %0s %0d cycles, %0d precoder and %0d UL beats checked, control outputs known from cycle %0d",
          TEST_NAME, cycle, beats_checked, ul_beats_seen, first_cycle_after_reset - 2);
    end else begin
      $display("FAIL %0s %0d errors, %0d cycles with an unknown control output", TEST_NAME,
               errors, unknown_cycles);
    end
    $finish;
  end

endmodule
