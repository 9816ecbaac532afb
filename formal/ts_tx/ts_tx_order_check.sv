// Port-level check that the TX merge passes every egress beat once and in order.
module ts_tx_order_check
  import mfh_ts_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [TS_BEAT_W-1:0] s_axis_tdata_i,
    input logic [TS_KEEP_W-1:0] s_axis_tkeep_i,
    input logic                 s_axis_tlast_i,
    input logic                 s_axis_tuser_i,
    input logic                 s_axis_tvalid_i,
    input logic                 s_axis_tready_i,
    input logic                 egress_run_i,

    // The merge ends a frame cut by the scheduler's reset with a beat of its own
    input logic close_i,

    input logic            [TS_BEAT_W-1:0] m_axis_tdata_i,
    input logic            [TS_KEEP_W-1:0] m_axis_tkeep_i,
    input logic                            m_axis_tlast_i,
    input mfh_ts_tx_user_t                 m_axis_tuser_i,
    input logic                            m_axis_tvalid_i,
    input logic                            m_axis_tready_i,

    input logic track_i,  // watch the egress beat taken in this cycle

    // State for the proof's induction
    output logic [          1:0] inflight_o,
    output logic                 track_valid_o,
    output logic [          1:0] track_ahead_o,
    output logic [TS_BEAT_W-1:0] track_data_o,
    output logic [TS_KEEP_W-1:0] track_keep_o,
    output logic                 track_last_o,
    output logic                 track_discard_o,
    output logic                 m_between_o,
    output logic                 in_between_o,
    output logic                 cut_o
);

  localparam int unsigned HELD_MAX = 2;  // output register and skid buffer

  logic take_in;
  logic take_out;
  logic take_dreq;
  logic take_beat;  // an egress beat or a closing beat enters the merge

  assign take_in   = s_axis_tvalid_i && s_axis_tready_i;
  assign take_out  = m_axis_tvalid_i && m_axis_tready_i && !m_axis_tuser_i.ts_req;
  assign take_dreq = m_axis_tvalid_i && m_axis_tready_i && m_axis_tuser_i.ts_req;
  assign take_beat = take_in || close_i;

  // FRAME STATE OF THE INPUT
  // A frame is open from its first beat taken to its last. One open while
  // egress_run_i is low is cut, and stays so until the merge closes it.
  logic in_between_q;
  logic cut_q;
  logic close_due;

  assign close_due = cut_q || (!egress_run_i && !in_between_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_between_q <= 1'b1;
      cut_q        <= 1'b0;
    end else begin
      if (close_i) in_between_q <= 1'b1;
      else if (take_in) in_between_q <= s_axis_tlast_i;
      cut_q <= close_due && !close_i;
    end
  end

  // EGRESS BEATS HELD
  logic [1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + 2'(take_beat) - 2'(take_out);
    end
  end

  // WATCHED BEAT
  // One beat, chosen freely, with the number of egress beats still ahead
  // of it. It must leave as the next egress beat once none are ahead.
  logic                 track_q;
  logic [          1:0] ahead_q;
  logic [TS_BEAT_W-1:0] data_q;
  logic [TS_KEEP_W-1:0] keep_q;
  logic                 last_q;
  logic                 discard_q;
  logic                 track_leaves;

  assign track_leaves = track_q && take_out && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      ahead_q <= '0;
    end else if (track_q) begin
      if (track_leaves) track_q <= 1'b0;
      else if (take_out) ahead_q <= ahead_q - 2'd1;
    end else if (take_beat && track_i) begin
      track_q <= 1'b1;
      ahead_q <= inflight_q - 2'(take_out);
    end
  end

  // A closing beat carries no bytes, and its last and discard bits are set
  always_ff @(posedge clk_i) begin
    if (!track_q && take_beat && track_i) begin
      data_q    <= close_i ? '0 : s_axis_tdata_i;
      keep_q    <= close_i ? '0 : s_axis_tkeep_i;
      last_q    <= close_i || s_axis_tlast_i;
      discard_q <= close_i || s_axis_tuser_i;
    end
  end

  // FRAME STATE SEEN BY THE MAC
  logic m_between_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_between_q <= 1'b1;
    end else if (take_out) begin
      m_between_q <= m_axis_tlast_i;
    end
  end

  // PROPERTIES
  logic beat_matches;

  assign beat_matches = (m_axis_tdata_i == data_q) && (m_axis_tkeep_i == keep_q) &&
      (m_axis_tlast_i == last_q) && (m_axis_tuser_i.discard == discard_q) &&
      (m_axis_tuser_i.tag == '0);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      NothingFromNowhere : assert (!take_out || (inflight_q != '0));
      HeldAtMostTwo : assert (inflight_q <= 2'(HELD_MAX));
      WatchedStillHeld : assert (!track_q || (ahead_q < inflight_q));
      WatchedInOrder : assert (!track_leaves || beat_matches);
      DelayReqBetweenFrames : assert (!take_dreq || m_between_q);
      DelayReqOneBeat : assert (!take_dreq || m_axis_tlast_i);
      CloseOnlyWhenCut : assert (!close_i || close_due);
      NoBeatIntoCutFrame : assert (!(take_in && close_due));
      NoBeatInSchedulerReset : assert (!take_in || egress_run_i);
      OneEntryPerCycle : assert (!(take_in && close_i));
    end
  end
`else
  NothingFromNowhere :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_out |-> (inflight_q != '0));
  HeldAtMostTwo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q <= 2'(HELD_MAX));
  WatchedStillHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_q |-> (ahead_q < inflight_q));
  WatchedInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_leaves |-> beat_matches);
  DelayReqBetweenFrames :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_dreq |-> m_between_q);
  DelayReqOneBeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_dreq |-> m_axis_tlast_i);
  CloseOnlyWhenCut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i |-> close_due);
  NoBeatIntoCutFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_in |-> !close_due);
  NoBeatInSchedulerReset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_in |-> egress_run_i);
  OneEntryPerCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_in && close_i));
`endif

  assign inflight_o      = inflight_q;
  assign track_valid_o   = track_q;
  assign track_ahead_o   = ahead_q;
  assign track_data_o    = data_q;
  assign track_keep_o    = keep_q;
  assign track_last_o    = last_q;
  assign track_discard_o = discard_q;
  assign m_between_o     = m_between_q;
  assign in_between_o    = in_between_q;
  assign cut_o           = cut_q;

endmodule
