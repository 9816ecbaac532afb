// Unit testbench of mfh_egress with scheduler, context, UL buffer read-port and MAC models.
`timescale 1ns / 1ps

module tb_egress;
  import mfh_pkg::*;
  import mfh_unit_result_pkg::*;

  parameter int unsigned SEED = 1;

  localparam int RD_LAT = 5;  // accepted read to data at the buffer output
  localparam int BANK_STAGE = 2;  // accepted read to its bank cycle
  localparam int RD_CREDITS = 6;  // reads held or in flight
  localparam int START_LAT = 8;  // UL_START_LAT
  localparam int WATCHDOG = 400_000;
  localparam int MAX_ERRORS = 10;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  // DUT PORTS
  mfh_cfg_t                        cfg;
  logic                            pkt_valid;
  logic                            pkt_ready;
  mfh_ul_pkt_t                     pkt;
  mfh_ul_ctx_t [  UL_CONTEXTS-1:0] ctx;
  logic        [  UL_CONTEXTS-1:0] busy;
  logic                            rd_valid;
  logic                            rd_ready;
  logic        [              1:0] rd_slot;
  logic        [      LAYER_W-1:0] rd_layer;
  logic signed [         KS_W-1:0] rd_k;
  logic        [       BEAT_W-1:0] rd_data;
  logic                            rd_data_valid;
  logic                            rd_data_ready;
  logic                            rd_discard;
  logic        [       BEAT_W-1:0] tdata;
  logic        [       KEEP_W-1:0] tkeep;
  logic                            tlast;
  logic                            tuser;
  logic                            tvalid;
  logic                            tready;
  logic                            packet;
  logic        [FRAME_BYTES_W-1:0] bytes;
  logic                            killed;

  mfh_egress dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_active_i   (cfg),
      .pkt_valid_i    (pkt_valid),
      .pkt_ready_o    (pkt_ready),
      .pkt_i          (pkt),
      .ctx_i          (ctx),
      .busy_o         (busy),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_slot_o      (rd_slot),
      .rd_layer_o     (rd_layer),
      .rd_k_o         (rd_k),
      .rd_data_i      (rd_data),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_ready_o(rd_data_ready),
      .rd_discard_i   (rd_discard),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .packet_o       (packet),
      .bytes_o        (bytes),
      .killed_o       (killed)
  );

  // EXPECTED FRAMES
  // One per scheduler handshake, written from the frame format. Reads and
  // kills are decided by the issue rule below, the payload from the buffer
  // model's contents.
  class Frame;
    mfh_ul_pkt_t        pkt;
    logic        [47:0] dst_mac;
    logic        [47:0] src_mac;
    logic        [15:0] ethertype;
    logic        [15:0] seq;
    int                 beats;
    int                 frame_bytes;
    longint             start;
    int                 reads;
    bit                 reading;  // reads still to issue
    bit                 killed;
    bit                 discard                                           [];
    int                 carrier_k;
    longint             first_offer;
    bit                 ready_run;  // tready high from the start to t + 7
  endclass

  Frame frames[$];  // started, last beat not yet taken
  int rx_beat;  // beats of frames[0] taken
  longint rx_first_offer;

  // BUFFER MODEL
  typedef struct {
    Frame              frame;
    int                beat;
    int                slot;
    int                layer;
    int                k;
    longint            bank_cycle;
    longint            ready_cycle;
    logic [BEAT_W-1:0] data;
    bit                discard;
    bit                decided;
  } read_t;

  read_t reads_q[$];  // accepted, not yet popped, in order
  int held;  // reads held or in flight, as the buffer counts credits
  bit slot_full[UL_SLOTS];
  int slot_prbs[UL_SLOTS];
  int read_history[$];  // context of each read accepted in the last cycles
  longint read_cycles[$];

  // CONTEXT MODEL
  typedef struct {
    longint at;
    int     ctx;
    bit     live;    // full with its slot FULL, else freed and slot released
    int     symbol;
  } ctx_event_t;

  typedef struct {
    int frame_index;  // by start order in the test
    int after_reads;
    int delay;
    int refill_delay;  // the slot is filled again after this, 0 for never
    int symbol_step;  // symbol of the refill against the frame's own
    bit swap;  // the context turns to another symbol in one cycle, never invalid
  } kill_trigger_t;

  mfh_ul_ctx_t ctx_now[UL_CONTEXTS];
  ctx_event_t ctx_events[$];
  kill_trigger_t kill_triggers[$];

  // SCHEDULER MODEL
  mfh_ul_pkt_t sched_q[$];
  int sched_gap_pct;
  bit kill_next_start;  // free the context in the cycle the next packet is offered
  int frames_started;

  // MAC MODEL
  int ready_mode;  // 0 always, 1 random, 2 bursty
  int ready_pct;
  int burst_left;
  bit burst_high;
  int timed_frames;  // frames whose first beat was checked on t + 8
  bit check_no_idle;
  bit in_burst;
  int idle_cycles;
  bit cfg_change;

  // STATE
  longint cycle;
  int errors;
  int test_frames;
  int test_killed;
  int test_discarded;
  logic [15:0] seq_expect[LAYERS];
  bit prev_stall;
  logic [BEAT_W+KEEP_W+1:0] prev_beat;
  bit verbose;

  function automatic void fail(input string msg);
    if (errors < MAX_ERRORS) $display("  error at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // Resource element stored in the buffer at (slot, layer, k)
  function automatic logic [31:0] re_value(input int slot, input int layer, input int k);
    return {4'hA, 2'(slot), 2'b01, 4'(layer), 4'(k * 3 + 1), 16'(k)};
  endfunction

  function automatic logic [BEAT_W-1:0] row_data(input int slot, input int layer, input int k);
    logic [BEAT_W-1:0] data;
    data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (k + lane >= 0 && k + lane < 12 * slot_prbs[slot]) begin
        data[32*lane+:32] = re_value(slot, layer, k + lane);
      end
    end
    return data;
  endfunction

  function automatic bit ctx_live(input Frame frame);
    mfh_ul_ctx_t c;
    c = ctx_now[frame.pkt.ctx];
    return c.valid && c.full && (c.slot == frame.pkt.slot) && (c.symbol == frame.pkt.symbol);
  endfunction

  // Beat m of a frame, built byte by byte from the frame format
  function automatic void expected_beat(input Frame frame, input int m,
                                        output logic [BEAT_W-1:0] data,
                                        output logic [KEEP_W-1:0] keep);
    int byte_count;
    data = '0;
    keep = '1;
    if (m == frame.beats - 1) begin
      byte_count = frame.frame_bytes - 64 * (frame.beats - 1);
      keep = '0;
      for (int b = 0; b < byte_count; b++) keep[b] = 1'b1;
    end
    if (m == 0) begin
      for (int b = 0; b < 6; b++) begin
        data[8*b+:8]     = frame.dst_mac[8*(5-b)+:8];
        data[8*(6+b)+:8] = frame.src_mac[8*(5-b)+:8];
      end
      data[8*12+:8] = frame.ethertype[15:8];
      data[8*13+:8] = frame.ethertype[7:0];
      data[8*14+:8] = 8'h04;
      data[8*15+:8] = 8'(frame.pkt.stream);
      data[8*16+:8] = frame.pkt.symbol[15:8];
      data[8*17+:8] = frame.pkt.symbol[7:0];
      data[8*18+:8] = frame.pkt.section;
      data[8*20+:8] = 8'(16'(frame.pkt.start_prb) >> 8);
      data[8*21+:8] = 8'(frame.pkt.start_prb);
      data[8*22+:8] = 8'(16'(frame.pkt.prb_count) >> 8);
      data[8*23+:8] = 8'(frame.pkt.prb_count);
      data[8*24+:8] = frame.seq[15:8];
      data[8*25+:8] = frame.seq[7:0];
    end
    // RE j sits in bytes 32 + 4j, lane (j + 8) mod 16 of beat (j + 8) div 16
    if (m < frame.reads && !frame.discard[m]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int j;
        int k;
        j = 16 * m + lane - 8;
        k = 12 * int'(frame.pkt.start_prb) + j;
        if (j >= 0 && j < 12 * int'(frame.pkt.prb_count) && k < frame.carrier_k) begin
          data[32*lane+:32] = re_value(int'(frame.pkt.slot), int'(frame.pkt.stream), k);
        end
      end
    end
  endfunction

  // ONE CYCLE OF THE MODELS
  // Runs on the clock edge that ends the cycle, reads every signal of that
  // cycle and drives the next cycle's inputs with nonblocking assignments.
  task automatic model_cycle();
    bit started;
    bit accept;
    bit pop;
    bit take;
    Frame reader;
    Frame frame;
    logic [UL_CONTEXTS-1:0] busy_expect;
    mfh_ul_pkt_t next_pkt;
    bit next_valid;
    read_t rd;

    // Busy: from a start until the last read has passed the bank stage
    busy_expect = '0;
    if (pkt_valid && pkt_ready) busy_expect[pkt.ctx] = 1'b1;
    foreach (frames[i]) begin
      if (frames[i].reading && frames[i].start < cycle) busy_expect[frames[i].pkt.ctx] = 1'b1;
    end
    foreach (read_cycles[i]) begin
      if (read_cycles[i] >= cycle - BANK_STAGE) busy_expect[read_history[i]] = 1'b1;
    end
    if (busy !== busy_expect) fail($sformatf("busy %b, expected %b", busy, busy_expect));

    // Scheduler handshake
    started = pkt_valid && pkt_ready;
    if (started) begin
      frame = new();
      frame.pkt = pkt;
      frame.dst_mac = cfg.dst_mac;
      frame.src_mac = cfg.src_mac;
      frame.ethertype = cfg.ethertype;
      frame.seq = seq_expect[pkt.stream];
      seq_expect[pkt.stream] = seq_expect[pkt.stream] + 16'd1;
      frame.frame_bytes = 32 + 48 * int'(pkt.prb_count);
      frame.beats = (frame.frame_bytes + 63) / 64;
      frame.start = cycle;
      frame.reads = 0;
      frame.reading = 1'b1;
      frame.killed = 1'b0;
      frame.discard = new[frame.beats];
      frame.carrier_k = 12 * slot_prbs[pkt.slot];
      frame.first_offer = -1;
      frame.ready_run = 1'b1;
      frames.push_back(frame);
      frames_started++;
      test_frames++;
      void'(sched_q.pop_front());
    end

    // Kill: checked every cycle while a frame has reads left
    foreach (frames[i]) begin
      if (frames[i].reading && !ctx_live(frames[i])) begin
        frames[i].reading = 1'b0;
        frames[i].killed  = 1'b1;
      end
    end

    // Reads are issued in order, one frame at a time, from the cycle after its start
    reader = null;
    foreach (frames[i]) begin
      if (reader == null && frames[i].reading && frames[i].start < cycle) reader = frames[i];
    end
    accept = rd_valid && rd_ready;
    if (reader != null && !rd_valid) fail("a live frame with reads left does not request");
    if (reader != null && reader.reads == 0 && reader.start == cycle - 1 && !accept) begin
      fail("first read not issued in the cycle after the start");
    end
    if (accept) begin
      if (reader == null) begin
        fail("read with no live frame to read for");
      end else begin
        int k_expect;
        k_expect = 12 * int'(reader.pkt.start_prb) - 8 + 16 * reader.reads;
        if (int'(rd_slot) != int'(reader.pkt.slot) || int'(rd_layer) != int'(reader.pkt.stream)
            || int'(rd_k) != k_expect) begin
          fail($sformatf(
               "read slot %0d layer %0d k %0d, expected %0d %0d %0d",
               rd_slot,
               rd_layer,
               rd_k,
               reader.pkt.slot,
               reader.pkt.stream,
               k_expect
               ));
        end
        rd.frame = reader;
        rd.beat = reader.reads;
        rd.slot = int'(rd_slot);
        rd.layer = int'(rd_layer);
        rd.k = int'(rd_k);
        rd.bank_cycle = cycle + BANK_STAGE;
        rd.ready_cycle = cycle + RD_LAT;
        rd.decided = 1'b0;
        rd.discard = 1'b0;
        rd.data = '0;
        reads_q.push_back(rd);
        read_history.push_back(int'(reader.pkt.ctx));
        read_cycles.push_back(cycle);
        reader.reads++;
        if (reader.reads == reader.beats) reader.reading = 1'b0;
        foreach (kill_triggers[t]) begin
          kill_trigger_t trigger;
          trigger = kill_triggers[t];
          if (trigger.frame_index == frame_index(
                  reader
              ) && trigger.after_reads == reader.reads) begin
            add_ctx_event(cycle + trigger.delay, int'(reader.pkt.ctx), trigger.swap,
                          int'(reader.pkt.symbol) + trigger.symbol_step);
            if (trigger.refill_delay != 0) begin
              add_ctx_event(cycle + trigger.delay + trigger.refill_delay, int'(reader.pkt.ctx),
                            1'b1, int'(reader.pkt.symbol) + trigger.symbol_step);
            end
          end
        end
      end
    end
    while (read_cycles.size() != 0 && read_cycles[0] < cycle - BANK_STAGE) begin
      void'(read_cycles.pop_front());
      void'(read_history.pop_front());
    end

    // Bank stage: a read of a slot that is not FULL comes back zero and discarded
    foreach (reads_q[i]) begin
      if (!reads_q[i].decided && reads_q[i].bank_cycle == cycle) begin
        reads_q[i].decided = 1'b1;
        if (slot_full[reads_q[i].slot]) begin
          reads_q[i].data = row_data(reads_q[i].slot, reads_q[i].layer, reads_q[i].k);
        end else begin
          reads_q[i].discard = 1'b1;
          reads_q[i].frame.discard[reads_q[i].beat] = 1'b1;
          test_discarded++;
        end
      end
    end

    // Buffer output
    pop = rd_data_valid && rd_data_ready;
    if (pop) void'(reads_q.pop_front());
    held = held + int'(accept) - int'(pop);

    // MAC
    take = tvalid && tready;
    if (prev_stall && (!tvalid || {tdata, tkeep, tlast, tuser} !== prev_beat)) begin
      fail("beat changed while stalled");
    end
    prev_stall = tvalid && !tready;
    prev_beat  = {tdata, tkeep, tlast, tuser};
    // With tready high from its start, a frame's first beat is offered on t + 8
    foreach (frames[i]) begin
      if (!tready && cycle < frames[i].start + START_LAT) frames[i].ready_run = 1'b0;
    end
    if (tvalid && rx_beat == 0 && frames.size() != 0 && frames[0].first_offer < 0) begin
      frames[0].first_offer = cycle;
      if (cycle < frames[0].start + START_LAT) fail("first beat offered before t + 8");
      if (frames[0].ready_run && cycle != frames[0].start + START_LAT) begin
        fail($sformatf("first beat offered at t + %0d", cycle - frames[0].start));
      end
      if (frames[0].ready_run) timed_frames++;
    end
    if (check_no_idle) begin
      if (tvalid) in_burst = 1'b1;
      else if (in_burst && (frames.size() != 0)) idle_cycles++;
    end

    if (take) begin
      if (frames.size() == 0) begin
        fail("beat with no frame started");
      end else begin
        logic [BEAT_W-1:0] data_expect;
        logic [KEEP_W-1:0] keep_expect;
        bit                last_expect;
        bit                user_expect;
        frame = frames[0];
        if (rx_beat >= frame.reads && !frame.killed) begin
          fail("beat sent before its read was issued");
        end
        expected_beat(frame, rx_beat, data_expect, keep_expect);
        last_expect = (rx_beat == frame.beats - 1);
        user_expect = 1'b0;
        if (last_expect) begin
          user_expect = frame.killed;
          foreach (frame.discard[b]) user_expect |= frame.discard[b];
        end
        if (tdata !== data_expect) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (tdata[32*lane+:32] !== data_expect[32*lane+:32]) begin
              fail($sformatf(
                   "seq %0d beat %0d lane %0d: %h, expected %h",
                   frame.seq,
                   rx_beat,
                   lane,
                   tdata[32*lane+:32],
                   data_expect[32*lane+:32]
                   ));
              break;
            end
          end
        end
        if (tkeep !== keep_expect) fail($sformatf("beat %0d tkeep %h", rx_beat, tkeep));
        if (tlast !== last_expect)
          fail($sformatf("beat %0d of %0d tlast %b", rx_beat, frame.beats, tlast));
        if (tuser !== user_expect) fail($sformatf("beat %0d tuser %b", rx_beat, tuser));
        if (last_expect) begin
          if (packet !== !user_expect || killed !== user_expect) fail("counter event");
          if (bytes !== (user_expect ? '0 : FRAME_BYTES_W'(frame.frame_bytes))) fail("byte count");
          if (user_expect) test_killed++;
          if (user_expect && verbose) begin
            $display("  killed: stream %0d seq %0d, %0d of %0d reads, start %0d", frame.pkt.stream,
                     frame.seq, frame.reads, frame.beats, frame.start);
          end
          void'(frames.pop_front());
          rx_beat = 0;
        end else begin
          if (packet || killed || bytes != '0) fail("counter event before the last beat");
          rx_beat++;
        end
      end
    end else if (packet || killed || bytes != '0) begin
      fail("counter event with no last beat taken");
    end

    // NEXT CYCLE INPUTS
    // Scheduler: holds a packet until taken
    next_valid = 1'b0;
    next_pkt   = pkt;
    if (sched_q.size() != 0) begin
      if (pkt_valid && !started) begin
        next_valid = 1'b1;
      end else if ($urandom_range(99) >= sched_gap_pct) begin
        next_valid = 1'b1;
        next_pkt   = sched_q[0];
        if (kill_next_start) begin
          add_ctx_event(cycle + 1, int'(next_pkt.ctx), 1'b0, 0);
          kill_next_start = 1'b0;
        end
      end
    end
    pkt_valid <= next_valid;
    pkt <= next_valid ? next_pkt : $bits(mfh_ul_pkt_t)'({$urandom, $urandom});

    // Context events
    foreach (ctx_events[i]) begin
      if (ctx_events[i].at == cycle + 1) begin
        int c;
        c = ctx_events[i].ctx;
        if (ctx_events[i].live) begin
          ctx_now[c].valid = 1'b1;
          ctx_now[c].full = 1'b1;
          ctx_now[c].symbol = 16'(ctx_events[i].symbol);
          slot_full[ctx_now[c].slot] = 1'b1;
        end else begin
          ctx_now[c].valid = 1'b0;
          ctx_now[c].full = 1'b0;
          slot_full[ctx_now[c].slot] = 1'b0;
        end
      end
    end
    for (int c = 0; c < UL_CONTEXTS; c++) ctx[c] <= ctx_now[c];

    // Buffer: credit from a register, data shown from RD_LAT after acceptance
    rd_ready <= (held < RD_CREDITS);
    if (reads_q.size() != 0 && reads_q[0].ready_cycle <= cycle + 1) begin
      rd_data_valid <= 1'b1;
      rd_data <= reads_q[0].data;
      rd_discard <= reads_q[0].discard;
    end else begin
      rd_data_valid <= 1'b0;
      rd_data <= {16{$urandom}};
      rd_discard <= 1'(($urandom));
    end

    // MAC ready
    case (ready_mode)
      0: tready <= 1'b1;
      1: tready <= ($urandom_range(99) < ready_pct);
      default: begin
        if (burst_left == 0) begin
          burst_high = !burst_high;
          burst_left = burst_high ? $urandom_range(60, 1) : $urandom_range(40, 1);
        end
        burst_left--;
        tready <= burst_high;
      end
    endcase

    // Active set: the header takes the set of the start cycle
    if (cfg_change && $urandom_range(99) < 2) begin
      cfg.dst_mac   <= {$urandom, $urandom};
      cfg.src_mac   <= {$urandom, $urandom};
      cfg.ethertype <= 16'($urandom);
    end
  endtask

  // Start order of a frame within the test
  function automatic int frame_index(input Frame frame);
    foreach (frames[i]) if (frames[i] == frame) return frames_started - frames.size() + i;
    return -1;
  endfunction

  function automatic void add_ctx_event(input longint at, input int ctx_index, input bit live,
                                        input int symbol);
    ctx_event_t event_entry;
    event_entry.at = at;
    event_entry.ctx = ctx_index;
    event_entry.live = live;
    event_entry.symbol = symbol;
    ctx_events.push_back(event_entry);
  endfunction

  task automatic add_trigger(input int frame, input int after_reads, input int delay,
                             input int refill_delay, input int symbol_step, input bit swap);
    kill_trigger_t trigger;
    trigger.frame_index = frame;
    trigger.after_reads = after_reads;
    trigger.delay = delay;
    trigger.refill_delay = refill_delay;
    trigger.symbol_step = symbol_step;
    trigger.swap = swap;
    kill_triggers.push_back(trigger);
  endtask

  // A reset held from time zero has no falling edge, so the registers take
  // it at the first clock edge. The port is checked from the second.
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      model_cycle();
    end else if (reset_seen && tvalid !== 1'b0) begin
      fail("tvalid high in reset");
    end
    reset_seen <= !rst_n;
    cycle <= cycle + 1;
  end

  // TEST CONTROL
  task automatic reset_models();
    frames.delete();
    reads_q.delete();
    read_history.delete();
    read_cycles.delete();
    ctx_events.delete();
    kill_triggers.delete();
    sched_q.delete();
    held = 0;
    rx_beat = 0;
    prev_stall = 1'b0;
    in_burst = 1'b0;
    idle_cycles = 0;
    burst_left = 0;
    burst_high = 1'b0;
    frames_started = 0;
    kill_next_start = 1'b0;
    foreach (seq_expect[s]) seq_expect[s] = '0;
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    pkt_valid <= 1'b0;
    rd_data_valid <= 1'b0;
    rd_ready <= 1'b0;
    reset_models();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic setup(input int mode, input int pct, input int gap_pct);
    ready_mode = mode;
    ready_pct = pct;
    sched_gap_pct = gap_pct;

    check_no_idle = 1'b0;
    cfg_change = 1'b0;
    cfg = '0;
    cfg.dst_mac = 48'h02_11_22_33_44_55;
    cfg.src_mac = 48'h02_66_77_88_99_AA;
    cfg.ethertype = ETYPE_DEFAULT;
    for (int c = 0; c < UL_CONTEXTS; c++) begin
      ctx_now[c] = '0;
      ctx_now[c].valid = (c < 2);
      ctx_now[c].full = (c < 2);
      ctx_now[c].slot = 2'(c % UL_SLOTS);
      ctx_now[c].symbol = 16'(100 + c);
      ctx[c] = ctx_now[c];
    end
    slot_full[0] = 1'b1;
    slot_full[1] = 1'b1;
    slot_prbs[0] = MAX_PRB;
    slot_prbs[1] = MAX_PRB;
    tready = (mode == 0);
    errors = 0;
    test_frames = 0;
    test_killed = 0;
    test_discarded = 0;
    timed_frames = 0;
    apply_reset(4);
  endtask

  function automatic mfh_ul_pkt_t make_pkt(input int ctx_index, input int stream, input int start,
                                           input int count);
    mfh_ul_pkt_t p;
    p.ctx = UL_CTX_W'(ctx_index);
    p.slot = ctx_now[ctx_index].slot;
    p.symbol = ctx_now[ctx_index].symbol;
    p.stream = LAYER_W'(stream);
    p.section = SECT_W'($urandom);
    p.start_prb = PRB_W'(start);
    p.prb_count = PRB_W'(count);
    return p;
  endfunction

  task automatic random_packets(input int number, input int max_count);
    for (int i = 0; i < number; i++) begin
      int count;
      int start;
      count = $urandom_range(max_count, 1);
      start = $urandom_range(MAX_PRB - count, 0);
      sched_q.push_back(make_pkt($urandom_range(1, 0), $urandom_range(LAYERS - 1), start, count));
    end
  endtask

  // Waits until every queued packet has left, then a few cycles more
  task automatic drain(input string name);
    longint limit;
    limit = cycle + WATCHDOG;
    while ((sched_q.size() != 0 || frames.size() != 0 || pkt_valid) && cycle < limit) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (cycle >= limit) fail("watchdog: frames still pending");
    if (tvalid) fail("port still busy after the last frame");
    if (busy != '0) fail("busy left high");
  endtask

  task automatic finish(input string name);
    test_result(name, count_failure(errors, "errors"), $sformatf(
                " (%0d frames, %0d killed, %0d discarded reads, %0d on t + 8)",
                test_frames,
                test_killed,
                test_discarded,
                timed_frames
                ));
  endtask

  task automatic expect_killed(input int count);
    if (test_killed != count) fail($sformatf("%0d frames killed, expected %0d", test_killed, count));
  endtask

  // TESTS
  task automatic test_single();
    setup(0, 100, 0);

    sched_q.push_back(make_pkt(0, 3, 10, 4));
    drain("egress_single_frame");
    finish("egress_single_frame");
  endtask

  // Every tail length, PRB 0 (negative row start), one PRB, the MTU maximum
  // and a packet ending in PRB 274
  task automatic test_sizes();
    setup(0, 100, 100);

    sched_gap_pct = 0;
    for (int i = 0; i < 7; i++) begin
      int counts[7];
      counts = '{1, 2, 3, 4, 5, 30, 187};
      sched_q.push_back(make_pkt(i % 2, i, 0, counts[i]));
      sched_q.push_back(make_pkt(i % 2, i, MAX_PRB - counts[i], counts[i]));
      sched_q.push_back(make_pkt(i % 2, i, 7, counts[i]));
    end
    drain("egress_sizes");
    finish("egress_sizes");
  endtask

  // Small carrier: lanes past K read as zero from the buffer
  task automatic test_small_carrier();
    setup(0, 100, 0);
    slot_prbs[0] = 5;
    sched_q.push_back(make_pkt(0, 1, 0, 5));
    sched_q.push_back(make_pkt(0, 2, 3, 2));
    sched_q.push_back(make_pkt(0, 4, 4, 1));
    drain("egress_small_carrier");
    finish("egress_small_carrier");
  endtask

  task automatic test_back_to_back();
    setup(0, 100, 0);

    check_no_idle = 1'b1;
    random_packets(60, 12);
    for (int i = 0; i < 20; i++) sched_q.push_back(make_pkt(i % 2, i % LAYERS, i, 1));
    random_packets(10, 187);
    drain("egress_back_to_back");
    if (idle_cycles != 0)
      fail($sformatf("%0d idle cycles between back-to-back frames", idle_cycles));
    finish("egress_back_to_back");
  endtask

  task automatic test_backpressure_random();
    setup(1, 50, 20);
    random_packets(300, 20);
    random_packets(10, 187);
    drain("egress_backpressure_random");
    finish("egress_backpressure_random");
  endtask

  task automatic test_backpressure_bursty();
    setup(2, 0, 10);
    random_packets(200, 40);
    drain("egress_backpressure_bursty");
    finish("egress_backpressure_bursty");
  endtask

  // Sparse ready: one cycle in ten
  task automatic test_backpressure_sparse();
    setup(1, 10, 0);
    random_packets(40, 8);
    drain("egress_backpressure_sparse");
    finish("egress_backpressure_sparse");
  endtask

  // Every stream's sequence runs past 2^16 on one stream
  task automatic test_seq_wrap();
    setup(0, 100, 0);
    for (int i = 0; i < 65536 + 40; i++) sched_q.push_back(make_pkt(0, 5, 0, 1));
    for (int i = 0; i < 40; i++) sched_q.push_back(make_pkt(1, i % LAYERS, 0, 1));
    drain("egress_seq_wrap");
    finish("egress_seq_wrap");
  endtask

  // Context not live at the start: header, zero payload, tuser, no read
  task automatic test_kill_at_start();
    setup(0, 100, 0);

    sched_q.push_back(make_pkt(2, 6, 20, 10));
    sched_q.push_back(make_pkt(0, 6, 20, 10));
    sched_q.push_back(make_pkt(2, 6, 20, 1));
    sched_q.push_back(make_pkt(1, 6, 20, 3));
    drain("egress_kill_at_start");
    expect_killed(2);
    if (timed_frames != 4) fail("every frame is due on t + 8");
    finish("egress_kill_at_start");
  endtask

  // The context is freed in the start cycle itself
  task automatic test_kill_on_start_cycle();
    setup(0, 100, 0);

    kill_next_start = 1'b1;
    sched_q.push_back(make_pkt(0, 7, 30, 6));
    drain("egress_kill_on_start_cycle");
    expect_killed(1);
    finish("egress_kill_on_start_cycle");
  endtask

  // Freed while reading with tready high
  task automatic test_kill_mid_frame();
    setup(0, 100, 0);
    add_trigger(1, 5, 1, 0, 0, 1'b0);
    add_trigger(3, 1, 1, 3, 0, 1'b0);
    sched_q.push_back(make_pkt(0, 0, 0, 8));
    sched_q.push_back(make_pkt(0, 1, 0, 40));
    sched_q.push_back(make_pkt(1, 2, 10, 3));
    sched_q.push_back(make_pkt(1, 3, 10, 20));
    sched_q.push_back(make_pkt(1, 3, 10, 2));
    drain("egress_kill_mid_frame");
    // Freeing context 1 also catches the last reads of the frame before at
    // the bank stage. The last packet starts after the killed frame's zero
    // beats, when its context is live again.
    expect_killed(3);
    if (timed_frames != test_frames) fail("every frame is due on t + 8");
    finish("egress_kill_mid_frame");
  endtask

  // A frame waits on tready, its context expires and a later symbol fills the
  // slot before the frame's next read
  task automatic test_kill_while_stalled();
    setup(2, 0, 0);
    for (int i = 0; i < 6; i++) begin
      add_trigger(2 * i, 10 + i, 1 + i, 2 + i, 2, 1'b0);
    end
    for (int i = 0; i < 12; i++) sched_q.push_back(make_pkt(i % 2, i, 0, 60));
    drain("egress_kill_while_stalled");
    finish("egress_kill_while_stalled");
  endtask

  // The context turns to a later symbol in one cycle while a frame reads,
  // and a packet offered for the older symbol is killed at its start
  task automatic test_kill_symbol_change();
    setup(0, 100, 0);
    add_trigger(0, 3, 1, 0, 1, 1'b1);
    sched_q.push_back(make_pkt(0, 11, 40, 12));
    sched_q.push_back(make_pkt(0, 12, 40, 12));
    sched_q.push_back(make_pkt(1, 13, 40, 2));
    drain("egress_kill_symbol_change");
    expect_killed(2);
    finish("egress_kill_symbol_change");
  endtask

  // Released just after the frame's last read: the read is discarded at the
  // bank stage, so the frame carries zero there and ends with tuser
  task automatic test_discard_after_last_read();
    setup(0, 100, 0);
    add_trigger(0, 5, 1, 0, 0, 1'b0);
    sched_q.push_back(make_pkt(0, 9, 2, 5));
    sched_q.push_back(make_pkt(1, 9, 2, 5));
    drain("egress_discard_after_last_read");
    if (test_discarded != 2) fail($sformatf("%0d reads discarded, expected 2", test_discarded));
    expect_killed(1);
    finish("egress_discard_after_last_read");
  endtask

  // Reset in mid-frame with reads in flight, then a packet in the first cycle
  task automatic test_reset_mid_traffic();
    setup(1, 60, 0);
    random_packets(30, 30);
    repeat (150) @(posedge clk);
    apply_reset(3);
    // The first cycle after reset
    pkt_valid = 1'b1;
    pkt = make_pkt(0, 5, 3, 2);
    sched_q.push_back(pkt);
    random_packets(20, 30);
    drain("egress_reset_mid_traffic");
    finish("egress_reset_mid_traffic");
  endtask

  // Everything at once: kills, refills, both contexts, random ready, set changes
  task automatic test_random();
    setup(1, 70, 15);
    cfg_change = 1'b1;
    for (int i = 0; i < 30; i++) begin
      add_trigger($urandom_range(400), $urandom_range(6, 1), $urandom_range(4, 1), $urandom_range(
                  30, 1), 0, $urandom_range(3) == 0);
    end
    random_packets(400, 30);
    drain("egress_random");
    finish("egress_random");
  endtask

  initial begin
    void'($urandom(SEED));
    verbose = $test$plusargs("verbose");
    rst_n = 1'b0;
    cycle = 0;
    pkt_valid = 1'b0;
    pkt = '0;
    rd_ready = 1'b0;
    rd_data_valid = 1'b0;
    rd_data = '0;
    rd_discard = 1'b0;
    tready = 1'b0;
    test_single();
    test_sizes();
    test_small_carrier();
    test_back_to_back();
    test_backpressure_random();
    test_backpressure_bursty();
    test_backpressure_sparse();
    test_kill_at_start();
    test_kill_on_start_cycle();
    test_kill_mid_frame();
    test_kill_while_stalled();
    test_kill_symbol_change();
    test_discard_after_last_read();
    test_reset_mid_traffic();
    test_random();
    test_seq_wrap();
    print_totals();
    $finish;
  end

endmodule
