// Time-sync core top level: PTP slave port, PHC and servo on the scheduler's clock.
module mfh_ts_top
  import mfh_ts_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Time and status
    output mfh_ts_bus_t                 time_bus_o,
    output logic        [TIME_NS_W-1:0] time_ns_o,
    output logic                        time_step_o,
    output logic                        pps_o,
    output logic signed [   RATE_W-1:0] rate_o,
    output logic                        lock_o,
    output logic                        irq_o,

    // MAC receive tap
    input logic          [TS_BEAT_W-1:0] rx_tdata_i,
    input logic          [TS_KEEP_W-1:0] rx_tkeep_i,
    input logic                          rx_tlast_i,
    input logic                          rx_tvalid_i,
    input logic                          rx_tuser_i,
    input mfh_ts_rx_ts_t                 rx_ts_i,

    // Egress stream from the scheduler
    input  logic [TS_BEAT_W-1:0] s_axis_tdata_i,
    input  logic [TS_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                 s_axis_tlast_i,
    input  logic                 s_axis_tuser_i,
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic                 s_axis_rst_ni,    // reset of the scheduler that drives s_axis

    // MAC transmit
    output logic              [TS_BEAT_W-1:0] m_axis_tdata_o,
    output logic              [TS_KEEP_W-1:0] m_axis_tkeep_o,
    output logic                              m_axis_tlast_o,
    output mfh_ts_tx_user_t                   m_axis_tuser_o,
    output logic                              m_axis_tvalid_o,
    input  logic                              m_axis_tready_i,
    input  logic                              tx_ts_valid_i,
    input  mfh_ts_tx_report_t                 tx_ts_i,

    // APB4
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic [  TS_APB_AW-1:0] paddr_i,
    input  logic [  TS_APB_DW-1:0] pwdata_i,
    input  logic [TS_APB_DW/8-1:0] pstrb_i,
    input  logic [            2:0] pprot_i,
    output logic [  TS_APB_DW-1:0] prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o
);

  `include "mfh_assert.svh"

  // RESET
  logic rst_n;

  mfh_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // SCHEDULER RESET
  // The reset synchronizer keeps a pulse shorter than a cycle. Its output
  // falls at once, so it passes a bit synchronizer before the merge, which
  // keeps running, uses it as data.
  logic egress_rst_n;
  logic egress_run;

  mfh_rst_sync u_egress_rst_sync (
      .clk_i (clk_i),
      .rst_ni(s_axis_rst_ni),
      .rst_no(egress_rst_n)
  );

  mfh_bit_sync #(
      .RESET_VALUE(1'b1)
  ) u_egress_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (egress_rst_n),
      .q_o   (egress_run)
  );

  // REGISTERS
  mfh_ts_cfg_t                           cfg;
  logic                                  sw_step_valid;
  mfh_ts_step_t                          sw_step;
  logic                                  snapshot_request;
  logic                                  rate_write;
  logic signed    [     RATE_W-1:0]      rate_wdata;
  mfh_ts_time_t                          snapshot;
  logic           [    EPOCH_W-1:0]      snapshot_epoch;
  logic           [TS_COUNTERS-1:0][1:0] cnt_inc;

  // Unit results
  mfh_ts_bus_t                           bus;
  logic           [    EPOCH_W-1:0]      epoch;
  logic signed    [     RATE_W-1:0]      rate;
  mfh_ts_state_e                         state;
  logic                                  servo_step_valid;
  mfh_ts_step_t                          servo_step;
  logic           [    EPOCH_W-1:0]      servo_step_epoch;
  logic                                  servo_step_needs_en;
  mfh_ts_last_t                          last;
  logic                                  new_sample;
  logic                                  pd_valid;
  logic                                  ms_valid;
  logic                                  msg_valid;
  mfh_ts_msg_t                           msg;
  logic                                  t3_valid;
  mfh_ts_t3_t                            t3;
  logic                                  dreq_valid;
  logic           [      SEQ_W-1:0]      dreq_seq;
  logic                                  sample_valid;
  mfh_ts_sample_t                        sample;
  logic                                  sync_timeout;
  logic                                  await_follow_up;
  logic                                  dreq_outstanding;
  logic           [TS_COUNTERS-1:0]      phc_cnt_ev;
  logic           [TS_COUNTERS-1:0]      rx_cnt_ev;
  logic           [TS_COUNTERS-1:0]      tx_cnt_ev;
  logic           [TS_COUNTERS-1:0]      proto_cnt_ev;
  logic           [TS_COUNTERS-1:0]      servo_cnt_ev;

  // EPOCH_DISCARD has two sources, the exchange and the servo, and both may count in one cycle
  logic           [TS_COUNTERS-1:0][2:0] cnt_sum;
  logic           [TS_COUNTERS-1:0]      over_two;

  always_comb begin
    for (int c = 0; c < TS_COUNTERS; c++) begin
      cnt_sum[c] = 3'(phc_cnt_ev[c]) + 3'(rx_cnt_ev[c]) + 3'(tx_cnt_ev[c]) + 3'(proto_cnt_ev[c]) +
          3'(servo_cnt_ev[c]);
      cnt_inc[c] = cnt_sum[c][1:0];
      over_two[c] = cnt_sum[c] > 3'd2;
    end
  end

  mfh_ts_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o),
      .cfg_o             (cfg),
      .sw_step_valid_o   (sw_step_valid),
      .sw_step_o         (sw_step),
      .snapshot_o        (snapshot_request),
      .rate_write_o      (rate_write),
      .rate_wdata_o      (rate_wdata),
      .snapshot_i        (snapshot),
      .snapshot_epoch_i  (snapshot_epoch),
      .state_i           (state),
      .epoch_i           (epoch),
      .step_cycle_i      (bus.step),
      .pd_valid_i        (pd_valid),
      .ms_valid_i        (ms_valid),
      .await_follow_up_i (await_follow_up),
      .dreq_outstanding_i(dreq_outstanding),
      .rate_i            (rate),
      .last_i            (last),
      .new_sample_i      (new_sample),
      .cnt_inc_i         (cnt_inc)
  );

  // CLOCK
  mfh_ts_phc u_phc (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .rate_i               (rate),
      .sw_step_valid_i      (sw_step_valid),
      .sw_step_i            (sw_step),
      .servo_step_valid_i   (servo_step_valid),
      .servo_step_i         (servo_step),
      .servo_step_epoch_i   (servo_step_epoch),
      .servo_step_needs_en_i(servo_step_needs_en),
      .snapshot_i           (snapshot_request),
      .snapshot_o           (snapshot),
      .snapshot_epoch_o     (snapshot_epoch),
      .bus_o                (bus),
      .epoch_o              (epoch),
      .time_ns_o            (time_ns_o),
      .time_step_o          (time_step_o),
      .pps_o                (pps_o),
      .cnt_ev_o             (phc_cnt_ev)
  );

  // RECEIVE TAP
  mfh_ts_rx u_rx (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .rx_tdata_i (rx_tdata_i),
      .rx_tkeep_i (rx_tkeep_i),
      .rx_tlast_i (rx_tlast_i),
      .rx_tvalid_i(rx_tvalid_i),
      .rx_tuser_i (rx_tuser_i),
      .rx_ts_i    (rx_ts_i),
      .msg_valid_o(msg_valid),
      .msg_o      (msg),
      .cnt_ev_o   (rx_cnt_ev)
  );

  // TRANSMIT MERGE
  mfh_ts_tx u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .egress_run_i   (egress_run),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .tx_ts_valid_i  (tx_ts_valid_i),
      .tx_ts_i        (tx_ts_i),
      .dreq_valid_i   (dreq_valid),
      .dreq_seq_i     (dreq_seq),
      .t3_valid_o     (t3_valid),
      .t3_o           (t3),
      .cnt_ev_o       (tx_cnt_ev)
  );

  // EXCHANGE
  mfh_ts_proto u_proto (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .msg_valid_i       (msg_valid),
      .msg_i             (msg),
      .t3_valid_i        (t3_valid),
      .t3_i              (t3),
      .epoch_i           (epoch),
      .dreq_valid_o      (dreq_valid),
      .dreq_seq_o        (dreq_seq),
      .sample_valid_o    (sample_valid),
      .sample_o          (sample),
      .sync_timeout_o    (sync_timeout),
      .await_follow_up_o (await_follow_up),
      .dreq_outstanding_o(dreq_outstanding),
      .latest_ms_valid_o (ms_valid),
      .cnt_ev_o          (proto_cnt_ev)
  );

  // SERVO
  mfh_ts_servo u_servo (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .sample_valid_i       (sample_valid),
      .sample_i             (sample),
      .sync_timeout_i       (sync_timeout),
      .epoch_i              (epoch),
      .rate_write_i         (rate_write),
      .rate_wdata_i         (rate_wdata),
      .rate_o               (rate),
      .state_o              (state),
      .servo_step_valid_o   (servo_step_valid),
      .servo_step_o         (servo_step),
      .servo_step_epoch_o   (servo_step_epoch),
      .servo_step_needs_en_o(servo_step_needs_en),
      .last_o               (last),
      .new_sample_o         (new_sample),
      .pd_valid_o           (pd_valid),
      .cnt_ev_o             (servo_cnt_ev)
  );

  // OUTPUTS
  assign time_bus_o = bus;
  assign rate_o     = rate;
  assign lock_o     = state == SERVO_LOCKED;

  // ASSERTIONS
  `MFH_ASSERT_KNOWN(TimeOutputsKnown, {time_bus_o, time_ns_o, time_step_o, pps_o, lock_o}, clk_i,
                    rst_n)
  `MFH_ASSERT_NEVER(ThreeSources, |over_two, clk_i, rst_n)
  // The scheduler holds an offered beat until it is taken, or until its own reset
  `MFH_ASSERT(EgressHeld, $past(s_axis_tvalid_i && !s_axis_tready_o && egress_rst_n)
                          && egress_rst_n |-> s_axis_tvalid_i && $stable
                          ({s_axis_tdata_i, s_axis_tkeep_i, s_axis_tlast_i, s_axis_tuser_i}),
              clk_i, rst_n)
  // A servo step of the current epoch that software's command meets is
  // counted as dropped in the next cycle, and the servo finishes its sample
  logic servo_step_current;

  assign servo_step_current = servo_step_valid && (servo_step_epoch == epoch) &&
      (!servo_step_needs_en || cfg.step_en);

  `MFH_ASSERT(DroppedStepCounted, $past(sw_step_valid && servo_step_current)
                                  |-> phc_cnt_ev[CNT_STEP_DROPPED], clk_i, rst_n)
  `MFH_ASSERT(StepEpochAgrees, $past(servo_step_valid) |-> new_sample == $past
                               (servo_step_epoch == epoch), clk_i, rst_n)

endmodule
