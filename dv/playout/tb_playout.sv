// Unit testbench of mfh_playout with a DL ring model and an elastic CTB read-port model.
`timescale 1ns / 1ps

module tb_playout;
  import mfh_pkg::*;
  import mfh_unit_result_pkg::*;

  parameter int unsigned SEED = 1;

  localparam int unsigned CTB_CAP = 12;  // requests in flight plus buffered beats
  localparam int unsigned LAT_MIN = 4;
  localparam int unsigned LAT_MAX = 8;
  localparam int unsigned BANK_DELAY = 2;  // accept to bank read, cycles
  localparam int unsigned CLEAR_CYCLES = 40;  // shortened slot clear
  localparam int unsigned WATCHDOG = 200_000;
  localparam int OPEN_LEAD = 30;  // window open before prefetch, cycles

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  // DUT PORTS
  mfh_sym_ev_t                               ev_prefetch_next;
  mfh_sym_ev_t                               ev_playout_next;
  logic                                      ev_abandon;
  mfh_slot_state_e [DL_SLOTS-1:0]            slot_state;
  logic            [DL_SLOTS-1:0][SYM_W-1:0] slot_symbol;
  logic                                      advance;
  logic            [         1:0]            advance_slot;
  logic                                      release_slot_valid;
  logic            [         1:0]            release_slot;
  logic                                      play_start;
  logic            [         1:0]            play_start_slot;
  logic                                      rd_valid;
  logic                                      rd_ready;
  logic            [         1:0]            rd_slot;
  logic signed     [    KS_W-1:0]            rd_k;
  logic            [  BEAT_W-1:0]            rd_data;
  logic                                      rd_data_valid;
  logic                                      rd_data_ready;
  logic                                      rd_discard;
  logic            [  BEAT_W-1:0]            pre_data;
  logic                                      pre_valid;
  logic                                      pre_first;
  logic                                      pre_last;
  logic                                      pre_abort;
  logic            [   SYM_W-1:0]            pre_symbol;
  logic            [         2:0]            abandoned;
  logic                                      played;

  mfh_playout dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ev_prefetch_next_i(ev_prefetch_next),
      .ev_playout_next_i (ev_playout_next),
      .ev_abandon_i      (ev_abandon),
      .slot_state_i     (slot_state),
      .slot_symbol_i    (slot_symbol),
      .advance_o        (advance),
      .advance_slot_o   (advance_slot),
      .release_o        (release_slot_valid),
      .release_slot_o   (release_slot),
      .play_start_o     (play_start),
      .play_start_slot_o(play_start_slot),
      .rd_valid_o       (rd_valid),
      .rd_ready_i       (rd_ready),
      .rd_slot_o        (rd_slot),
      .rd_k_o           (rd_k),
      .rd_data_i        (rd_data),
      .rd_data_valid_i  (rd_data_valid),
      .rd_data_ready_o  (rd_data_ready),
      .rd_discard_i     (rd_discard),
      .pre_data_o       (pre_data),
      .pre_valid_o      (pre_valid),
      .pre_first_o      (pre_first),
      .pre_last_o       (pre_last),
      .pre_abort_o      (pre_abort),
      .pre_symbol_o     (pre_symbol),
      .abandoned_o      (abandoned),
      .played_o         (played)
  );

  // RE CONTENT
  // Every RE of a slot is a function of the symbol that owns the slot, so a
  // beat read from the wrong symbol or position shows up in the data.
  function automatic logic [RE_W-1:0] re_value(input logic [SYM_W-1:0] symbol, input int k,
                                               input int layer);
    return {symbol[7:0], 4'(layer), 12'(k), 8'hA5 ^ symbol[15:8]};
  endfunction

  // SCHEDULE
  // One entry per symbol the bench plays, instants in bench cycles
  typedef struct {
    logic [SYM_W-1:0] symbol;
    int               prefetch;    // F
    int               playout;     // P
    int               prbs;
    int               layers;
    bit               has_slot;
    int               beats;       // beats expected, -1 when it plays whole
    bit               guard;       // expected to be abandoned at its prefetch
    int               open_cycle;  // -1 until the window opens
  } sym_plan_t;

  // Expected precoder outputs, by cycle
  typedef struct {
    logic              valid;
    logic              first;
    logic              last;
    logic              abort;
    logic [SYM_W-1:0]  symbol;
    logic [BEAT_W-1:0] data;
  } beat_t;

  typedef struct {
    logic [1:0]       slot;
    int               k;
    int               bank_cycle;
    int               ready_cycle;
    logic             discard;
    logic [SYM_W-1:0] symbol;
  } request_t;

  // Handshakes and ring controls of one cycle, sampled before its closing edge
  typedef struct {
    logic                   advance;
    logic [1:0]             advance_slot;
    logic                   release_slot_valid;
    logic [1:0]             release_slot;
    logic                   play_start;
    logic [1:0]             play_start_slot;
    logic                   rd_valid;
    logic                   rd_ready;
    logic [1:0]             rd_slot;
    logic signed [KS_W-1:0] rd_k;
    logic                   rd_data_valid;
    logic                   rd_data_ready;
    logic [2:0]             abandoned;
    logic                   played;
    logic                   ev_abandon;
  } sample_t;

  sample_t                     smp;
  sym_plan_t                   plan             [       $];
  beat_t                       expect_beats     [int];
  int                          step_cycles      [       $];
  request_t                    requests         [       $];

  int                          cycle;
  int                          errors;
  int                          played_count;
  int                          abandoned_count;
  int                          exp_played;
  int                          exp_abandoned;
  int                          clear_left       [DL_SLOTS];
  mfh_slot_state_e             ring_state       [DL_SLOTS];
  logic            [SYM_W-1:0] ring_symbol      [DL_SLOTS];
  int                          hold_percent;
  int                          last_ready_cycle;
  string                       first_error;

  always_comb begin
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      slot_state[slot]  = ring_state[slot];
      slot_symbol[slot] = ring_symbol[slot];
    end
  end

  task automatic note_error(input string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("  cycle %0d: %s", cycle, text);
  endtask

  function automatic beat_t expected_beat(input sym_plan_t entry, input int k, input bit last,
                                          input bit abort);
    beat_t beat;
    beat.valid  = 1'b1;
    beat.first  = k == 0;
    beat.last   = last;
    beat.abort  = abort;
    beat.symbol = entry.symbol;
    beat.data   = '0;
    for (int layer = 0; layer < entry.layers; layer++) begin
      beat.data[layer*RE_W+:RE_W] = re_value(entry.symbol, k, layer);
    end
    return beat;
  endfunction

  // Expected beats of every planned symbol, cut at the first step in its play-out
  task automatic build_expectation();
    expect_beats.delete();
    exp_played    = 0;
    exp_abandoned = 0;
    foreach (plan[i]) begin
      int k_total;
      int stop;
      bit aborted;
      k_total = 12 * plan[i].prbs;
      if (plan[i].guard && plan[i].open_cycle >= 0) exp_abandoned++;
      if (!plan[i].has_slot || plan[i].guard || plan[i].open_cycle < 0 || stepped(plan[i]))
        continue;
      stop    = plan[i].playout + k_total - 1;
      aborted = 1'b0;
      // A step on or before the play-out instant leaves nothing to send
      foreach (step_cycles[s]) begin
        if (step_cycles[s] > plan[i].prefetch && step_cycles[s] <= stop) begin
          stop    = step_cycles[s] > plan[i].playout ? step_cycles[s] : plan[i].playout - 1;
          aborted = 1'b1;
        end
      end
      if (!aborted) exp_played++;
      for (int t = plan[i].playout; t <= stop; t++) begin
        expect_beats[t] =
            expected_beat(plan[i], t - plan[i].playout, t == stop, aborted && t == stop);
      end
    end
  endtask

  // RING AND EVENT DRIVERS
  // Inputs of cycle t are driven half a cycle before the edge that ends t;
  // the DUT's answers are then sampled and applied at that edge. Events are
  // driven two cycles before their instants, also when a step in between
  // withdraws them, as a cleared ENABLE does in the block.
  task automatic drive_cycle();
    ev_prefetch_next = '0;
    ev_playout_next  = '0;
    ev_abandon       = 1'b0;
    foreach (plan[i]) begin
      if (plan[i].prefetch - 2 == cycle) begin
        ev_prefetch_next.valid      = 1'b1;
        ev_prefetch_next.symbol     = plan[i].symbol;
        ev_prefetch_next.cfg.prbs   = PRB_W'(plan[i].prbs);
        ev_prefetch_next.cfg.layers = LAYER_CNT_W'(plan[i].layers);
      end
      if (plan[i].playout - 2 == cycle) begin
        ev_playout_next.valid      = 1'b1;
        ev_playout_next.symbol     = plan[i].symbol;
        ev_playout_next.cfg.prbs   = PRB_W'(plan[i].prbs);
        ev_playout_next.cfg.layers = LAYER_CNT_W'(plan[i].layers);
      end
    end
    foreach (step_cycles[s]) if (step_cycles[s] - 1 == cycle) ev_abandon = 1'b1;

    // CTB output head, elastic and in order
    rd_data_valid = 1'b0;
    rd_data       = '0;
    rd_discard    = 1'b0;
    if (requests.size() > 0 && requests[0].ready_cycle <= cycle) begin
      rd_data_valid = 1'b1;
      rd_discard    = requests[0].discard;
      if (!requests[0].discard) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          rd_data[layer*RE_W+:RE_W] = re_value(requests[0].symbol, requests[0].k, layer);
        end
      end
    end

    // Random holds only while enough beats are queued to cover the latency
    rd_ready = requests.size() < CTB_CAP;
    if (requests.size() > LAT_MAX + 1 && $urandom_range(99) < hold_percent) rd_ready = 1'b0;
  endtask

  task automatic sample_cycle();
    smp.advance            = advance;
    smp.advance_slot       = advance_slot;
    smp.release_slot_valid = release_slot_valid;
    smp.release_slot       = release_slot;
    smp.play_start         = play_start;
    smp.play_start_slot    = play_start_slot;
    smp.rd_valid           = rd_valid;
    smp.rd_ready           = rd_ready;
    smp.rd_slot            = rd_slot;
    smp.rd_k               = rd_k;
    smp.rd_data_valid      = rd_data_valid;
    smp.rd_data_ready      = rd_data_ready;
    smp.abandoned          = abandoned;
    smp.played             = played;
    smp.ev_abandon         = ev_abandon;
  endtask

  // Applied just after the edge, from the values sampled before it
  task automatic apply_cycle();
    // CTB read requests and bank reads
    foreach (requests[i]) begin
      if (requests[i].bank_cycle == cycle) begin
        requests[i].discard = ring_state[requests[i].slot] != SLOT_PLAYING;
        requests[i].symbol  = ring_symbol[requests[i].slot];
      end
    end
    if (smp.rd_data_valid && smp.rd_data_ready) void'(requests.pop_front());
    if (smp.rd_valid && smp.rd_ready) begin
      request_t request;
      int       ready_at;
      ready_at = cycle + $urandom_range(LAT_MAX, LAT_MIN);
      if (ready_at < last_ready_cycle) ready_at = last_ready_cycle;
      last_ready_cycle    = ready_at;
      request.slot        = smp.rd_slot;
      request.k           = int'(smp.rd_k);
      request.bank_cycle  = cycle + BANK_DELAY;
      request.ready_cycle = ready_at;
      request.discard     = 1'b1;
      request.symbol      = '0;
      requests.push_back(request);
    end

    // Ring: abandon wins over release, release over smp.advance
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      if (ring_state[slot] == SLOT_CLEAR) begin
        if (clear_left[slot] == 0) ring_state[slot] = SLOT_FREE;
        else clear_left[slot]--;
      end
    end
    if (smp.ev_abandon) begin
      for (int slot = 0; slot < DL_SLOTS; slot++) begin
        if (ring_state[slot] inside {SLOT_RECEIVING, SLOT_PLAYING}) begin
          ring_state[slot] = SLOT_CLEAR;
          clear_left[slot] = CLEAR_CYCLES;
        end
      end
    end else begin
      if (smp.release_slot_valid) begin
        if (!(ring_state[smp.release_slot] inside {SLOT_RECEIVING, SLOT_PLAYING}))
          note_error($sformatf(
                     "release of slot %0d in state %s",
                     smp.release_slot,
                     ring_state[smp.release_slot].name()
                     ));
        ring_state[smp.release_slot] = SLOT_CLEAR;
        clear_left[smp.release_slot] = CLEAR_CYCLES;
      end
      if (smp.advance && !(smp.release_slot_valid && smp.release_slot == smp.advance_slot)) begin
        if (ring_state[smp.advance_slot] != SLOT_RECEIVING)
          note_error($sformatf(
                     "smp.advance of slot %0d in state %s",
                     smp.advance_slot,
                     ring_state[smp.advance_slot].name()
                     ));
        ring_state[smp.advance_slot] = SLOT_PLAYING;
      end
    end
    if (smp.advance != smp.play_start || (smp.advance && smp.advance_slot != smp.play_start_slot))
      note_error("smp.play_start differs from smp.advance");

    // An abandon in the cycle of a refusal takes the slot and counts it, so
    // the refusal is not counted then, as in mfh_top
    played_count += int'(smp.played);
    if (!smp.ev_abandon) abandoned_count += int'(smp.abandoned);
  endtask

  // Outputs registered at the edge that starts cycle t, compared in t
  task automatic check_outputs();
    beat_t exp;
    exp = '{valid: 1'b0, first: 1'b0, last: 1'b0, abort: 1'b0, symbol: '0, data: '0};
    if (expect_beats.exists(cycle)) exp = expect_beats[cycle];
    if ({pre_valid, pre_first, pre_last, pre_abort} !== {exp.valid, exp.first, exp.last, exp.abort})
      note_error($sformatf(
                 "sideband v/f/l/a %b%b%b%b, expected %b%b%b%b",
                 pre_valid,
                 pre_first,
                 pre_last,
                 pre_abort,
                 exp.valid,
                 exp.first,
                 exp.last,
                 exp.abort
                 ));
    else if (pre_symbol !== exp.symbol)
      note_error($sformatf("symbol %0d, expected %0d", pre_symbol, exp.symbol));
    else if (pre_data !== exp.data) note_error($sformatf("data of symbol %0d differs", exp.symbol));
  endtask

  // A symbol's window opens OPEN_LEAD cycles before its prefetch. It gets a
  // slot only when one is FREE then, unless the plan denies it one.
  task automatic open_windows(inout int next_open, output bit changed);
    changed = 1'b0;
    while (next_open < plan.size() && plan[next_open].prefetch - OPEN_LEAD <= cycle) begin
      int slot;
      slot = -1;
      plan[next_open].open_cycle = cycle;
      if (plan[next_open].has_slot) begin
        for (int s = 0; s < DL_SLOTS; s++) if (slot < 0 && ring_state[s] == SLOT_FREE) slot = s;
        if (slot >= 0) begin
          ring_state[slot]  = SLOT_RECEIVING;
          ring_symbol[slot] = plan[next_open].symbol;
        end else begin
          plan[next_open].has_slot = 1'b0;
        end
      end
      changed = 1'b1;
      next_open++;
    end
  endtask

  task automatic reset_bench();
    plan.delete();
    step_cycles.delete();
    requests.delete();
    expect_beats.delete();
    errors           = 0;
    first_error      = "";
    played_count     = 0;
    abandoned_count  = 0;
    last_ready_cycle = 0;
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      ring_state[slot]  = SLOT_FREE;
      ring_symbol[slot] = '0;
      clear_left[slot]  = 0;
    end
    ev_prefetch_next = '0;
    ev_playout_next  = '0;
    ev_abandon       = 1'b0;
    rd_ready      = 1'b0;
    rd_data_valid = 1'b0;
    rd_data       = '0;
    rd_discard    = 1'b0;
    rst_n         = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
  endtask

  // Runs the plan to its last expected beat plus a margin. With derive set,
  // the guard flags come from the play-out rule instead of the plan.
  task automatic run_plan(input string name, input bit derive = 1'b0, input bit check = 1'b1,
                          input int stop_cycle = 0);
    int last_cycle;
    int next_open;
    bit changed;
    last_cycle = 0;
    next_open  = 0;
    foreach (plan[i]) begin
      int end_cycle;
      end_cycle = plan[i].playout + 12 * plan[i].prbs;
      if (end_cycle > last_cycle) last_cycle = end_cycle;
    end
    last_cycle += 30;
    if (stop_cycle > 0) last_cycle = stop_cycle;
    if (last_cycle > WATCHDOG) $fatal(1, "bench: plan longer than the watchdog");
    while (cycle < last_cycle) begin
      open_windows(next_open, changed);
      if (changed || cycle == 0) begin
        if (derive) derive_guards();
        build_expectation();
      end
      if (check) check_outputs();
      drive_cycle();
      #0.5;
      sample_cycle();
      @(posedge clk);
      #0.1;
      apply_cycle();
      @(negedge clk);
      cycle++;
    end
    if (!check) return;
    if (played_count != exp_played)
      note_error($sformatf("played_o pulses %0d, expected %0d", played_count, exp_played));
    if (abandoned_count != exp_abandoned)
      note_error($sformatf("abandoned_o count %0d, expected %0d", abandoned_count, exp_abandoned));
    for (int slot = 0; slot < DL_SLOTS; slot++) begin
      if (ring_state[slot] inside {SLOT_RECEIVING, SLOT_PLAYING})
        note_error($sformatf("slot %0d left %s", slot, ring_state[slot].name()));
    end
    if (requests.size() != 0) note_error("CTB reads left undrained");
    if (derive) begin
      $display("  %s: %0d symbols, %0d played whole, %0d abandoned at prefetch, %0d steps", name,
               plan.size(), exp_played, exp_abandoned, step_cycles.size());
    end
    test_result(name, errors == 0 ? "" : first_error);
  endtask

  // A step between a symbol's window open and its prefetch takes its slot
  function automatic bit stepped(input sym_plan_t entry);
    foreach (step_cycles[s]) begin
      if (step_cycles[s] > entry.open_cycle && step_cycles[s] <= entry.prefetch) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Play-out rule: a symbol is abandoned at its prefetch when the last beat
  // of the symbol played before it leaves at or after that prefetch
  task automatic derive_guards();
    int busy_until;
    busy_until = -1;
    foreach (plan[i]) begin
      plan[i].guard = 1'b0;
      if (plan[i].has_slot && !stepped(plan[i]) && plan[i].open_cycle >= 0) begin
        if (busy_until >= plan[i].prefetch) begin
          plan[i].guard = 1'b1;
        end else begin
          busy_until = plan[i].playout + 12 * plan[i].prbs - 1;
          foreach (step_cycles[s]) begin
            if (step_cycles[s] > plan[i].prefetch && step_cycles[s] <= busy_until)
              busy_until = step_cycles[s];
          end
        end
      end
    end
  endtask

  function automatic sym_plan_t make_symbol(input int symbol, input int prefetch, input int lead,
                                            input int prbs, input int layers);
    sym_plan_t entry;
    entry.symbol     = SYM_W'(symbol);
    entry.prefetch   = prefetch;
    entry.playout    = prefetch + lead;
    entry.prbs       = prbs;
    entry.layers     = layers;
    entry.has_slot   = 1'b1;
    entry.beats      = -1;
    entry.guard      = 1'b0;
    entry.open_cycle = -1;
    return entry;
  endfunction

  // A symbol from cycle 10 with a time step in cycle step_at, then the next symbol
  task automatic run_step_case(input string name, input int symbol, input int prbs,
                               input int step_at, input int next_prefetch, input int next_lead = 12);
    reset_bench();
    plan.push_back(make_symbol(symbol, 10, 12, prbs, 16));
    step_cycles.push_back(step_at);
    plan.push_back(make_symbol(symbol + 1, next_prefetch, next_lead, prbs, 16));
    run_plan(name);
  endtask

  // TESTS
  initial begin
    void'($urandom(SEED));
    hold_percent = 30;

    // Exact first beat, K beats and lane masking over carrier and layer sizes
    reset_bench();
    plan.push_back(make_symbol(100, 10, 13, 1, 1));
    plan.push_back(make_symbol(101, 60, 12, 5, 4));
    plan.push_back(make_symbol(102, 150, 40, 16, 16));
    run_plan("playout_first_beat_exact");

    // Full carrier, then the symbol-number wrap
    reset_bench();
    plan.push_back(make_symbol(16'hFFFF, 10, 20, 275, 16));
    plan.push_back(make_symbol(16'h0000, 3350, 13, 3, 7));
    run_plan("playout_full_carrier_and_wrap");

    // Tightest spacing: the next prefetch one cycle after the last beat
    reset_bench();
    plan.push_back(make_symbol(7, 10, 12, 2, 16));
    plan.push_back(make_symbol(8, 22 + 24, 12, 2, 16));
    plan.push_back(make_symbol(9, 58 + 24, 12, 2, 16));
    run_plan("playout_tightest_spacing");

    // Prefetch on the last beat's cycle: abandoned, ring release collision
    reset_bench();
    plan.push_back(make_symbol(20, 10, 12, 2, 16));
    plan.push_back(make_symbol(21, 22 + 23, 12, 2, 16));
    plan[1].guard = 1'b1;
    plan.push_back(make_symbol(22, 120, 12, 2, 16));
    run_plan("playout_guard_on_last_beat");

    // Prefetch in the middle of the previous play-out and during its fill
    reset_bench();
    plan.push_back(make_symbol(30, 10, 12, 3, 16));
    plan.push_back(make_symbol(31, 30, 12, 3, 16));
    plan[1].guard = 1'b1;
    plan.push_back(make_symbol(32, 100, 20, 1, 2));
    plan.push_back(make_symbol(33, 105, 20, 1, 2));
    plan[3].guard = 1'b1;
    run_plan("playout_guard_mid_symbol");

    // Step in the middle of the beats: aborted beat, then a clean symbol
    run_step_case("playout_abort_mid_symbol", 40, 4, 22 + 17, 80, 14);

    // Step during the fill: nothing sent, in-flight reads dropped
    run_step_case("playout_abort_during_fill", 50, 4, 16, 40);

    // Step on the cycle of the last beat: aborted, not played
    run_step_case("playout_abort_on_last_beat", 60, 2, 22 + 23, 90);

    // Step on the play-out instant: the symbol sends nothing
    run_step_case("playout_abort_on_instant", 70, 2, 22, 60);

    // A symbol without a slot sends nothing and its play-out event is ignored
    reset_bench();
    plan.push_back(make_symbol(80, 10, 12, 2, 16));
    plan[0].has_slot = 1'b0;
    plan.push_back(make_symbol(81, 60, 12, 2, 16));
    run_plan("playout_no_slot");

    // Random spacing, sizes and steps on a fixed seed
    for (int round = 0; round < 4; round++) begin
      int start;
      reset_bench();
      start = 10;
      for (int n = 0; n < 12; n++) begin
        int prbs;
        int lead;
        prbs = $urandom_range(6, 1);
        lead = $urandom_range(30, 12);
        plan.push_back(make_symbol(200 + n, start, lead, prbs, $urandom_range(16, 1)));
        start += lead + 12 * prbs + $urandom_range(
            24
        ) - 8;  // may land inside the previous play-out
        if ($urandom_range(9) == 0) step_cycles.push_back(start - $urandom_range(30, 2));
      end
      run_plan($sformatf("playout_random_%0d", round), 1'b1);
    end

    // Reset in the middle of a play-out, then a symbol from the first cycles
    reset_bench();
    plan.push_back(make_symbol(90, 10, 12, 10, 16));
    run_plan("", 1'b0, 1'b0, 40);
    reset_bench();
    plan.push_back(make_symbol(91, 2, 12, 2, 16));
    run_plan("playout_reset_mid_symbol");

    print_totals();
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (40 * WATCHDOG) @(posedge clk);
    $display("FAIL playout_watchdog cycle limit reached");
    print_totals(1);
    $finish;
  end

endmodule
