// Token bucket that gates the start of every UL packet.
module mfh_pacer
  import mfh_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [             15:0] rate_i,
    input  logic [              7:0] overhead_i,
    input  logic [        PRB_W-1:0] max_pkt_prbs_i,
    input  logic [FRAME_BYTES_W-1:0] frame_bytes_i,   // packet offered in this cycle
    input  logic                     take_i,          // it started in the cycle before
    output logic [      PACER_W-1:0] level_o          // bucket when take_i is low
);

  `include "mfh_assert.svh"

  localparam int unsigned CHARGE_W = PACER_W + 2;  // room for out-of-range settings
  localparam logic [CHARGE_W-1:0] BUCKET_MAX = CHARGE_W'((1 << PACER_W) - 1);

  logic [CHARGE_W-1:0] charge;
  logic [CHARGE_W-1:0] largest;
  logic [CHARGE_W-1:0] cap;

  // CHARGES IN 1/16 BYTE
  always_comb begin
    charge = CHARGE_W'({CHARGE_W'(frame_bytes_i) + CHARGE_W'(overhead_i), 4'b0});
    largest = CHARGE_W'(HDR_BYTES) + CHARGE_W'({max_pkt_prbs_i, 5'b0}) +
              CHARGE_W'({max_pkt_prbs_i, 4'b0}) + CHARGE_W'(overhead_i);
    cap = CHARGE_W'({largest, 4'b0});
    if (cap > BUCKET_MAX) cap = BUCKET_MAX;
  end

  // BUCKET
  // The start of the offered packet is known only in the next cycle, so the
  // bucket is kept for both outcomes and take_i picks one. A start may spend
  // the gain of its own cycle. Otherwise the cap, one largest charge, would
  // cut off the part of each gain that overshoots it, and back-to-back
  // largest packets would lose half a cycle's rate each.
  logic [PACER_W-1:0] kept_q;  // no start in the cycle before
  logic [PACER_W-1:0] spent_q;  // the offered packet started
  logic [PACER_W-1:0] bucket;
  logic [ CHARGE_W:0] gained;
  logic [ CHARGE_W:0] left;

  assign bucket  = take_i ? spent_q : kept_q;
  assign gained  = (CHARGE_W + 1)'(bucket) + (CHARGE_W + 1)'(rate_i);
  assign left    = (gained >= (CHARGE_W + 1)'(charge)) ? gained - (CHARGE_W + 1)'(charge) : '0;
  assign level_o = kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q  <= '0;
      spent_q <= '0;
    end else begin
      kept_q  <= (gained > (CHARGE_W + 1)'(cap)) ? PACER_W'(cap) : PACER_W'(gained);
      spent_q <= (left > (CHARGE_W + 1)'(cap)) ? PACER_W'(cap) : PACER_W'(left);
    end
  end

  // ASSERTIONS
  logic covered;

  assign covered = gained >= (CHARGE_W + 1)'(charge);

  `MFH_ASSERT(TakeOnlyWhenCovered, !take_i || $past(covered), clk_i, rst_ni)
  `MFH_ASSERT(NeverAboveCap, CHARGE_W'(bucket) <= $past(cap), clk_i, rst_ni)

endmodule
