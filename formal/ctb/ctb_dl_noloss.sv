module ctb_dl_noloss #(
    parameter  int unsigned LANES_P   = 4,                 // lanes, banks and layers
    parameter  int unsigned MAX_K_P   = 8,
    parameter  int unsigned KS_W_P    = 5,
    parameter  int unsigned RE_W_P    = 1,
    localparam int unsigned SLOTS     = 3,
    localparam int unsigned LAYER_W_P = $clog2(LANES_P),
    localparam int unsigned DATA_W_P  = LANES_P * RE_W_P,
    localparam int unsigned EXP_DEPTH = 8
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        alloc_i,
    input logic                        advance_i,
    input logic        [          1:0] advance_slot_i,
    input logic                        release_i,
    input logic        [          1:0] release_slot_i,
    input logic                        abandon_i,
    input logic                        wr_valid_i,
    input logic        [          1:0] wr_slot_i,
    input logic        [LAYER_W_P-1:0] wr_layer_i,
    input logic signed [   KS_W_P-1:0] wr_k_i,
    input logic        [  LANES_P-1:0] wr_lane_en_i,
    input logic        [ DATA_W_P-1:0] wr_data_i,
    input logic                        rd_valid_i,
    input logic        [          1:0] rd_slot_i,
    input logic signed [   KS_W_P-1:0] rd_k_i,
    input logic                        rd_data_ready_i,
    // The tracked element, held constant between resets
    input logic        [LAYER_W_P-1:0] track_layer_i,
    input logic        [   KS_W_P-1:0] track_k_i
);

  import mfh_pkg::*;

  `include "mfh_assert.svh"

  // BUFFER UNDER TEST
  logic                                      alloc_ok;
  logic            [         1:0]            alloc_slot;
  mfh_slot_state_e [   SLOTS-1:0]            slot_state;
  logic            [   SLOTS-1:0][SYM_W-1:0] slot_symbol;
  logic            [         2:0]            abandoned;
  logic                                      ready;
  logic                                      wr_discard;
  logic                                      rd_ready;
  logic            [DATA_W_P-1:0]            rd_data;
  logic                                      rd_data_valid;
  logic                                      rd_discard;

  mfh_ctb #(
      .SLOTS     (SLOTS),
      .WRITE_ROWS(1'b1),
      .LANES_P   (LANES_P),
      .MAX_K_P   (MAX_K_P),
      .RE_W_P    (RE_W_P),
      .KS_W_P    (KS_W_P)
  ) u_ctb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc_i),
      .alloc_symbol_i ('0),
      .alloc_ok_o     (alloc_ok),
      .alloc_slot_o   (alloc_slot),
      .advance_i      (advance_i),
      .advance_slot_i (advance_slot_i),
      .release_i      (release_i),
      .release_slot_i (release_slot_i),
      .abandon_i      (abandon_i),
      .slot_state_o   (slot_state),
      .slot_symbol_o  (slot_symbol),
      .abandoned_o    (abandoned),
      .ready_o        (ready),
      .wr_valid_i     (wr_valid_i),
      .wr_slot_i      (wr_slot_i),
      .wr_layer_i     (wr_layer_i),
      .wr_k_i         (wr_k_i),
      .wr_lane_en_i   (wr_lane_en_i),
      .wr_data_i      (wr_data_i),
      .wr_discard_o   (wr_discard),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_o     (rd_ready),
      .rd_slot_i      (rd_slot_i),
      .rd_layer_i     ('0),
      .rd_k_i         (rd_k_i),
      .rd_data_o      (rd_data),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready_i),
      .rd_discard_o   (rd_discard)
  );

  logic unused_outputs;
  assign unused_outputs = ^{alloc_ok, alloc_slot, slot_symbol, abandoned, ready};

  // ACCESSES AT THEIR BANK-ENABLE CYCLE
  // Both pipelines reach the banks two cycles after the request.
  logic wr1_valid_q, wr2_valid_q;
  logic [1:0] wr1_slot_q, wr2_slot_q;
  logic [LAYER_W_P-1:0] wr1_layer_q, wr2_layer_q;
  logic signed [KS_W_P-1:0] wr1_k_q, wr2_k_q;
  logic [LANES_P-1:0] wr1_lane_en_q, wr2_lane_en_q;
  logic rd1_valid_q, rd2_valid_q;
  logic [1:0] rd1_slot_q, rd2_slot_q;
  logic signed [KS_W_P-1:0] rd1_k_q, rd2_k_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr1_valid_q <= 1'b0;
      wr2_valid_q <= 1'b0;
      rd1_valid_q <= 1'b0;
      rd2_valid_q <= 1'b0;
    end else begin
      wr1_valid_q <= wr_valid_i;
      wr2_valid_q <= wr1_valid_q;
      rd1_valid_q <= rd_valid_i && rd_ready;
      rd2_valid_q <= rd1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wr1_slot_q    <= wr_slot_i;
    wr1_layer_q   <= wr_layer_i;
    wr1_k_q       <= wr_k_i;
    wr1_lane_en_q <= wr_lane_en_i;
    wr2_slot_q    <= wr1_slot_q;
    wr2_layer_q   <= wr1_layer_q;
    wr2_k_q       <= wr1_k_q;
    wr2_lane_en_q <= wr1_lane_en_q;
    rd1_slot_q    <= rd_slot_i;
    rd1_k_q       <= rd_k_i;
    rd2_slot_q    <= rd1_slot_q;
    rd2_k_q       <= rd1_k_q;
  end

  // TRACKED ELEMENT
  // The buffer never looks at data, so one marked element is enough: every
  // write carries ones in the lane of element (track_layer_i, track_k_i) and
  // zeros elsewhere. A read must then show ones exactly where that element
  // was last written, so an element that is lost or lands twice is seen.
  logic [LANES_P-1:0] write_marks;  // lanes of the request that hold the element
  logic [LANES_P-1:0] landed_marks;

  function automatic logic [LANES_P-1:0] row_marks(logic [LAYER_W_P-1:0] layer,
                                                   logic signed [KS_W_P-1:0] k_start);
    logic [LANES_P-1:0] marks;
    for (int lane = 0; lane < LANES_P; lane++) begin
      logic signed [KS_W_P:0] k;
      k = (KS_W_P + 1)'(k_start) + $signed((KS_W_P + 1)'(lane));
      marks[lane] = (layer == track_layer_i) && (k == $signed({1'b0, track_k_i}));
    end
    return marks;
  endfunction

  assign write_marks  = row_marks(wr_layer_i, wr_k_i);
  assign landed_marks = row_marks(wr2_layer_q, wr2_k_q) & wr2_lane_en_q;

  // One shadow bit per slot: cleared with the slot, set when the element lands
  logic [SLOTS-1:0] shadow_q;
  logic             write_lands;

  assign write_lands = wr2_valid_q && (wr2_slot_q < 2'(SLOTS))
                       && (slot_state[wr2_slot_q] == SLOT_RECEIVING);

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_state[slot] == SLOT_CLEAR) begin
        shadow_q[slot] <= 1'b0;
      end else if (write_lands && (wr2_slot_q == 2'(slot)) && (landed_marks != '0)) begin
        shadow_q[slot] <= 1'b1;
      end
    end
  end

  // EXPECTED READ BEATS
  // Every accepted read leaves exactly one beat, in order. A read of a slot
  // that is not playing comes out as zero with the discard flag.
  typedef struct packed {
    logic [DATA_W_P-1:0] data;
    logic                discard;
  } expect_t;

  expect_t                         expect_q       [EXP_DEPTH];
  logic    [  $clog2(EXP_DEPTH):0] expect_count_q;
  logic    [$clog2(EXP_DEPTH)-1:0] expect_head_q;
  logic    [$clog2(EXP_DEPTH)-1:0] expect_tail_q;
  expect_t                         expect_new;
  logic                            read_granted;
  logic                            pop;

  assign read_granted       = (rd2_slot_q < 2'(SLOTS)) && (slot_state[rd2_slot_q] == SLOT_PLAYING);
  assign expect_new.discard = !read_granted;
  always_comb begin
    expect_new.data = '0;
    for (int lane = 0; lane < LANES_P; lane++) begin
      if (read_granted && shadow_q[rd2_slot_q] && (lane == int'(track_layer_i))
          && ((KS_W_P + 1)'(rd2_k_q) == $signed(
              {1'b0, track_k_i}
          ))) begin
        expect_new.data[lane*RE_W_P+:RE_W_P] = '1;
      end
    end
  end
  assign pop = rd_data_valid && rd_data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_count_q <= '0;
      expect_head_q  <= '0;
      expect_tail_q  <= '0;
    end else begin
      if (rd2_valid_q) begin
        expect_tail_q <= expect_tail_q + 1'b1;
      end
      if (pop) begin
        expect_head_q <= expect_head_q + 1'b1;
      end
      expect_count_q <= expect_count_q + ($clog2(
          EXP_DEPTH
      ) + 1)'(rd2_valid_q) - ($clog2(
          EXP_DEPTH
      ) + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd2_valid_q) begin
      expect_q[expect_tail_q] <= expect_new;
    end
  end

  // PROPERTIES
  expect_t head;
  logic    data_follows;  // write data follows the marking rule (assumed)
  logic    beat_expected;  // no beat comes out without a request behind it
  logic    beat_correct;  // every lane and the discard flag match
  logic    discard_correct;  // wr_discard_o marks exactly the writes that did not land
  logic    none_lost;  // outstanding beats never exceed the buffer's credits

  always_comb begin
    data_follows = 1'b1;
    for (int lane = 0; lane < LANES_P; lane++) begin
      if (wr_data_i[lane*RE_W_P+:RE_W_P] != {RE_W_P{write_marks[lane]}}) data_follows = 1'b0;
    end
  end

  assign head            = expect_q[expect_head_q];
  assign beat_expected   = !pop || (expect_count_q != '0);
  assign beat_correct    = !pop || ((rd_discard == head.discard) && (rd_data == head.data));
  assign discard_correct = wr_discard == (wr2_valid_q && !write_lands);
  assign none_lost       = expect_count_q <= 6;

`ifdef FORMAL
  logic                 started_q = 1'b0;
  logic [LAYER_W_P-1:0] track_layer_q;
  logic [   KS_W_P-1:0] track_k_q;

  always_ff @(posedge clk_i) begin
    started_q     <= 1'b1;
    track_layer_q <= track_layer_i;
    track_k_q     <= track_k_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (track_k_i < KS_W_P'(MAX_K_P));
    assume (data_follows);
    if (started_q) begin
      assume (track_layer_i == track_layer_q);
      assume (track_k_i == track_k_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (beat_expected);
      assert (beat_correct);
      assert (discard_correct);
      assert (none_lost);
    end
  end
`else
  `MFH_ASSERT(DataFollowsMarks, !wr_valid_i || data_follows, clk_i, rst_ni)
  `MFH_ASSERT(BeatExpected, beat_expected, clk_i, rst_ni)
  `MFH_ASSERT(BeatCorrect, beat_correct, clk_i, rst_ni)
  `MFH_ASSERT(DiscardCorrect, discard_correct, clk_i, rst_ni)
  `MFH_ASSERT(NoneLost, none_lost, clk_i, rst_ni)
`endif

endmodule
