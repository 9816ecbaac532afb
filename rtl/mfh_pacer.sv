// Token bucket that gates the start of every UL packet.
module mfh_pacer
  import mfh_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [             15:0] rate_i,
    input  logic [              7:0] overhead_i,
    input  logic [        PRB_W-1:0] max_pkt_prbs_i,
    input  logic [FRAME_BYTES_W-1:0] frame_bytes_i,
    output logic                     ok_o,
    input  logic                     take_i
);

  `include "mfh_assert.svh"

  localparam int unsigned CHARGE_W = PACER_W + 2;  // room for out-of-range settings
  localparam logic [CHARGE_W-1:0] BUCKET_MAX = CHARGE_W'((1 << PACER_W) - 1);

  logic        [ PACER_W-1:0] bucket_q;
  logic        [CHARGE_W-1:0] charge;
  logic        [CHARGE_W-1:0] largest;
  logic        [CHARGE_W-1:0] cap;
  logic signed [  CHARGE_W:0] level;

  // CHARGES IN 1/16 BYTE
  always_comb begin
    charge = CHARGE_W'({CHARGE_W'(frame_bytes_i) + CHARGE_W'(overhead_i), 4'b0});
    largest = CHARGE_W'(HDR_BYTES) + CHARGE_W'({max_pkt_prbs_i, 5'b0}) +
              CHARGE_W'({max_pkt_prbs_i, 4'b0}) + CHARGE_W'(overhead_i);
    cap = CHARGE_W'({largest, 4'b0});
    if (cap > BUCKET_MAX) cap = BUCKET_MAX;
  end

  // BUCKET
  // A start may spend the gain of its own cycle. Otherwise the cap, one
  // largest charge, would cut off the part of each gain that overshoots it,
  // and back-to-back largest packets would lose half a cycle's rate each.
  logic [CHARGE_W:0] gained;

  assign gained = (CHARGE_W + 1)'(bucket_q) + (CHARGE_W + 1)'(rate_i);
  assign ok_o   = gained >= (CHARGE_W + 1)'(charge);

  always_comb begin
    level = $signed(gained);
    if (take_i) level = level - (CHARGE_W + 1)'(charge);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bucket_q <= '0;
    else if (level > $signed({1'b0, cap})) bucket_q <= PACER_W'(cap);
    else bucket_q <= PACER_W'(level);
  end

  // ASSERTIONS
  `MFH_ASSERT(TakeOnlyWhenOk, !take_i || ok_o, clk_i, rst_ni)
  `MFH_ASSERT(NeverNegative, level >= 0, clk_i, rst_ni)
  `MFH_ASSERT(NeverAboveCap, CHARGE_W'(bucket_q) <= $past(cap), clk_i, rst_ni)

endmodule
