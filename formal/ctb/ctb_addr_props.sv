module ctb_addr_props #(
    parameter int unsigned LANES_P = 16,
    parameter int unsigned MAX_K_P = 3300,
    parameter int unsigned KS_W_P = 13,
    parameter logic [5:0] PROPS_P = '1,  // properties asserted in a proof run
    localparam int unsigned SHIFT_W = $clog2(LANES_P),
    localparam int unsigned ROW_WORDS_P = (MAX_K_P + LANES_P - 1) / LANES_P,
    localparam int unsigned AW_P = $clog2(LANES_P * ROW_WORDS_P),
    localparam int unsigned ACCESSES = 4  // two rows, two columns
) (
    input logic                             clk_i,
    input logic [ACCESSES-1:0][SHIFT_W-1:0] layer_i,
    input logic [ACCESSES-1:0][ KS_W_P-1:0] k_i,
    input logic [ACCESSES-1:0][LANES_P-1:0] lane_en_i
);

  `include "mfh_assert.svh"

  typedef logic signed [KS_W_P+1:0] k_t;

  logic [ACCESSES-1:0][LANES_P-1:0]              lane_valid;
  logic [ACCESSES-1:0][SHIFT_W-1:0]              shift;
  logic [ACCESSES-1:0][LANES_P-1:0]              bank_en;
  logic [ACCESSES-1:0][LANES_P-1:0][   AW_P-1:0] bank_addr;
  logic [ACCESSES-1:0][LANES_P-1:0][SHIFT_W-1:0] bank_lane;

  // ACCESSES UNDER TEST
  // Accesses 0 and 1 are rows, 2 and 3 columns. The data rotator carries
  // lane numbers, so bank_lane names the lane that lands in each bank.
  for (genvar a = 0; a < ACCESSES; a++) begin : g_access
    logic [LANES_P-1:0][SHIFT_W-1:0] lane_number;

    for (genvar lane = 0; lane < LANES_P; lane++) begin : g_lane
      assign lane_number[lane] = SHIFT_W'(lane);
    end

    mfh_ctb_addr #(
        .ROW_FORMAT(a < 2),
        .LANES_P   (LANES_P),
        .LAYERS_P  (LANES_P),
        .MAX_K_P   (MAX_K_P),
        .KS_W_P    (KS_W_P)
    ) u_addr (
        .layer_i     (layer_i[a]),
        .k_i         (k_i[a]),
        .lane_en_i   (lane_en_i[a]),
        .lane_valid_o(lane_valid[a]),
        .shift_o     (shift[a]),
        .bank_en_o   (bank_en[a]),
        .bank_addr_o (bank_addr[a])
    );

    mfh_rotator #(
        .LANES_P(LANES_P),
        .LANE_W (SHIFT_W),
        .LEFT   (1'b1)
    ) u_route (
        .data_i (lane_number),
        .shift_i(shift[a]),
        .data_o (bank_lane[a])
    );
  end

  // ELEMENT OF EVERY BANK
  // Row: layer l, RE k_s + lane. Column: layer = lane, RE k.
  function automatic k_t element_k(int a, logic [SHIFT_W-1:0] lane);
    k_t start = k_t'($signed(k_i[a]));
    return (a < 2) ? start + k_t'(lane) : start;
  endfunction

  function automatic logic [SHIFT_W-1:0] element_layer(int a, logic [SHIFT_W-1:0] lane);
    return (a < 2) ? layer_i[a] : lane;
  endfunction

  // Skew S(l, k) = (k + l) mod LANES and address a(l, k) = l x W + floor(k / LANES)
  function automatic logic [SHIFT_W-1:0] spec_bank(logic [SHIFT_W-1:0] layer, k_t k);
    return SHIFT_W'(k) + layer;
  endfunction

  function automatic logic [AW_P-1:0] spec_addr(logic [SHIFT_W-1:0] layer, k_t k);
    return AW_P'(32'(layer) * ROW_WORDS_P + 32'(k >>> SHIFT_W));
  endfunction

  // PROPERTIES
  logic lanes_in_range;  // a lane is valid exactly when enabled and inside 0..MAX_K-1
  logic routing_ok;  // every bank is enabled exactly when its lane is valid
  logic lanes_distinct;  // no two banks take the same lane
  logic skew_ok;  // every enabled bank is the element's own bank
  logic address_ok;  // every enabled bank gets the element's own word
  logic injective;  // two accesses never put different elements on one word

  always_comb begin
    lanes_in_range = 1'b1;
    routing_ok     = 1'b1;
    lanes_distinct = 1'b1;
    skew_ok        = 1'b1;
    address_ok     = 1'b1;
    injective      = 1'b1;
    for (int a = 0; a < ACCESSES; a++) begin
      for (int lane = 0; lane < LANES_P; lane++) begin
        k_t   k;
        logic in_range;
        k = element_k(a, SHIFT_W'(lane));
        in_range = lane_en_i[a][lane] && (k >= 0) && (k < k_t'(MAX_K_P));
        if (lane_valid[a][lane] != in_range) lanes_in_range = 1'b0;
      end
      for (int bank = 0; bank < LANES_P; bank++) begin
        logic [SHIFT_W-1:0] lane;
        lane = bank_lane[a][bank];
        if (bank_en[a][bank] != lane_valid[a][lane]) routing_ok = 1'b0;
        for (int other = bank + 1; other < LANES_P; other++) begin
          if (bank_lane[a][other] == lane) lanes_distinct = 1'b0;
        end
        if (bank_en[a][bank]) begin
          if (spec_bank(element_layer(a, lane), element_k(a, lane)) != SHIFT_W'(bank))
            skew_ok = 1'b0;
          if (spec_addr(element_layer(a, lane), element_k(a, lane)) != bank_addr[a][bank])
            address_ok = 1'b0;
        end
      end
    end
    for (int a = 0; a < ACCESSES; a++) begin
      for (int b = a + 1; b < ACCESSES; b++) begin
        for (int bank = 0; bank < LANES_P; bank++) begin
          logic [SHIFT_W-1:0] lane_a;
          logic [SHIFT_W-1:0] lane_b;
          logic               same_element;
          lane_a = bank_lane[a][bank];
          lane_b = bank_lane[b][bank];
          same_element = (element_layer(a, lane_a) == element_layer(b, lane_b)) &&
              (element_k(a, lane_a) == element_k(b, lane_b));
          if (bank_en[a][bank] && bank_en[b][bank] && !same_element
              && bank_addr[a][bank] == bank_addr[b][bank]) begin
            injective = 1'b0;
          end
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (PROPS_P[0]) assert (lanes_in_range);
    if (PROPS_P[1]) assert (routing_ok);
    if (PROPS_P[2]) assert (lanes_distinct);
    if (PROPS_P[3]) assert (skew_ok);
    if (PROPS_P[4]) assert (address_ok);
    if (PROPS_P[5]) assert (injective);
  end
`else
  `MFH_ASSERT(LanesInRange, lanes_in_range, clk_i, 1'b1)
  `MFH_ASSERT(RoutingOk, routing_ok, clk_i, 1'b1)
  `MFH_ASSERT(LanesDistinct, lanes_distinct, clk_i, 1'b1)
  `MFH_ASSERT(SkewOk, skew_ok, clk_i, 1'b1)
  `MFH_ASSERT(AddressOk, address_ok, clk_i, 1'b1)
  `MFH_ASSERT(Injective, injective, clk_i, 1'b1)
`endif

endmodule
