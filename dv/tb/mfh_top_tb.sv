// Top-level testbench of the fronthaul scheduler against its reference model.
`timescale 1ns / 1ps
module mfh_top_tb;
  import mfh_pkg::*;
  import mfh_top_tb_cfg_pkg::*;
  import mfh_top_tb_model_pkg::*;
  import mfh_top_tb_frame_pkg::*;
  import mfh_top_tb_ul_model_pkg::*;
  import mfh_top_tb_env_pkg::*;

  localparam int MODEL_LAG = 16384;  // cycles the model runs behind the block

  mfh_top_tb_if tb ();
  tb_env env;

  mfh_top #(
      .MAX_PRB_P(TB_MAX_PRB)
  ) dut (
      .clk_i          (tb.clk),
      .rst_ni         (tb.rst_ni),
      .time_ns_i      (tb.time_ns_i),
      .time_step_i    (tb.time_step_i),
      .s_axis_tdata_i (tb.s_axis_tdata_i),
      .s_axis_tkeep_i (tb.s_axis_tkeep_i),
      .s_axis_tlast_i (tb.s_axis_tlast_i),
      .s_axis_tvalid_i(tb.s_axis_tvalid_i),
      .s_axis_tready_o(tb.s_axis_tready_o),
      .m_axis_tdata_o (tb.m_axis_tdata_o),
      .m_axis_tkeep_o (tb.m_axis_tkeep_o),
      .m_axis_tlast_o (tb.m_axis_tlast_o),
      .m_axis_tuser_o (tb.m_axis_tuser_o),
      .m_axis_tvalid_o(tb.m_axis_tvalid_o),
      .m_axis_tready_i(tb.m_axis_tready_i),
      .pre_data_o     (tb.pre_data_o),
      .pre_valid_o    (tb.pre_valid_o),
      .pre_first_o    (tb.pre_first_o),
      .pre_last_o     (tb.pre_last_o),
      .pre_abort_o    (tb.pre_abort_o),
      .pre_symbol_o   (tb.pre_symbol_o),
      .comb_data_i    (tb.comb_data_i),
      .comb_valid_i   (tb.comb_valid_i),
      .comb_first_i   (tb.comb_first_i),
      .comb_symbol_i  (tb.comb_symbol_i),
      .comb_ready_o   (tb.comb_ready_o),
      .psel_i         (tb.psel_i),
      .penable_i      (tb.penable_i),
      .pwrite_i       (tb.pwrite_i),
      .paddr_i        (tb.paddr_i),
      .pwdata_i       (tb.pwdata_i),
      .pstrb_i        (tb.pstrb_i),
      .pprot_i        (tb.pprot_i),
      .prdata_o       (tb.prdata_o),
      .pready_o       (tb.pready_o),
      .pslverr_o      (tb.pslverr_o),
      .irq_o          (tb.irq_o)
  );

  // CLOCK
  initial begin
    tb.clk = 0;
    forever #5 tb.clk = ~tb.clk;
  end

  initial begin
    tb.cyc = 0;
    forever @(posedge tb.clk) tb.cyc <= tb.cyc + 1;
  end

  always @(negedge tb.clk) begin
    int n;
    n = env.seg_of(tb.cyc);
    tb.time_ns_i = env.time_in(tb.cyc);
    tb.time_step_i = env.seg_step[n] && env.seg_from[n] == tb.cyc;
    env.model.time_hist[tb.cyc&HIST_MASK] = tb.time_ns_i;
    env.model.step_hist[tb.cyc&HIST_MASK] = tb.time_step_i;
  end

  // MAC SOURCE

  always @(negedge tb.clk) begin
    if (env.ax_taken && env.tx_frame != null) begin
      env.tx_beat++;
      if (env.tx_beat == env.tx_frame.data.size()) begin
        env.tx_frame = null;
        env.tx_frames_sent++;
      end
    end
    if (!(tb.s_axis_tvalid_i && !env.ax_taken)) begin
      if (env.tx_frame == null && env.tx_queue.size() > 0 && env.tx_queue[0].start_cycle <= tb.cyc) begin
        env.tx_frame = env.tx_queue.pop_front();
        env.tx_beat  = 0;
        if (env.tx_frame.exact && env.tx_frame.start_cycle != tb.cyc)
          env.bench_error($sformatf(
                          "frame %s meant for cycle %0d starts in %0d",
                          env.tx_frame.label,
                          env.tx_frame.start_cycle,
                          tb.cyc
                          ));
      end
      if (env.tx_frame != null && env.tx_beat == env.tx_frame.pause_beat && env.tx_frame.pause_cycles > 0) begin
        // the MAC holds the frame for a while before this beat
        env.tx_frame.pause_cycles--;
        tb.s_axis_tvalid_i = 0;
      end else if (env.tx_frame != null && (env.tx_beat > 0 || !env.tx_frame.exact) && env.tx_frame.gap_pct > 0 &&
          $urandom_range(
              99
          ) < env.tx_frame.gap_pct) begin
        tb.s_axis_tvalid_i = 0;
      end else if (env.tx_frame != null) begin
        tb.s_axis_tvalid_i = 1;
        tb.s_axis_tdata_i  = env.tx_frame.data[env.tx_beat];
        tb.s_axis_tlast_i  = (env.tx_beat == env.tx_frame.data.size() - 1);
        tb.s_axis_tkeep_i  = tb.s_axis_tlast_i ? env.tx_frame.keep_last : '1;
      end else begin
        tb.s_axis_tvalid_i = 0;
        tb.s_axis_tlast_i  = 0;
        tb.s_axis_tkeep_i  = '0;
        tb.s_axis_tdata_i  = '0;
      end
    end
    env.ax_taken = 0;
  end

  // COMBINER AND MAC TRANSMIT SINK
  always @(negedge tb.clk) begin
    env.drive_combiner();
    env.drive_tready();
  end

  // SAMPLER
  // Runs on the edge that ends cycle cyc, so it sees the values of that cycle

  always @(posedge tb.clk) begin
    cyc_rec_t r;
    ul_rec_t u;
    bit rst_now;
    rst_now = env.in_reset(tb.cyc);
    r.in_reset = rst_now;
    r.ax_valid = tb.s_axis_tvalid_i && tb.s_axis_tready_o && !rst_now;
    r.ax_last = tb.s_axis_tlast_i;
    r.ax_keep = tb.s_axis_tkeep_i;
    r.ax_data = tb.s_axis_tdata_i;
    r.pre_valid = tb.pre_valid_o;
    r.pre_first = tb.pre_first_o;
    r.pre_last = tb.pre_last_o;
    r.pre_abort = tb.pre_abort_o;
    r.pre_symbol = tb.pre_symbol_o;
    r.pre_data = tb.pre_data_o;
    if (tb.cyc < 2) begin
      // With random initial state the simulator resets a flop only at an edge of
      // its reset net, which may never come at power-on before the first clock edge.
      r.pre_valid  = 0;
      r.pre_first  = 0;
      r.pre_last   = 0;
      r.pre_abort  = 0;
      r.pre_symbol = '0;
      r.pre_data   = '0;
    end
    u.comb_valid = tb.comb_valid_i && !rst_now;
    u.comb_first = tb.comb_first_i;
    u.comb_symbol = tb.comb_symbol_i;
    u.comb_data = tb.comb_data_i;
    u.m_valid = (tb.m_axis_tvalid_o === 1'b1) && !rst_now && tb.cyc >= 2;
    u.m_ready = tb.m_axis_tready_i;
    u.m_last = tb.m_axis_tlast_o;
    u.m_user = tb.m_axis_tuser_o;
    u.m_keep = tb.m_axis_tkeep_o;
    u.m_data = tb.m_axis_tdata_o;
    env.sample_tx(rst_now);
    env.ax_taken = r.ax_valid;
    env.apb_rdata_seen = tb.prdata_o;
    env.apb_err_seen = tb.pslverr_o;
    env.apb_ready_seen = tb.pready_o;

    if (env.checks_on && tb.cyc >= 2) begin
      if (rst_now) begin
        if (tb.s_axis_tready_o !== 1'b0) env.bench_error("s_axis_tready_o high in reset");
        if (tb.pready_o !== 1'b0) env.bench_error("pready_o high in reset");
        if (tb.comb_ready_o !== 1'b0) env.bench_error("comb_ready_o high in reset");
        if (tb.m_axis_tvalid_o !== 1'b0) env.bench_error("m_axis_tvalid_o high in reset");
        if (tb.irq_o !== 1'b0) env.bench_error("irq_o high in reset");
      end else begin
        if (tb.s_axis_tready_o !== 1'b1) begin
          if (tb.s_axis_tvalid_i) env.stall_cycles++;
          env.bench_error("s_axis_tready_o low outside reset");
        end
        if (tb.pready_o !== 1'b1) env.bench_error("pready_o low outside reset");
        if (tb.comb_ready_o !== 1'b1) env.bench_error("comb_ready_o low outside reset");
        if ($isunknown({tb.pre_valid_o, tb.pre_first_o, tb.pre_last_o, tb.pre_abort_o, tb.irq_o}))
          env.bench_error("unknown value on a precoder sideband or irq_o");
      end
      // play-out gaps between a first and a last beat
      if (!rst_now) begin
        if (tb.pre_valid_o && tb.pre_first_o) env.pre_in_symbol = 1;
        else if (env.pre_in_symbol && !tb.pre_valid_o) env.playout_gaps++;
        if (tb.pre_valid_o && tb.pre_last_o) env.pre_in_symbol = 0;
      end else env.pre_in_symbol = 0;
    end

    env.log_q.push_back(r);
    env.ul_q.push_back(u);
    while (env.log_q.size() > MODEL_LAG) begin
      bit was_running;
      was_running = env.model.running;
      if (!env.model.process(env.log_cycle, env.log_q[0])) begin
        if (env.log_q.size() > 8 * MODEL_LAG && !env.model_blocked_reported) begin
          env.bench_error("env.model waits for an unresolved commit");
          env.model_blocked_reported = 1;
        end
        break;
      end
      env.ul.process(env.log_cycle, env.log_q[0], env.ul_q[0], was_running);
      void'(env.log_q.pop_front());
      void'(env.ul_q.pop_front());
      env.log_cycle++;
    end
  end

  // EXACT-CYCLE ASSERTION
  // The first beat of every symbol must leave in the first cycle whose block
  // time is at or past its play-out instant.
  logic first_on_instant;
  logic checks_on;
  always @(negedge tb.clk) checks_on = env.checks_on && tb.cyc >= 1;

  always @(negedge tb.clk) begin
    longint unsigned p_ns;
    int verdict;
    first_on_instant = 1;
    if (env.checks_on && tb.cyc >= 2 && !env.in_reset(
            tb.cyc
        ) && tb.pre_valid_o && tb.pre_first_o) begin
      verdict = env.model.first_beat_on_instant(int'(tb.pre_symbol_o), env.block_time(tb.cyc),
                                                env.block_time(tb.cyc - 1), p_ns);
      first_on_instant = (verdict == 1);
      if (verdict == 1) begin
        env.first_exact_pass++;
        void'(env.table_id(p_ns));
      end else if (verdict == 0) begin
        env.first_exact_fail++;
        env.bench_error($sformatf(
                        "first beat of symbol %0d in cycle %0d, block time %0d, play-out instant %0d",
                        tb.pre_symbol_o,
                        tb.cyc,
                        env.block_time(
                            tb.cyc
                        ),
                        p_ns
                        ));
      end else begin
        env.first_exact_unknown++;
        env.bench_error($sformatf(
                        "first beat of symbol %0d in cycle %0d matches no scheduled symbol",
                        tb.pre_symbol_o,
                        tb.cyc
                        ));
      end
    end
  end

  FirstBeatOnInstant :
  assert property (@(posedge tb.clk) disable iff (!checks_on || tb.cyc < 2) (tb.pre_valid_o && tb.pre_first_o) |-> first_on_instant)
  else env.bench_error("FirstBeatOnInstant failed");

  // WATCHDOG
  always @(posedge tb.clk) begin
    if (tb.cyc > env.max_cycles) begin
      $display("FAIL %s watchdog at cycle %0d", env.test_name, tb.cyc);
      $finish;
    end
  end


  // TEST SELECTION
  initial begin
    string name;
    env = new();
    env.vif = tb;
    env.init();
    // A falling edge before the first clock edge resets every flop
    tb.rst_ni = 1;
    #1 tb.rst_ni = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "top_reset_values";
    env.test_name = name;
    void'($value$plusargs("MAX_CYCLES=%d", env.max_cycles));
    env.run_test(name);
    env.finish_test();
  end

endmodule
