// Restoring shift-subtract divider for slot alignment, one quotient bit per cycle.
module mfh_tb_div
  import mfh_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic               abort_i,
    input  logic [ TIME_W-1:0] dividend_i,
    input  logic [DELTA_W-1:0] divisor_i,
    output logic               done_o,
    output logic [ TIME_W-1:0] quotient_o,
    output logic [DELTA_W-1:0] remainder_o
);

  `include "mfh_assert.svh"

  localparam int unsigned COUNT_W = $clog2(TIME_W + 1);

  logic               busy_q;
  logic [COUNT_W-1:0] count_q;
  logic [DELTA_W-1:0] divisor_q;
  logic [DELTA_W-1:0] remainder_q;
  logic [ TIME_W-1:0] quotient_q;
  logic               done_q;

  // ONE QUOTIENT BIT
  logic [  DELTA_W:0] partial;
  logic [  DELTA_W:0] difference;
  logic               quotient_bit;

  assign partial      = {remainder_q, quotient_q[TIME_W-1]};
  assign difference   = partial - {1'b0, divisor_q};
  assign quotient_bit = ~difference[DELTA_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      count_q     <= '0;
      divisor_q   <= '0;
      remainder_q <= '0;
      quotient_q  <= '0;
      done_q      <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        busy_q  <= 1'b0;
        count_q <= '0;
      end else if (start_i) begin
        busy_q      <= 1'b1;
        count_q     <= COUNT_W'(TIME_W);
        divisor_q   <= divisor_i;
        remainder_q <= '0;
        quotient_q  <= dividend_i;
      end else if (busy_q) begin
        remainder_q <= quotient_bit ? difference[DELTA_W-1:0] : partial[DELTA_W-1:0];
        quotient_q  <= {quotient_q[TIME_W-2:0], quotient_bit};
        count_q     <= count_q - 1'b1;
        if (count_q == COUNT_W'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o      = done_q;
  assign quotient_o  = quotient_q;
  assign remainder_o = remainder_q;

  // The remainder stays below the divisor, so it fits the divisor width. It
  // is zero before the first division.
  `MFH_ASSERT(DivRemainderBelowDivisor, remainder_q < divisor_q || remainder_q == '0, clk_i, rst_ni)
  `MFH_ASSERT(DivIdleCount, busy_q || count_q == '0, clk_i, rst_ni)
  `MFH_ASSERT_NEVER(DivZeroDivisor, start_i && !abort_i && divisor_i == '0, clk_i, rst_ni)

endmodule
