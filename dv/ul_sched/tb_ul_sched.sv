// Unit testbench of mfh_ul_sched and mfh_pacer against a rule model of UL scheduling.
`timescale 1ns / 1ps

module tb_ul_sched;
  import mfh_pkg::*;
  import mfh_unit_result_pkg::*;

  parameter int unsigned SEED = 1;

  localparam int unsigned WATCHDOG = 2_000_000;  // cycles for the whole bench
  localparam int unsigned WINDOW = 320;  // pacer check window, 1 us
  localparam longint TIME_BASE = 64'd7_000_000_000;  // block time of cycle 0, ns

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  // DUT PORTS
  mfh_cfg_t                                             cfg;
  mfh_cfg_derived_t                                     cfg_derived;
  logic             [       TIME_W-1:0]                 block_time;
  mfh_ul_ctx_t      [  UL_CONTEXTS-1:0]                 ctx;
  logic             [  UL_CONTEXTS-1:0][UL_ENTRIES-1:0] pending;
  logic                                                 desc_rd_valid;
  logic             [     UL_CTX_W-1:0]                 desc_rd_ctx;
  logic             [   UL_ENTRY_W-1:0]                 desc_rd_entry;
  logic                                                 desc_rd_ack;
  mfh_ul_desc_t                                         desc_rd_data;
  logic                                                 sect_done;
  logic             [     UL_CTX_W-1:0]                 sect_done_ctx;
  logic             [   UL_ENTRY_W-1:0]                 sect_done_entry;
  logic             [  UL_CONTEXTS-1:0]                 busy;
  logic             [FRAME_BYTES_W-1:0]                 pace_bytes;
  logic             [      PACER_W-1:0]                 pace_level;
  logic                                                 pace_take;
  logic                                                 pkt_valid;
  logic                                                 pkt_ready;
  mfh_ul_pkt_t                                          pkt;
  logic                                                 late;

  mfh_ul_sched dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_active_i     (cfg),
      .cfg_derived_i    (cfg_derived),
      .block_time_i     (block_time),
      .ctx_i            (ctx),
      .pending_i        (pending),
      .desc_rd_valid_o  (desc_rd_valid),
      .desc_rd_ctx_o    (desc_rd_ctx),
      .desc_rd_entry_o  (desc_rd_entry),
      .desc_rd_ack_i    (desc_rd_ack),
      .desc_rd_data_i   (desc_rd_data),
      .sect_done_o      (sect_done),
      .sect_done_ctx_o  (sect_done_ctx),
      .sect_done_entry_o(sect_done_entry),
      .busy_o           (busy),
      .pace_bytes_o     (pace_bytes),
      .pace_level_i     (pace_level),
      .pace_take_o      (pace_take),
      .pkt_valid_o      (pkt_valid),
      .pkt_ready_i      (pkt_ready),
      .pkt_o            (pkt),
      .late_o           (late)
  );

  mfh_pacer u_pacer (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rate_i        (cfg.pacer_rate),
      .overhead_i    (cfg.pacer_overhead),
      .max_pkt_prbs_i(cfg_derived.max_pkt_prbs),
      .frame_bytes_i (pace_bytes),
      .level_o       (pace_level),
      .take_i        (pace_take)
  );

  // SPECIFICATION FORMULAS
  function automatic int max_prbs_of(input int mtu);
    return (mtu - 18) / 48;
  endfunction

  function automatic int frame_bytes(input int count);
    return 32 + 48 * count;
  endfunction

  function automatic int frame_beats(input int count);
    return (frame_bytes(count) + 63) / 64;
  endfunction

  // ceil((UL_START_LAT + beats - 1) x 3.125 ns)
  function automatic longint start_lead_ns(input int count);
    longint cycles = longint'(UL_START_LAT + frame_beats(count) - 1);
    return (cycles * 3125 + 999) / 1000;
  endfunction

  function automatic longint charge_of(input int bytes, input int overhead);
    return 16 * longint'(bytes + overhead);
  endfunction

  // Symbol a is older than symbol b, modulo 2^16
  function automatic bit older(input logic [SYM_W-1:0] a, input logic [SYM_W-1:0] b);
    logic [SYM_W-1:0] diff = b - a;
    return diff != 0 && !diff[SYM_W-1];
  endfunction

  // ENVIRONMENT STATE
  // The bench's view of the contexts, descriptor RAM, egress and time. Every
  // signal the DUT samples changes on a rising edge through nonblocking
  // assignments.
  mfh_ul_desc_t desc_mem                                    [UL_CONTEXTS][UL_ENTRIES];
  int           cyc;
  int unsigned  ready_pct;  // probability that the descriptor port is free
  int unsigned  stall_pct;  // egress read stall probability
  int unsigned  hold_pct;  // egress not ready while idle
  logic         ready_r;
  logic         ack_r;
  logic         stall_r;
  logic         pkt_ready_r;
  int           reads_left;
  int           reads_next;
  logic         read_now;

  // The egress model reads from the cycle after a start is reported and is
  // ready for the next start when at most two reads of earlier packets are
  // left after the cycle, as the egress is
  assign desc_rd_ack = ack_r;
  assign read_now    = reads_left > 0 && !stall_r;
  assign reads_next  = pkt_valid ? frame_beats(int'(pkt.prb_count)) + reads_left - int'(read_now)
                                 : reads_left - int'(read_now);
  assign pkt_ready   = pkt_ready_r;

  // MODEL STATE
  typedef struct {
    bit present;
    bit done;
    bit dropped;
    int sent;  // PRBs started
    int packets;
  } entry_model_t;

  entry_model_t entries[UL_CONTEXTS][UL_ENTRIES];
  int elig_since[UL_CONTEXTS];  // -1 while not eligible
  int elig_before[UL_CONTEXTS];  // as it was in the cycle before
  int table_change_cyc;
  longint bucket;  // b(t) of the current cycle
  longint prev_bucket;  // b(t - 1)
  longint prev_now;  // block time of the cycle before
  longint prev_rate;
  longint prev_charge;  // of the packet offered in the cycle before
  longint prev_cap;
  int errors;
  int late_count;
  int start_count;
  int gap_cycles;  // pkt_ready with work waiting and no start
  bit gap_candidate;  // this cycle is idle unless a start is reported next
  longint paced_charge;  // charge of every packet of a paced test, 0 otherwise
  int paced_gaps;  // as gap_cycles, in cycles whose bucket holds that charge
  bit paced_candidate;
  int first_start_cyc;
  int last_start_cyc;
  int last_start_beats;
  int window_cyc[$];
  longint cap_history[$];  // cap in bytes, one per cycle
  longint window_bytes[$];
  longint window_worst;  // largest bytes in one window minus the limit
  int start_log_ctx[$];
  int start_log_stream[$];
  int start_log_count[$];
  longint start_log_due[$];
  int start_log_cyc[$];
  int event_log_cyc[$];  // starts and drops
  bit count_gaps;

  task automatic error(input string msg);
    errors++;
    if (errors <= 10) $display("  error at cycle %0d: %s", cyc, msg);
  endtask

  function automatic bit ctx_live(input int c);
    return ctx[c].valid && ctx[c].full;
  endfunction

  function automatic longint due_of(input int c, input int s);
    return longint'(ctx[c].start_ns) + longint'(cfg.ul_deadline_ns[s]);
  endfunction

  // Lowest entry of a class with a packet not yet started, -1 when none
  function automatic int head_entry(input int c, input int s);
    for (int j = 0; j < SECTIONS_PER_STREAM; j++) begin
      int e = s * SECTIONS_PER_STREAM + j;
      if (entries[c][e].present && !entries[c][e].done) return e;
    end
    return -1;
  endfunction

  function automatic int head_count(input int c, input int e);
    int rest = int'(desc_mem[c][e].prb_count) - entries[c][e].sent;
    int limit = int'(cfg_derived.max_pkt_prbs);
    return rest < limit ? rest : limit;
  endfunction

  function automatic bit head_late(input int c, input int e, input longint now);
    return now + start_lead_ns(head_count(c, e)) > due_of(c, e / SECTIONS_PER_STREAM);
  endfunction

  // Class (c1, s1) goes before class (c2, s2)
  function automatic bit goes_before(input int c1, input int s1, input int c2, input int s2);
    longint d1 = due_of(c1, s1);
    longint d2 = due_of(c2, s2);
    if (d1 != d2) return d1 < d2;
    if (ctx[c1].symbol != ctx[c2].symbol) return older(ctx[c1].symbol, ctx[c2].symbol);
    return s1 < s2;
  endfunction

  function automatic bit work_waiting();
    for (int c = 0; c < UL_CONTEXTS; c++) begin
      if (elig_since[c] < 0) continue;
      for (int s = 0; s < LAYERS; s++) if (head_entry(c, s) >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit all_done();
    for (int c = 0; c < UL_CONTEXTS; c++) begin
      for (int e = 0; e < UL_ENTRIES; e++) begin
        if (entries[c][e].present && !entries[c][e].done) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // CHECKS OF ONE PACKET START
  // Made in the cycle the start is reported, against the start cycle's time,
  // bucket and eligibility.
  task automatic check_start(input longint now);
    int c = int'(pkt.ctx);
    int s = int'(pkt.stream);
    int e = head_entry(c, s);
    int count;
    longint charge_limit;
    longint sum;

    if (!pace_take) error("start without pace_take");
    if (!ctx_live(c)) begin
      error($sformatf("start from context %0d that is not full", c));
      return;
    end
    if (elig_before[c] < 0) error($sformatf("start from context %0d before UL_TX_OPEN", c));
    if (prev_bucket + prev_rate < prev_charge) begin
      error($sformatf("start with bucket %0d and charge %0d", prev_bucket, prev_charge));
    end
    if (now < longint'(ctx[c].start_ns) + longint'(cfg.ul_tx_open_ns)) begin
      error("start before S(n) + UL_TX_OPEN");
    end
    if (e < 0) begin
      error($sformatf("start from class %0d/%0d with no section left", c, s));
      return;
    end

    // Fields of the head packet of the class
    count = head_count(c, e);
    if (pkt.symbol != ctx[c].symbol || pkt.slot != ctx[c].slot) error("symbol or slot field");
    if (pkt.section != desc_mem[c][e].section) begin
      error($sformatf("section %0d, expected %0d (entry order)", pkt.section, desc_mem[c][e].section
            ));
    end
    if (int'(pkt.start_prb) != int'(desc_mem[c][e].start_prb) + entries[c][e].sent) begin
      error($sformatf(
            "start PRB %0d, expected %0d",
            pkt.start_prb,
            int'(desc_mem[c][e].start_prb) + entries[c][e].sent
            ));
    end
    if (int'(pkt.prb_count) != count)
      error($sformatf("PRB count %0d, expected %0d", pkt.prb_count, count));
    if (prev_charge != charge_of(frame_bytes(count), int'(cfg.pacer_overhead))) begin
      error("pace_bytes is not the frame length");
    end
    if (now + start_lead_ns(count) > due_of(c, s)) error("start after its latest start");

    // Earliest deadline first among classes eligible for UL_CHOICE_LAT cycles
    if (cyc - 1 - table_change_cyc >= int'(UL_CHOICE_LAT)) begin
      for (int c2 = 0; c2 < UL_CONTEXTS; c2++) begin
        if (elig_before[c2] < 0 || cyc - 1 - elig_before[c2] < int'(UL_CHOICE_LAT)) continue;
        for (int s2 = 0; s2 < LAYERS; s2++) begin
          int e2 = head_entry(c2, s2);
          if ((c2 == c && s2 == s) || e2 < 0) continue;
          if (head_late(c2, e2, now)) continue;
          if (goes_before(c2, s2, c, s)) begin
            error($sformatf(
                  "class %0d/%0d (due %0d) started ahead of %0d/%0d (due %0d)",
                  c,
                  s,
                  due_of(
                      c, s
                  ),
                  c2,
                  s2,
                  due_of(
                      c2, s2
                  )
                  ));
          end
        end
      end
    end

    // Section bookkeeping
    entries[c][e].sent += count;
    entries[c][e].packets++;
    if (entries[c][e].sent >= int'(desc_mem[c][e].prb_count)) begin
      entries[c][e].done = 1'b1;
      if (!sect_done || int'(sect_done_ctx) != c || int'(sect_done_entry) != e) begin
        error("last packet of a section without its sect_done");
      end
    end else if (sect_done) begin
      error("sect_done before the last packet of a section");
    end
    if (late) error("late_o with a start");

    // Pacer window
    window_cyc.push_back(cyc - 1);
    window_bytes.push_back(longint'(frame_bytes(count) + int'(cfg.pacer_overhead)));
    while (window_cyc[0] <= cyc - 1 - int'(WINDOW)) begin
      void'(window_cyc.pop_front());
      void'(window_bytes.pop_front());
    end
    sum = 0;
    foreach (window_bytes[i]) sum += window_bytes[i];
    // The bucket may still hold the cap of a set replaced inside the window
    charge_limit = 0;
    foreach (cap_history[i]) if (cap_history[i] > charge_limit) charge_limit = cap_history[i];
    charge_limit += longint'(cfg.pacer_rate) * WINDOW / 16;
    if (sum - charge_limit > window_worst) window_worst = sum - charge_limit;
    if (sum > charge_limit) begin
      error($sformatf("%0d bytes started in %0d cycles, limit %0d", sum, WINDOW, charge_limit));
    end

    start_count++;
    if (first_start_cyc < 0) first_start_cyc = cyc - 1;
    last_start_cyc   = cyc - 1;
    last_start_beats = frame_beats(count);
    start_log_ctx.push_back(c);
    start_log_stream.push_back(s);
    start_log_count.push_back(count);
    start_log_due.push_back(due_of(c, s));
    start_log_cyc.push_back(cyc - 1);
    event_log_cyc.push_back(cyc - 1);
  endtask

  // CHECKS OF ONE DROP
  task automatic check_drop(input longint now);
    int c = int'(sect_done_ctx);
    int e = int'(sect_done_entry);
    int s = e / SECTIONS_PER_STREAM;
    if (!late) begin
      error("sect_done without a start or late_o");
      return;
    end
    if (!ctx_live(c)) error("drop from a context that is not full");
    if (head_entry(c, s) != e) begin
      error($sformatf("drop of entry %0d/%0d that is not the head of its class", c, e));
      return;
    end
    if (!head_late(c, e, now)) error($sformatf("drop of %0d/%0d that could still start", c, e));
    entries[c][e].done    = 1'b1;
    entries[c][e].dropped = 1'b1;
    late_count++;
    event_log_cyc.push_back(cyc - 1);
  endtask

  // CYCLE MODEL
  // A start is reported in the cycle after it, so the model checks it then
  // and updates the bucket of the start cycle a cycle late.
  always @(posedge clk) begin
    longint now;
    logic   start;
    longint cap;
    cyc++;
    now   = longint'(block_time);
    start = pkt_valid;

    // Next block time, 3.125 ns per cycle
    block_time <= TIME_BASE + (longint'(cyc) * 3125) / 1000;

    if (!rst_n) begin
      if (pkt_valid || desc_rd_valid || sect_done || late || pace_take) begin
        error("output active in reset");
      end
      reads_left  <= 0;
      pkt_ready_r <= 1'b0;
      ack_r       <= 1'b0;
    end else begin
      // Bucket of this cycle from the cycle before and its start
      bucket = prev_bucket + prev_rate;
      if (start) bucket -= prev_charge;
      if (bucket > prev_cap) bucket = prev_cap;
      if (!pace_take && longint'(pace_level) != bucket) begin
        error($sformatf("pace_level %0d, bucket %0d", pace_level, bucket));
      end

      // Eligibility as the specification defines it
      elig_before = elig_since;
      for (int c = 0; c < UL_CONTEXTS; c++) begin
        if (!ctx_live(c)) elig_since[c] = -1;
        else if (elig_since[c] < 0 &&
                 now >= longint'(ctx[c].start_ns) + longint'(cfg.ul_tx_open_ns)) begin
          elig_since[c] = cyc;
        end
      end

      // Pacer
      cap = 16 * longint'(frame_bytes(int'(cfg_derived.max_pkt_prbs)) + int'(cfg.pacer_overhead));
      if (pace_take != start) error("pace_take without a reported start");
      if (pkt_valid && !busy[pkt.ctx]) error("reported packet without busy");

      if (start) check_start(prev_now);
      else if (sect_done) check_drop(prev_now);
      else if (late) error("late_o without sect_done");

      // A cycle with pkt_ready high and work waiting is idle when no start
      // is reported for it in the next cycle. A start is never made in the
      // cycle after another.
      if (gap_candidate && !start) gap_cycles++;
      gap_candidate = count_gaps && !pace_take && pkt_ready && first_start_cyc >= 0 &&
                      work_waiting();

      // The same in a paced test, counted only when b(t) + PACER_RATE holds
      // the charge, so that the pacer allows the start
      if (paced_candidate && !start) paced_gaps++;
      paced_candidate = paced_charge > 0 && !pace_take && pkt_ready && first_start_cyc >= 0 &&
                        work_waiting() && bucket + longint'(cfg.pacer_rate) >= paced_charge;

      cap_history.push_back(cap / 16);
      if (cap_history.size() > int'(WINDOW) + 1) void'(cap_history.pop_front());

      prev_bucket = bucket;
      prev_now    = now;
      prev_rate   = longint'(cfg.pacer_rate);
      prev_charge = charge_of(int'(pace_bytes), int'(cfg.pacer_overhead));
      prev_cap    = cap;

      // Contexts clear pending one cycle after sect_done
      if (sect_done) pending[sect_done_ctx][sect_done_entry] <= 1'b0;

      // Descriptor RAM, read once when the port is free and acknowledged
      // with the data in the next cycle
      if (desc_rd_valid && ready_r && !ack_r) begin
        desc_rd_data <= desc_mem[desc_rd_ctx][desc_rd_entry];
        ack_r        <= 1'b1;
      end else begin
        desc_rd_data <= mfh_ul_desc_t'($urandom);
        ack_r        <= 1'b0;
      end

      // Egress reads
      reads_left  <= reads_next;
      pkt_ready_r <= (($urandom % 100) >= hold_pct) && reads_next <= 2;
    end

    ready_r <= ($urandom % 100) < ready_pct;
    stall_r <= ($urandom % 100) < stall_pct;

    if (cyc > int'(WATCHDOG)) begin
      $display("FAIL ul_sched_watchdog bench ran past %0d cycles", WATCHDOG);
      $finish;
    end
  end

  // SCENARIO HELPERS
  // Scenario changes are made on a rising edge with nonblocking assignments,
  // as the contexts would make them.
  task automatic clear_model();
    foreach (entries[c, e]) entries[c][e] = '{default: 0};
    foreach (elig_since[c]) elig_since[c] = -1;
    foreach (elig_before[c]) elig_before[c] = -1;
    bucket           = 0;
    prev_bucket      = 0;
    prev_now         = 0;
    prev_rate        = 0;
    prev_charge      = 0;
    prev_cap         = 0;
    late_count       = 0;
    start_count      = 0;
    gap_cycles       = 0;
    gap_candidate    = 1'b0;
    paced_charge     = 0;
    paced_gaps       = 0;
    paced_candidate  = 1'b0;
    first_start_cyc  = -1;
    last_start_cyc   = -1;
    last_start_beats = 0;
    window_worst     = -1_000_000;
    table_change_cyc = -1000;
    count_gaps       = 1'b0;
    window_cyc.delete();
    cap_history.delete();
    window_bytes.delete();
    start_log_ctx.delete();
    start_log_stream.delete();
    start_log_count.delete();
    start_log_due.delete();
    start_log_cyc.delete();
    event_log_cyc.delete();
  endtask

  task automatic set_mtu(input int mtu);
    @(posedge clk);
    cfg.mtu                  <= MTU_W'(mtu);
    cfg_derived.max_pkt_prbs <= PRB_W'(max_prbs_of(mtu));
  endtask

  task automatic set_deadline(input int s, input int ns);
    @(posedge clk);
    cfg.ul_deadline_ns[s] <= DELTA_W'(ns);
    table_change_cyc = cyc;
  endtask

  task automatic default_cfg();
    cfg                      <= '0;
    cfg.ul_tx_open_ns        <= '0;
    cfg.pacer_rate           <= 16'd625;
    cfg.pacer_overhead       <= 8'd24;
    cfg.mtu                  <= MTU_W'(9000);
    cfg_derived.max_pkt_prbs <= PRB_W'(max_prbs_of(9000));
    for (int s = 0; s < LAYERS; s++) cfg.ul_deadline_ns[s] <= DELTA_W'(50000);
  endtask

  task automatic do_reset(input int cycles);
    @(posedge clk);
    rst_n   <= 1'b0;
    ctx     <= '0;
    pending <= '0;
    default_cfg();
    ready_pct = 100;
    stall_pct = 0;
    hold_pct  = 0;
    repeat (cycles) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic open_context(input int c, input int symbol, input longint start_ns,
                              input int slot);
    @(posedge clk);
    ctx[c].valid    <= 1'b1;
    ctx[c].full     <= 1'b0;
    ctx[c].slot     <= 2'(slot);
    ctx[c].symbol   <= SYM_W'(symbol);
    ctx[c].start_ns <= TIME_W'(start_ns);
    ctx[c].cfg      <= '0;
  endtask

  task automatic add_section(input int c, input int s, input int section, input int start,
                             input int count);
    int e = s * SECTIONS_PER_STREAM + (section % SECTIONS_PER_STREAM);
    @(posedge clk);
    desc_mem[c][e].section   = SECT_W'(section);
    desc_mem[c][e].start_prb = PRB_W'(start);
    desc_mem[c][e].prb_count = PRB_W'(count);
    entries[c][e]            = '{present: 1'b1, default: 0};
    pending[c][e] <= 1'b1;
  endtask

  task automatic fill_context(input int c);
    @(posedge clk);
    ctx[c].full <= 1'b1;
  endtask

  task automatic free_context(input int c);
    @(posedge clk);
    ctx[c].valid <= 1'b0;
    ctx[c].full  <= 1'b0;
    pending[c]   <= '0;
    for (int e = 0; e < UL_ENTRIES; e++) entries[c][e].present = 1'b0;
  endtask

  function automatic longint time_now();
    return longint'(block_time);
  endfunction

  // Waits until every section is sent or dropped, false on time-out
  task automatic wait_done(input int limit, output bit ok);
    int waited = 0;
    while (!all_done() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    // Let the last packet's reads finish
    repeat (200) @(posedge clk);
    ok = all_done();
  endtask

  // RESULTS
  task automatic finish_test(input string name, input bit extra_ok, input string extra_reason);
    if (errors != 0) test_result(name, $sformatf("%0d model mismatches, first shown above", errors));
    else test_result(name, extra_ok ? "" : extra_reason);
    errors = 0;
  endtask

  `include "tests_ul_sched.svh"

  initial begin
    int unsigned seed = SEED;
    // +seed=N runs the random tests on another seed without a rebuild
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    // Reset falls before the first clock edge, so that the flops take it from
    // their random start values
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    cyc    = 0;
    errors = 0;
    reads_left  <= 0;
    block_time  <= TIME_BASE;
    ready_r     <= 1'b1;
    ack_r       <= 1'b0;
    stall_r     <= 1'b0;
    pkt_ready_r <= 1'b0;
    clear_model();
    run_tests();
    print_totals();
    $finish;
  end

endmodule
