// Per-bank skew and word address of one corner-turn buffer access.
module mfh_ctb_addr #(
    parameter bit ROW_FORMAT = 1'b1,  // row of one layer, else column of all layers
    parameter int unsigned LANES_P = 16,  // lanes and banks
    parameter int unsigned LAYERS_P = 16,
    parameter int unsigned MAX_K_P = 3300,  // REs per layer
    parameter int unsigned KS_W_P = 13,  // signed start
    localparam int unsigned SHIFT_W = $clog2(LANES_P),
    localparam int unsigned LAYER_W_P = (LAYERS_P > 1) ? $clog2(LAYERS_P) : 1,
    localparam int unsigned ROW_WORDS_P = (MAX_K_P + LANES_P - 1) / LANES_P,
    localparam int unsigned DEPTH_P = LAYERS_P * ROW_WORDS_P,
    localparam int unsigned AW_P = (DEPTH_P > 1) ? $clog2(DEPTH_P) : 1
) (
    input  logic        [LAYER_W_P-1:0]           layer_i,       // row format only
    input  logic signed [   KS_W_P-1:0]           k_i,           // row start or column RE
    input  logic        [  LANES_P-1:0]           lane_en_i,     // REs of a row, layers of a column
    output logic        [  LANES_P-1:0]           lane_valid_o,
    output logic        [  SHIFT_W-1:0]           shift_o,       // lane i sits in bank i + shift
    output logic        [  LANES_P-1:0]           bank_en_o,
    output logic        [  LANES_P-1:0][AW_P-1:0] bank_addr_o
);

  `include "mfh_assert.svh"

  typedef logic [AW_P-1:0] addr_t;
  typedef addr_t [LANES_P-1:0] base_table_t;

  // Word of RE 0 in every layer, l x W
  function automatic base_table_t layer_base_table();
    base_table_t table_out;
    for (int l = 0; l < LANES_P; l++) begin
      table_out[l] = (l < LAYERS_P) ? addr_t'(l * ROW_WORDS_P) : '0;
    end
    return table_out;
  endfunction

  localparam base_table_t LAYER_BASE = layer_base_table();
  localparam logic signed [KS_W_P-1:0] MAX_K_SIGNED = KS_W_P'(MAX_K_P);
  localparam logic signed [KS_W_P:0] MAX_K_LANE = (KS_W_P + 1)'(MAX_K_P);

  // START SPLIT
  // An arithmetic shift gives floor(k / LANES) for negative starts too. The
  // word offset is sign-extended and added modulo the address width, which
  // is exact for every lane that is valid.
  logic  [SHIFT_W-1:0] k_phase;
  addr_t               word_offset;

  assign k_phase     = k_i[SHIFT_W-1:0];
  assign word_offset = addr_t'(k_i >>> SHIFT_W);

  // LANE VALIDS AND ROUTING
  logic [LANES_P-1:0] lane_valid;
  logic               column_in_range;

  assign column_in_range = (k_i >= 0) && (k_i < MAX_K_SIGNED);

  always_comb begin
    lane_valid = '0;
    for (int lane = 0; lane < LANES_P; lane++) begin
      if (ROW_FORMAT) begin
        logic signed [KS_W_P:0] k_lane;
        k_lane = (KS_W_P + 1)'(k_i) + $signed((KS_W_P + 1)'(lane));
        lane_valid[lane] = lane_en_i[lane] && (k_lane >= 0) && (k_lane < MAX_K_LANE);
      end else begin
        lane_valid[lane] = lane_en_i[lane] && column_in_range && (lane < LAYERS_P);
      end
    end
  end

  if (ROW_FORMAT) begin : g_row_shift
    assign shift_o = k_phase + SHIFT_W'(layer_i);
  end else begin : g_column_shift
    assign shift_o = k_phase;
  end

  assign lane_valid_o = lane_valid;

  mfh_rotator #(
      .LANES_P(LANES_P),
      .LANE_W (1),
      .LEFT   (1'b1)
  ) u_enable_rotator (
      .data_i (lane_valid),
      .shift_i(shift_o),
      .data_o (bank_en_o)
  );

  // BANK ADDRESSES
  if (ROW_FORMAT) begin : g_row_addr
    // Every bank reads the row base, or the next word where its lane has
    // wrapped past the next multiple of LANES.
    addr_t base_word;
    addr_t next_word;

    assign base_word = LAYER_BASE[layer_i] + word_offset;
    assign next_word = base_word + addr_t'(1);

    for (genvar bank = 0; bank < LANES_P; bank++) begin : g_bank
      logic [SHIFT_W-1:0] lane;
      logic [  SHIFT_W:0] lane_plus_phase;

      assign lane              = SHIFT_W'(bank) - shift_o;
      assign lane_plus_phase   = {1'b0, lane} + {1'b0, k_phase};
      assign bank_addr_o[bank] = lane_plus_phase[SHIFT_W] ? next_word : base_word;
    end
  end else begin : g_column_addr
    // Bank b holds layer (b - k) mod LANES of this column
    for (genvar bank = 0; bank < LANES_P; bank++) begin : g_bank
      logic [SHIFT_W-1:0] layer;

      assign layer             = SHIFT_W'(bank) - k_phase;
      assign bank_addr_o[bank] = LAYER_BASE[layer] + word_offset;
    end

    logic unused_layer;
    assign unused_layer = ^layer_i;
  end

endmodule
