`timescale 1ns / 1ps
module mfh_ts_tb;
  import mfh_ts_pkg::*;
  import mfh_ts_tb_frame_pkg::*;
  import mfh_ts_tb_model_pkg::*;
  import mfh_ts_tb_env_pkg::*;

  mfh_ts_tb_if tb ();
  ts_env env;

  mfh_ts_top dut (
      .clk_i          (tb.clk),
      .rst_ni         (tb.rst_ni),
      .time_bus_o     (tb.time_bus_o),
      .time_ns_o      (tb.time_ns_o),
      .time_step_o    (tb.time_step_o),
      .pps_o          (tb.pps_o),
      .rate_o         (tb.rate_o),
      .lock_o         (tb.lock_o),
      .irq_o          (tb.irq_o),
      .rx_tdata_i     (tb.rx_tdata_i),
      .rx_tkeep_i     (tb.rx_tkeep_i),
      .rx_tlast_i     (tb.rx_tlast_i),
      .rx_tvalid_i    (tb.rx_tvalid_i),
      .rx_tuser_i     (tb.rx_tuser_i),
      .rx_ts_i        (tb.rx_ts_i),
      .s_axis_tdata_i (tb.s_axis_tdata_i),
      .s_axis_tkeep_i (tb.s_axis_tkeep_i),
      .s_axis_tlast_i (tb.s_axis_tlast_i),
      .s_axis_tuser_i (tb.s_axis_tuser_i),
      .s_axis_tvalid_i(tb.s_axis_tvalid_i),
      .s_axis_tready_o(tb.s_axis_tready_o),
      .s_axis_rst_ni  (tb.rst_ni),
      .m_axis_tdata_o (tb.m_axis_tdata_o),
      .m_axis_tkeep_o (tb.m_axis_tkeep_o),
      .m_axis_tlast_o (tb.m_axis_tlast_o),
      .m_axis_tuser_o (tb.m_axis_tuser_o),
      .m_axis_tvalid_o(tb.m_axis_tvalid_o),
      .m_axis_tready_i(tb.m_axis_tready_i),
      .tx_ts_valid_i  (tb.tx_ts_valid_i),
      .tx_ts_i        (tb.tx_ts_i),
      .psel_i         (tb.psel_i),
      .penable_i      (tb.penable_i),
      .pwrite_i       (tb.pwrite_i),
      .paddr_i        (tb.paddr_i),
      .pwdata_i       (tb.pwdata_i),
      .pstrb_i        (tb.pstrb_i),
      .pprot_i        (tb.pprot_i),
      .prdata_o       (tb.prdata_o),
      .pready_o       (tb.pready_o),
      .pslverr_o      (tb.pslverr_o)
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

  // Inputs change on the falling edge, outputs are sampled on the rising one
  always @(negedge tb.clk) if (env != null) env.drive();

  always @(posedge tb.clk) if (env != null) env.sample(tb.cyc);

  // WATCHDOG
  always @(posedge tb.clk) begin
    if (env != null && tb.cyc > env.max_cycles) begin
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
    if (!$value$plusargs("TEST=%s", name)) name = "ts_timestamps";
    env.test_name = name;
    env.run_test(name);
    env.finish_test();
    $finish;
  end

endmodule
