// Transmit merge of Delay_Req into the egress stream, and t3 from the MAC's reports.
module mfh_ts_tx
  import mfh_ts_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input mfh_ts_cfg_t cfg_i,

    // Egress stream from the scheduler
    input  logic [TS_BEAT_W-1:0] s_axis_tdata_i,
    input  logic [TS_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                 s_axis_tlast_i,
    input  logic                 s_axis_tuser_i,   // discard
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic                 egress_run_i,     // the scheduler is out of reset, synchronized

    // MAC transmit
    output logic              [TS_BEAT_W-1:0] m_axis_tdata_o,
    output logic              [TS_KEEP_W-1:0] m_axis_tkeep_o,
    output logic                              m_axis_tlast_o,
    output mfh_ts_tx_user_t                   m_axis_tuser_o,
    output logic                              m_axis_tvalid_o,
    input  logic                              m_axis_tready_i,
    input  logic                              tx_ts_valid_i,
    input  mfh_ts_tx_report_t                 tx_ts_i,

    // Exchange
    input  logic                         dreq_valid_i,
    input  logic       [      SEQ_W-1:0] dreq_seq_i,
    output logic                         t3_valid_o,
    output mfh_ts_t3_t                   t3_o,
    output logic       [TS_COUNTERS-1:0] cnt_ev_o
);

  `include "mfh_assert.svh"

  localparam int unsigned MAC_BYTES = MAC_W / 8;
  localparam int unsigned PORT_BYTES = PORT_ID_W / 8;
  localparam int unsigned ETYPE_OFFSET_UNTAGGED = 12;  // h - 2
  localparam int unsigned ETYPE_OFFSET_TAGGED = 16;
  localparam int unsigned MSG_BYTES = 36;  // EtherType to logMessageInterval
  localparam int unsigned DREQ_BYTES_UNTAGGED = 60;
  localparam int unsigned DREQ_BYTES_TAGGED = 62;
  localparam logic [15:0] DREQ_LENGTH = 16'd44;
  localparam logic [7:0] PTP_VERSION = 8'h02;
  localparam logic [7:0] CONTROL_DELAY_REQ = 8'h01;
  localparam logic [7:0] LOG_INTERVAL_NONE = 8'h7F;

  // DELAY_REQ REQUEST
  // A new request replaces one not yet sent, also in the cycle the old one
  // leaves.
  logic             pending_q;
  logic [SEQ_W-1:0] pending_seq_q;
  logic             send_dreq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (dreq_valid_i) begin
      pending_q <= 1'b1;
    end else if (send_dreq) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dreq_valid_i) pending_seq_q <= dreq_seq_i;
  end

  // DELAY_REQ BEAT
  logic            [  TS_BEAT_W-1:0] dreq_data;
  logic            [  TS_KEEP_W-1:0] dreq_keep;
  mfh_ts_tx_user_t                   dreq_user;
  logic            [8*MSG_BYTES-1:0] message;

  always_comb begin
    message = '0;
    message[0+:16] = {ETYPE_PTP[7:0], ETYPE_PTP[15:8]};
    message[8*2+:8] = {4'h0, MSG_DELAY_REQ};
    message[8*3+:8] = PTP_VERSION;
    message[8*4+:16] = {DREQ_LENGTH[7:0], DREQ_LENGTH[15:8]};
    message[8*6+:8] = cfg_i.domain;
    for (int index = 0; index < PORT_BYTES; index++) begin
      message[8*(22+index)+:8] = cfg_i.own_port[8*(PORT_BYTES-1-index)+:8];
    end
    message[8*32+:16] = {pending_seq_q[7:0], pending_seq_q[15:8]};
    message[8*34+:8] = CONTROL_DELAY_REQ;
    message[8*35+:8] = LOG_INTERVAL_NONE;

    dreq_data = '0;
    for (int index = 0; index < MAC_BYTES; index++) begin
      dreq_data[8*index+:8] = cfg_i.dst_mac[8*(MAC_BYTES-1-index)+:8];
      dreq_data[8*(MAC_BYTES+index)+:8] = cfg_i.src_mac[8*(MAC_BYTES-1-index)+:8];
    end
    if (cfg_i.vlan_en) begin
      dreq_data[8*12+:32] = {
        cfg_i.vlan_tci[7:0], cfg_i.vlan_tci[15:8], ETYPE_VLAN[7:0], ETYPE_VLAN[15:8]
      };
      dreq_data[8*ETYPE_OFFSET_TAGGED+:8*MSG_BYTES] = message;
      dreq_keep = TS_KEEP_W'({DREQ_BYTES_TAGGED{1'b1}});
    end else begin
      dreq_data[8*ETYPE_OFFSET_UNTAGGED+:8*MSG_BYTES] = message;
      dreq_keep = TS_KEEP_W'({DREQ_BYTES_UNTAGGED{1'b1}});
    end

    dreq_user.ts_req  = 1'b1;
    dreq_user.tag     = pending_seq_q;
    dreq_user.discard = 1'b0;
  end

  // MERGE
  // The Delay_Req takes the input slot in a cycle between frames, and the
  // egress beat offered then waits. Ready comes from registers only.
  logic                            active_q;  // out of reset, so ready may rise
  logic                            between_q;  // the last egress beat taken was a last beat
  logic                            cut_q;  // the scheduler was reset inside a frame not yet closed
  logic                            skid_valid_q;
  logic                            can_take;
  logic                            close_due;
  logic                            send_close;
  logic                            take_egress;
  logic                            in_valid;
  logic            [TS_BEAT_W-1:0] in_data;
  logic            [TS_KEEP_W-1:0] in_keep;
  logic                            in_last;
  mfh_ts_tx_user_t                 in_user;

  // A frame cut by a reset of the scheduler is ended by one beat of the
  // merge's own, with no bytes and the discard bit. It is latched, because
  // the scheduler may leave reset before the merge has room for that beat.
  assign can_take        = active_q && !skid_valid_q;
  assign close_due       = cut_q || (!egress_run_i && !between_q);
  assign send_close      = can_take && close_due;
  assign send_dreq       = can_take && between_q && pending_q;
  assign s_axis_tready_o = can_take && egress_run_i && !cut_q && !(between_q && pending_q);
  assign take_egress     = s_axis_tvalid_i && s_axis_tready_o;
  assign in_valid        = send_dreq || send_close || take_egress;

  always_comb begin
    if (send_dreq) begin
      in_data = dreq_data;
      in_keep = dreq_keep;
      in_last = 1'b1;
      in_user = dreq_user;
    end else if (send_close) begin
      in_data         = '0;
      in_keep         = '0;
      in_last         = 1'b1;
      in_user.ts_req  = 1'b0;
      in_user.tag     = '0;
      in_user.discard = 1'b1;
    end else begin
      in_data         = s_axis_tdata_i;
      in_keep         = s_axis_tkeep_i;
      in_last         = s_axis_tlast_i;
      in_user.ts_req  = 1'b0;
      in_user.tag     = '0;
      in_user.discard = s_axis_tuser_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      between_q <= 1'b1;
      cut_q     <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (send_close) between_q <= 1'b1;
      else if (take_egress) between_q <= s_axis_tlast_i;
      cut_q <= close_due && !send_close;
    end
  end

  // OUTPUT REGISTER AND SKID BUFFER
  logic                            out_free;
  logic                            out_valid_q;
  logic            [TS_BEAT_W-1:0] out_data_q;
  logic            [TS_KEEP_W-1:0] out_keep_q;
  logic                            out_last_q;
  mfh_ts_tx_user_t                 out_user_q;
  logic            [TS_BEAT_W-1:0] skid_data_q;
  logic            [TS_KEEP_W-1:0] skid_keep_q;
  logic                            skid_last_q;
  mfh_ts_tx_user_t                 skid_user_q;

  assign out_free = !out_valid_q || m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || in_valid;
      skid_valid_q <= 1'b0;
    end else if (in_valid) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Keep, last and user are reset so that the MAC port is known from reset
  // on. The data is left without reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_keep_q  <= '0;
      out_last_q  <= 1'b0;
      out_user_q  <= '0;
      skid_keep_q <= '0;
      skid_last_q <= 1'b0;
      skid_user_q <= '0;
    end else begin
      if (out_free && skid_valid_q) begin
        out_keep_q <= skid_keep_q;
        out_last_q <= skid_last_q;
        out_user_q <= skid_user_q;
      end else if (out_free && in_valid) begin
        out_keep_q <= in_keep;
        out_last_q <= in_last;
        out_user_q <= in_user;
      end
      if (!out_free && in_valid) begin
        skid_keep_q <= in_keep;
        skid_last_q <= in_last;
        skid_user_q <= in_user;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && skid_valid_q) begin
      out_data_q <= skid_data_q;
    end else if (out_free && in_valid) begin
      out_data_q <= in_data;
    end
    if (!out_free && in_valid) begin
      skid_data_q <= in_data;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_data_q;
  assign m_axis_tkeep_o  = out_keep_q;
  assign m_axis_tlast_o  = out_last_q;
  assign m_axis_tuser_o  = out_user_q;

  always_comb begin
    cnt_ev_o = '0;
    cnt_ev_o[CNT_DELAY_REQ_TX] = m_axis_tvalid_o && m_axis_tready_i && m_axis_tuser_o.ts_req;
  end

  // TIMESTAMP REPORTS
  logic              report_valid_q;
  mfh_ts_tx_report_t report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= tx_ts_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tx_ts_valid_i) report_q <= tx_ts_i;
  end

  mfh_ts_interp #(
      .PAYLOAD_W(SEQ_W)
  ) u_interp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (report_valid_q),
      .stamp_i      (report_q.stamp),
      .phase_i      (report_q.phase),
      .inc_nominal_i(cfg_i.inc_nominal),
      .offset_i     ($signed({1'b0, cfg_i.tx_latency})),
      .payload_i    (report_q.tag),
      .valid_o      (t3_valid_o),
      .stamp_o      (t3_o.stamp),
      .payload_o    (t3_o.tag)
  );

  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  // ASSERTIONS
  // The MAC side keeps its own frame state, so a Delay_Req is checked
  // against what the MAC has seen rather than against the merge.
  logic m_between_q;
  logic m_take;
  logic egress_out;
  logic egress_skid;
  logic between_expected;

  assign m_take = m_axis_tvalid_o && m_axis_tready_i;
  assign egress_out = out_valid_q && !out_user_q.ts_req;
  assign egress_skid = skid_valid_q && !skid_user_q.ts_req;
  assign between_expected = egress_skid ? skid_last_q : egress_out ? out_last_q : m_between_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_between_q <= 1'b1;
    end else if (m_take && !m_axis_tuser_o.ts_req) begin
      m_between_q <= m_axis_tlast_o;
    end
  end

  `MFH_ASSERT(OutHeld, $past(m_axis_tvalid_o && !m_axis_tready_i) |-> m_axis_tvalid_o && $stable
                       ({m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o}), clk_i,
              rst_ni)
  // The scheduler may withdraw a beat when it is reset, before the merge sees
  // that reset. The top level checks the whole rule.
  `MFH_ASSERT(InHeld, $past(s_axis_tvalid_i && !s_axis_tready_o) && s_axis_tvalid_i |-> $stable
                      ({s_axis_tdata_i, s_axis_tkeep_i, s_axis_tlast_i, s_axis_tuser_i}), clk_i,
              rst_ni)
  `MFH_ASSERT(ReadyOnlyWithRoom, !s_axis_tready_o || !skid_valid_q, clk_i, rst_ni)
  `MFH_ASSERT(SkidOnlyBehindOut, !skid_valid_q || out_valid_q, clk_i, rst_ni)
  `MFH_ASSERT(DelayReqBetweenFrames, !(m_axis_tvalid_o && m_axis_tuser_o.ts_req) || m_between_q,
              clk_i, rst_ni)
  `MFH_ASSERT(DelayReqInSkidBetweenFrames,
              !(skid_valid_q && skid_user_q.ts_req) || (egress_out ? out_last_q : m_between_q),
              clk_i, rst_ni)
  `MFH_ASSERT(FrameStateTracked, between_q == between_expected, clk_i, rst_ni)
  `MFH_ASSERT(NoTakeInSchedulerReset, !s_axis_tready_o || egress_run_i, clk_i, rst_ni)
  `MFH_ASSERT(CloseOnlyInFrame, !send_close || !between_q, clk_i, rst_ni)
  `MFH_ASSERT(CutOnlyInFrame, !cut_q || !between_q, clk_i, rst_ni)
  `MFH_ASSERT(EgressUntagged,
              !m_axis_tvalid_o || m_axis_tuser_o.ts_req || (m_axis_tuser_o.tag == '0), clk_i,
              rst_ni)
  `MFH_ASSERT_KNOWN(ValidKnown, {m_axis_tvalid_o, s_axis_tready_o, t3_valid_o}, clk_i, rst_ni)
  `MFH_ASSERT(
      OneBeatDelayReq,
      !(m_axis_tvalid_o && m_axis_tuser_o.ts_req) || (m_axis_tlast_o && !m_axis_tuser_o.discard),
      clk_i, rst_ni)

endmodule
