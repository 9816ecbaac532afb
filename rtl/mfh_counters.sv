// Saturating event counters, cleared by a write.
module mfh_counters
  import mfh_pkg::*;
#(
    parameter int unsigned COUNTERS = 19,
    parameter int unsigned WIDTH    = CNT_W,
    parameter int unsigned INC_W    = 7  // widest increment of one cycle
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [COUNTERS-1:0][INC_W-1:0] inc_i,
    input  logic [COUNTERS-1:0]            clear_i,
    output logic [COUNTERS-1:0][WIDTH-1:0] count_o
);

  `include "mfh_assert.svh"

  logic [COUNTERS-1:0][WIDTH-1:0] count_q;

  logic [COUNTERS-1:0][  WIDTH:0] sum;

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      sum[c] = {1'b0, count_q[c]} + (WIDTH + 1)'(inc_i[c]);
    end
  end

  // An event in the clearing cycle is kept, so a clear loads the increment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (clear_i[c]) begin
          count_q[c] <= WIDTH'(inc_i[c]);
        end else if (sum[c][WIDTH]) begin
          count_q[c] <= '1;
        end else begin
          count_q[c] <= sum[c][WIDTH-1:0];
        end
      end
    end
  end

  assign count_o = count_q;

  if (INC_W >= WIDTH) begin : g_bad_width
    $error("mfh_counters: INC_W must be below WIDTH");
  end

endmodule
