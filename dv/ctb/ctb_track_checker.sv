module ctb_track_checker
  import mfh_pkg::*;
#(
    parameter  int unsigned SLOTS       = DL_SLOTS,
    parameter  bit          WRITE_ROWS  = 1'b1,
    parameter  int unsigned LANES_P     = LANES,
    parameter  int unsigned RE_W_P      = RE_W,
    parameter  int unsigned KS_W_P      = KS_W,
    localparam int unsigned LAYER_W_P   = $clog2(LANES_P),
    localparam int unsigned DATA_W_P    = LANES_P * RE_W_P,
    localparam int unsigned QUEUE_DEPTH = 8                  // above the buffer's six credits
) (
    input logic clk_i,
    input logic rst_ni,

    // Buffer ports
    input mfh_slot_state_e [    SLOTS-1:0] slot_state_i,
    input logic                            wr_valid_i,
    input logic            [          1:0] wr_slot_i,
    input logic            [LAYER_W_P-1:0] wr_layer_i,
    input logic signed     [   KS_W_P-1:0] wr_k_i,
    input logic            [  LANES_P-1:0] wr_lane_en_i,
    input logic            [ DATA_W_P-1:0] wr_data_i,
    input logic                            wr_discard_i,
    input logic                            rd_valid_i,
    input logic                            rd_ready_i,
    input logic            [          1:0] rd_slot_i,
    input logic            [LAYER_W_P-1:0] rd_layer_i,
    input logic signed     [   KS_W_P-1:0] rd_k_i,
    input logic            [ DATA_W_P-1:0] rd_data_i,
    input logic                            rd_data_valid_i,
    input logic                            rd_data_ready_i,
    input logic                            rd_discard_i,

    // Tracked element, held
    input logic [          1:0] track_slot_i,
    input logic [LAYER_W_P-1:0] track_layer_i,
    input logic [   KS_W_P-1:0] track_k_i
);

  `include "mfh_assert.svh"

  localparam mfh_slot_state_e FILL_STATE = WRITE_ROWS ? SLOT_RECEIVING : SLOT_FILLING;
  localparam mfh_slot_state_e DRAIN_STATE = WRITE_ROWS ? SLOT_PLAYING : SLOT_FULL;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef logic signed [KS_W_P+1:0] wide_k_t;

  // LANE OF THE TRACKED ELEMENT IN AN ACCESS
  // A row holds layer l at REs k_s to k_s + LANES - 1, a column holds every
  // layer of RE k in layer order.
  function automatic logic row_lane(input logic [LAYER_W_P-1:0] layer,
                                    input logic signed [KS_W_P-1:0] k_start,
                                    output logic [LAYER_W_P-1:0] lane);
    wide_k_t offset;
    offset = wide_k_t'({2'b00, track_k_i}) - wide_k_t'(k_start);
    lane   = LAYER_W_P'(offset);
    return (layer == track_layer_i) && (offset >= 0) && (offset < wide_k_t'(LANES_P));
  endfunction

  function automatic logic column_lane(input logic signed [KS_W_P-1:0] k,
                                       output logic [LAYER_W_P-1:0] lane);
    lane = track_layer_i;
    return wide_k_t'(k) == wide_k_t'({2'b00, track_k_i});
  endfunction

  // WRITES
  // A write reaches the banks CTB_WR_LAT cycles after it is issued, and
  // lands only if its slot is filling in that cycle.
  logic                 wr_hit;
  logic [LAYER_W_P-1:0] wr_lane;
  logic [   RE_W_P-1:0] wr_value;

  always_comb begin
    if (WRITE_ROWS) begin
      wr_hit = row_lane(wr_layer_i, wr_k_i, wr_lane);
    end else begin
      wr_hit = column_lane(wr_k_i, wr_lane);
    end
    wr_hit   = wr_hit && wr_lane_en_i[wr_lane] && (wr_slot_i == track_slot_i);
    wr_value = wr_data_i[wr_lane*RE_W_P+:RE_W_P];
  end

  logic              wr1_valid_q;
  logic              wr2_valid_q;
  logic [       1:0] wr1_slot_q;
  logic [       1:0] wr2_slot_q;
  logic              wr1_hit_q;
  logic              wr2_hit_q;
  logic [RE_W_P-1:0] wr1_value_q;
  logic [RE_W_P-1:0] wr2_value_q;
  logic              write_lands;
  logic              track_lands;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr1_valid_q <= 1'b0;
      wr2_valid_q <= 1'b0;
    end else begin
      wr1_valid_q <= wr_valid_i;
      wr2_valid_q <= wr1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wr1_slot_q  <= wr_slot_i;
    wr1_hit_q   <= wr_valid_i && wr_hit;
    wr1_value_q <= wr_value;
    wr2_slot_q  <= wr1_slot_q;
    wr2_hit_q   <= wr1_hit_q;
    wr2_value_q <= wr1_value_q;
  end

  assign write_lands = wr2_valid_q && (wr2_slot_q < 2'(SLOTS))
                       && (slot_state_i[wr2_slot_q] == FILL_STATE);
  assign track_lands = write_lands && wr2_hit_q;

  // SHADOW
  // The last value written in the slot's current turn. A turn ends when
  // the slot leaves its fill and drain states.
  logic              written_q;
  logic [RE_W_P-1:0] value_q;
  logic              slot_owned;

  assign slot_owned = (track_slot_i < 2'(SLOTS))
                      && (slot_state_i[track_slot_i] inside {FILL_STATE, DRAIN_STATE});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else if (track_lands) begin
      written_q <= 1'b1;
    end else if (!slot_owned) begin
      written_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_lands) value_q <= wr2_value_q;
  end

  // READS
  // A read reaches the banks two cycles after it is accepted. Its slot is
  // judged there, and its beat follows in request order.
  logic                        rd1_valid_q;
  logic                        rd2_valid_q;
  logic        [          1:0] rd1_slot_q;
  logic        [          1:0] rd2_slot_q;
  logic        [LAYER_W_P-1:0] rd1_layer_q;
  logic        [LAYER_W_P-1:0] rd2_layer_q;
  logic signed [   KS_W_P-1:0] rd1_k_q;
  logic signed [   KS_W_P-1:0] rd2_k_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd1_valid_q <= 1'b0;
      rd2_valid_q <= 1'b0;
    end else begin
      rd1_valid_q <= rd_valid_i && rd_ready_i;
      rd2_valid_q <= rd1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rd1_slot_q  <= rd_slot_i;
    rd1_layer_q <= rd_layer_i;
    rd1_k_q     <= rd_k_i;
    rd2_slot_q  <= rd1_slot_q;
    rd2_layer_q <= rd1_layer_q;
    rd2_k_q     <= rd1_k_q;
  end

  // EXPECTED BEATS
  typedef struct packed {
    logic                 discard;  // slot not draining at the bank stage
    logic                 tracked;  // the beat holds the tracked element
    logic                 written;  // in this turn of its slot
    logic [RE_W_P-1:0]    value;
    logic [LAYER_W_P-1:0] lane;
  } expect_t;

  expect_t                 expect_q                                     [QUEUE_DEPTH];
  logic    [    QUEUE_W:0] count_q;
  logic    [  QUEUE_W-1:0] head_q;
  logic    [  QUEUE_W-1:0] tail_q;
  logic    [    QUEUE_W:0] due_q;  // beats that must be on offer by now
  logic    [          1:0] push_age_q;  // pushes one and two cycles ago
  expect_t                 expect_new;
  expect_t                 head;
  logic                    rd_hit;
  logic    [LAYER_W_P-1:0] rd_lane;
  logic                    pop;

  always_comb begin
    if (WRITE_ROWS) begin
      rd_hit = column_lane(rd2_k_q, rd_lane);
    end else begin
      rd_hit = row_lane(rd2_layer_q, rd2_k_q, rd_lane);
    end
    expect_new.discard = !((rd2_slot_q < 2'(SLOTS)) && (slot_state_i[rd2_slot_q] == DRAIN_STATE));
    expect_new.tracked = rd_hit && (rd2_slot_q == track_slot_i);
    expect_new.written = written_q;
    expect_new.value   = value_q;
    expect_new.lane    = rd_lane;
  end

  assign pop  = rd_data_valid_i && rd_data_ready_i;
  assign head = expect_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      head_q     <= '0;
      tail_q     <= '0;
      due_q      <= '0;
      push_age_q <= '0;
    end else begin
      if (rd2_valid_q) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      count_q    <= count_q + (QUEUE_W + 1)'(rd2_valid_q) - (QUEUE_W + 1)'(pop);
      push_age_q <= {push_age_q[0], rd2_valid_q};
      due_q      <= due_q + (QUEUE_W + 1)'(push_age_q[1]) - (QUEUE_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd2_valid_q) expect_q[tail_q] <= expect_new;
  end

  // PROPERTIES
  // A DL slot is cleared before every turn, so there an element not yet
  // written reads zero. A UL element not yet written is left unchecked.
  logic [RE_W_P-1:0] head_lane_data;
  logic              head_owned;  // tracked element, read from its draining slot

  assign head_lane_data = rd_data_i[head.lane*RE_W_P+:RE_W_P];
  assign head_owned     = pop && head.tracked && !head.discard;

`ifdef FORMAL
  logic beat_has_read;  // every beat answers an accepted read
  logic beat_on_time;  // no beat is held back past its latency
  logic discard_flag;
  logic discard_zero;
  logic tracked_value;
  logic tracked_unwritten;
  logic write_discard_flag;

  assign beat_has_read      = !pop || (count_q != '0);
  assign beat_on_time       = (due_q == '0) || rd_data_valid_i;
  assign discard_flag       = !pop || (rd_discard_i == head.discard);
  assign discard_zero       = !pop || !head.discard || (rd_data_i == '0);
  assign tracked_value      = !head_owned || !head.written || (head_lane_data == head.value);
  assign tracked_unwritten  = !head_owned || head.written || !WRITE_ROWS || (head_lane_data == '0);
  assign write_discard_flag = wr_discard_i == (wr2_valid_q && !write_lands);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      BeatHasRead : assert (beat_has_read);
      BeatOnTime : assert (beat_on_time);
      ReadDiscardFlag : assert (discard_flag);
      DiscardReadsZero : assert (discard_zero);
      TrackedReadValue : assert (tracked_value);
      TrackedReadUnwritten : assert (tracked_unwritten);
      WriteDiscardFlag : assert (write_discard_flag);
    end
  end
`else
  `MFH_ASSERT(BeatHasRead, pop |-> count_q != '0, clk_i, rst_ni)
  `MFH_ASSERT(BeatOnTime, due_q != '0 |-> rd_data_valid_i, clk_i, rst_ni)
  `MFH_ASSERT(ReadDiscardFlag, pop |-> rd_discard_i == head.discard, clk_i, rst_ni)
  `MFH_ASSERT(DiscardReadsZero, pop && head.discard |-> rd_data_i == '0, clk_i, rst_ni)
  `MFH_ASSERT(TrackedReadValue, head_owned && head.written |-> head_lane_data == head.value, clk_i,
              rst_ni)
  `MFH_ASSERT(TrackedReadUnwritten,
              head_owned && !head.written && WRITE_ROWS |-> head_lane_data == '0, clk_i, rst_ni)
  `MFH_ASSERT(WriteDiscardFlag, wr_discard_i == (wr2_valid_q && !write_lands), clk_i, rst_ni)
`endif

endmodule
