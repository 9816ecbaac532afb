// Walks the schedule ring for one kind of instant and fires it one cycle ahead.
module mfh_tb_track
  import mfh_pkg::*;
#(
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          hold_i,
    input  logic [   PTR_W:0]             wr_ptr_i,
    input  logic [ DEPTH-1:0][TIME_W-1:0] instant_i,
    input  logic [TIME_W-1:0]             time_ahead_i,  // block time three cycles on
    output logic                          fire_o,
    output logic [   PTR_W:0]             rd_ptr_o,
    output logic [   PTR_W:0]             count_o
);

  `include "mfh_assert.svh"

  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned HEAD = 0;
  localparam int unsigned NEXT = 1;

  logic [PTR_W:0]             rd_q;
  logic                       advanced_q;

  // COMPARE STAGE
  // The head and the entry after it are both compared, so that an entry can
  // fire in the cycle after its predecessor. Each 64-bit compare is split in
  // halves here and combined in the next cycle.
  logic [    1:0][TIME_W-1:0] candidate;
  logic [    1:0]             present;
  logic [    1:0]             valid_q;
  logic [    1:0]             high_greater_q;
  logic [    1:0]             high_equal_q;
  logic [    1:0]             low_at_or_past_q;

  assign count_o         = wr_ptr_i - rd_q;
  assign candidate[HEAD] = instant_i[rd_q[PTR_W-1:0]];
  assign candidate[NEXT] = instant_i[rd_q[PTR_W-1:0]+1'b1];
  assign present[HEAD]   = count_o != '0;
  assign present[NEXT]   = count_o > (PTR_W + 1)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q          <= '0;
      high_greater_q   <= '0;
      high_equal_q     <= '0;
      low_at_or_past_q <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        valid_q[i]          <= present[i] & ~flush_i;
        high_greater_q[i]   <= time_ahead_i[TIME_W-1:HALF_W] > candidate[i][TIME_W-1:HALF_W];
        high_equal_q[i]     <= time_ahead_i[TIME_W-1:HALF_W] == candidate[i][TIME_W-1:HALF_W];
        low_at_or_past_q[i] <= time_ahead_i[HALF_W-1:0] >= candidate[i][HALF_W-1:0];
      end
    end
  end

  // DECISION
  // After an advance the old next entry is the head, and its result is in
  // the second compare slot.
  logic select;
  logic reached;

  assign select = advanced_q;
  assign reached = valid_q[select] &
                   (high_greater_q[select] | (high_equal_q[select] & low_at_or_past_q[select]));
  assign fire_o = reached & ~hold_i & ~flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q       <= '0;
      advanced_q <= 1'b0;
    end else if (flush_i) begin
      rd_q       <= '0;
      advanced_q <= 1'b0;
    end else begin
      rd_q       <= rd_q + (PTR_W + 1)'(fire_o);
      advanced_q <= fire_o;
    end
  end

  assign rd_ptr_o = rd_q;

  `MFH_ASSERT(TrackCountInRange, count_o <= (PTR_W + 1)'(DEPTH), clk_i, rst_ni)
  `MFH_ASSERT_NEVER(TrackFireEmpty, fire_o && count_o == '0, clk_i, rst_ni)

endmodule
