// TX merge proof: egress beats pass once and in order, and a Delay_Req only between frames.
module ts_tx_merge
  import mfh_ts_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input mfh_ts_cfg_t                       cfg_i,
    input logic              [TS_BEAT_W-1:0] s_axis_tdata_i,
    input logic              [TS_KEEP_W-1:0] s_axis_tkeep_i,
    input logic                              s_axis_tlast_i,
    input logic                              s_axis_tuser_i,
    input logic                              s_axis_tvalid_i,
    input logic                              egress_run_i,
    input logic                              m_axis_tready_i,
    input logic                              tx_ts_valid_i,
    input mfh_ts_tx_report_t                 tx_ts_i,
    input logic                              dreq_valid_i,
    input logic              [    SEQ_W-1:0] dreq_seq_i,
    input logic                              track_i
);

  // RESET
  // The trace starts in reset, and reset may come back at any cycle.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  InitInReset :
  assume property (@(posedge clk_i) (!init_q || !rst_ni));

  // DUT
  logic                              s_axis_tready;
  logic            [  TS_BEAT_W-1:0] m_axis_tdata;
  logic            [  TS_KEEP_W-1:0] m_axis_tkeep;
  logic                              m_axis_tlast;
  mfh_ts_tx_user_t                   m_axis_tuser;
  logic                              m_axis_tvalid;
  logic                              t3_valid;
  mfh_ts_t3_t                        t3;
  logic            [TS_COUNTERS-1:0] cnt_ev;

  mfh_ts_tx dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready),
      .egress_run_i   (egress_run_i),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tkeep_o (m_axis_tkeep),
      .m_axis_tlast_o (m_axis_tlast),
      .m_axis_tuser_o (m_axis_tuser),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .tx_ts_valid_i  (tx_ts_valid_i),
      .tx_ts_i        (tx_ts_i),
      .dreq_valid_i   (dreq_valid_i),
      .dreq_seq_i     (dreq_seq_i),
      .t3_valid_o     (t3_valid),
      .t3_o           (t3),
      .cnt_ev_o       (cnt_ev)
  );

  // The scheduler holds an offered beat until it is taken, as AXI4-Stream
  // requires and as the merge asserts. It may withdraw the beat when it is
  // reset, which the merge sees only later, so the beat may go at any time.
  logic                 waiting_q;
  logic [TS_BEAT_W-1:0] wait_data_q;
  logic [TS_KEEP_W-1:0] wait_keep_q;
  logic                 wait_last_q;
  logic                 wait_user_q;

  always_ff @(posedge clk_i) begin
    waiting_q   <= s_axis_tvalid_i && !s_axis_tready;
    wait_data_q <= s_axis_tdata_i;
    wait_keep_q <= s_axis_tkeep_i;
    wait_last_q <= s_axis_tlast_i;
    wait_user_q <= s_axis_tuser_i;
  end

  OfferHeld :
  assume property (@(posedge clk_i) (init_q || !waiting_q || !s_axis_tvalid_i || (
      (s_axis_tdata_i == wait_data_q) && (s_axis_tkeep_i == wait_keep_q)
      && (s_axis_tlast_i == wait_last_q) && (s_axis_tuser_i == wait_user_q))));

  // CHECKER
  logic [          1:0] inflight;
  logic                 track_valid;
  logic [          1:0] track_ahead;
  logic [TS_BEAT_W-1:0] track_data;
  logic [TS_KEEP_W-1:0] track_keep;
  logic                 track_last;
  logic                 track_discard;
  logic                 m_between;
  logic                 in_between;
  logic                 cut;

  ts_tx_order_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_i(s_axis_tready),
      .egress_run_i   (egress_run_i),
      .close_i        (dut.send_close),
      .m_axis_tdata_i (m_axis_tdata),
      .m_axis_tkeep_i (m_axis_tkeep),
      .m_axis_tlast_i (m_axis_tlast),
      .m_axis_tuser_i (m_axis_tuser),
      .m_axis_tvalid_i(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .track_i        (track_i),
      .inflight_o     (inflight),
      .track_valid_o  (track_valid),
      .track_ahead_o  (track_ahead),
      .track_data_o   (track_data),
      .track_keep_o   (track_keep),
      .track_last_o   (track_last),
      .track_discard_o(track_discard),
      .m_between_o    (m_between),
      .in_between_o   (in_between),
      .cut_o          (cut)
  );

  // The properties are reached: a watched beat leaves behind another and
  // then leaves itself, and a Delay_Req leaves after an egress frame under
  // backpressure
  CoverWatchedSecond :
  cover property (@(posedge clk_i) (rst_ni && track_valid && (track_ahead == 2'd1)
      && m_axis_tvalid && m_axis_tready_i && !m_axis_tuser.ts_req));
  CoverWatchedLeaves :
  cover property (@(posedge clk_i) (rst_ni && track_valid && (track_ahead == 2'd0)
      && m_axis_tvalid && m_axis_tready_i && !m_axis_tuser.ts_req && !m_axis_tlast));
  CoverDelayReqAfterFrame :
  cover property (@(posedge clk_i) (rst_ni && dut.skid_valid_q && dut.skid_user_q.ts_req
      && dut.out_valid_q && !dut.out_user_q.ts_req && dut.out_last_q));
  CoverWatchedClose :
  cover property (@(posedge clk_i) (rst_ni && track_valid && (track_ahead == 2'd0)
      && m_axis_tvalid && m_axis_tready_i && !m_axis_tuser.ts_req && (m_axis_tkeep == '0)
      && m_axis_tlast && m_axis_tuser.discard && (track_keep == '0) && track_discard));
  CoverDelayReqAfterClose :
  cover property (@(posedge clk_i) (rst_ni && dut.skid_valid_q && dut.skid_user_q.ts_req
      && dut.out_valid_q && !dut.out_user_q.ts_req && dut.out_user_q.discard
      && (dut.out_keep_q == '0) && !egress_run_i));

  // A cut frame is closed in the first cycle the merge has room for a beat
  always_comb begin
    if (rst_ni) begin
      CloseWithRoom : assert (!((cut || (!egress_run_i && !in_between)) && dut.can_take)
                              || dut.send_close);
    end
  end

  // INDUCTION STRENGTHENING
  // The checker's count and watched beat match the two registers of the
  // merge, oldest in the output register. The merge's frame state follows
  // from the MAC's and the beats it holds. The module asserts the frame
  // relations in simulation.
  logic out_egress;
  logic skid_egress;
  logic held_ok;

  assign out_egress  = dut.out_valid_q && !dut.out_user_q.ts_req;
  assign skid_egress = dut.skid_valid_q && !dut.skid_user_q.ts_req;

  always_comb begin
    held_ok = (2'(out_egress) + 2'(skid_egress) == inflight);
    held_ok &= !dut.skid_valid_q || dut.out_valid_q;
    held_ok &= dut.between_q == (skid_egress ? dut.skid_last_q :
                                 out_egress ? dut.out_last_q : m_between);
    held_ok &= (dut.between_q == in_between) && (dut.cut_q == cut);
    held_ok &= !dut.cut_q || !dut.between_q;
    held_ok &= !(dut.out_valid_q && dut.out_user_q.ts_req) || (m_between && dut.out_last_q);
    held_ok &= !(dut.skid_valid_q && dut.skid_user_q.ts_req) ||
        ((out_egress ? dut.out_last_q : m_between) && dut.skid_last_q);
    held_ok &= !out_egress || (dut.out_user_q.tag == '0);
    held_ok &= !skid_egress || (dut.skid_user_q.tag == '0);
    if (track_valid && (track_ahead == '0)) begin
      if (out_egress) begin
        held_ok &= (dut.out_data_q == track_data) && (dut.out_keep_q == track_keep) &&
            (dut.out_last_q == track_last) && (dut.out_user_q.discard == track_discard);
      end else begin
        held_ok &= (dut.skid_data_q == track_data) && (dut.skid_keep_q == track_keep) &&
            (dut.skid_last_q == track_last) && (dut.skid_user_q.discard == track_discard);
      end
    end
    if (track_valid && (track_ahead == 2'd1)) begin
      held_ok &= (dut.skid_data_q == track_data) && (dut.skid_keep_q == track_keep) &&
          (dut.skid_last_q == track_last) && (dut.skid_user_q.discard == track_discard);
    end
  end

  always_comb begin
    if (rst_ni) begin
      HeldMatches : assert (held_ok);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{t3_valid, t3, cnt_ev};

endmodule
