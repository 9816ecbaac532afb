// Sequential sorter that orders the UL streams by their deadline offsets.
module mfh_ul_sort
  import mfh_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [LAYERS-1:0][DELTA_W-1:0] deadline_i,
    output logic [LAYERS-1:0][DELTA_W-1:0] deadline_o,  // table the order was built from
    output logic [LAYERS-1:0][LAYER_W-1:0] order_o,     // stream at each rank, earliest first
    output logic                           changed_o,   // active table differs from the copy
    output logic                           busy_o       // order not complete yet
);

  `include "mfh_assert.svh"

  logic [ LAYERS-1:0][DELTA_W-1:0] table_q;
  logic [ LAYERS-1:0][LAYER_W-1:0] order_q;
  logic [LAYER_W-1:0]              index_q;  // stream being ranked
  logic                            busy_q;
  logic [LAYER_W-1:0]              rank;

  assign changed_o  = deadline_i != table_q;
  assign busy_o     = busy_q || changed_o;
  assign deadline_o = table_q;
  assign order_o    = order_q;

  // RANK OF ONE STREAM
  // Count the streams ahead of it. Equal offsets go to the lower stream.
  always_comb begin
    rank = '0;
    for (int s = 0; s < LAYERS; s++) begin
      if (table_q[s] < table_q[index_q] ||
          (table_q[s] == table_q[index_q] && LAYER_W'(s) < index_q)) begin
        rank = rank + LAYER_W'(1);
      end
    end
  end

  // ONE STREAM PER CYCLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      index_q <= '0;
      busy_q  <= 1'b1;
      for (int r = 0; r < LAYERS; r++) order_q[r] <= LAYER_W'(r);
    end else if (changed_o) begin
      table_q <= deadline_i;
      index_q <= '0;
      busy_q  <= 1'b1;
    end else if (busy_q) begin
      order_q[rank] <= index_q;
      index_q       <= index_q + LAYER_W'(1);
      if (index_q == LAYER_W'(LAYERS - 1)) busy_q <= 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A finished order is a permutation and is sorted
  logic [LAYERS-1:0] seen;
  logic              sorted;
  always_comb begin
    seen   = '0;
    sorted = 1'b1;
    for (int r = 0; r < LAYERS; r++) seen[order_q[r]] = 1'b1;
    for (int r = 1; r < LAYERS; r++) begin
      if (table_q[order_q[r]] < table_q[order_q[r-1]] ||
          (table_q[order_q[r]] == table_q[order_q[r-1]] && order_q[r] < order_q[r-1])) begin
        sorted = 1'b0;
      end
    end
  end

  `MFH_ASSERT(OrderIsPermutation, busy_q || &seen, clk_i, rst_ni)
  `MFH_ASSERT(OrderIsSorted, busy_q || sorted, clk_i, rst_ni)
`endif

endmodule
