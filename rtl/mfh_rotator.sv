// Log-depth lane rotator built from 2:1 multiplexer stages.
module mfh_rotator #(
    parameter int unsigned LANES_P = 16,
    parameter int unsigned LANE_W = 32,
    parameter bit LEFT = 1'b1,  // lane i moves to lane i + shift, else i - shift
    localparam int unsigned SHIFT_W = $clog2(LANES_P)
) (
    input  logic [LANES_P-1:0][LANE_W-1:0] data_i,
    input  logic [SHIFT_W-1:0]             shift_i,
    output logic [LANES_P-1:0][LANE_W-1:0] data_o
);

  `include "mfh_assert.svh"

  // STAGES
  // Stage s rotates by 2^s when shift bit s is set
  logic [SHIFT_W:0][LANES_P-1:0][LANE_W-1:0] stage;

  assign stage[0] = data_i;

  for (genvar s = 0; s < SHIFT_W; s++) begin : g_stage
    localparam int unsigned STEP = 1 << s;
    for (genvar lane = 0; lane < LANES_P; lane++) begin : g_lane
      localparam int unsigned SOURCE = LEFT ? (lane + LANES_P - STEP) % LANES_P
                                            : (lane + STEP) % LANES_P;
      assign stage[s+1][lane] = shift_i[s] ? stage[s][SOURCE] : stage[s][lane];
    end
  end

  assign data_o = stage[SHIFT_W];

  // PARAMETER CHECKS
  if (LANES_P < 2 || (1 << SHIFT_W) != LANES_P) begin : g_bad_lanes
    $error("mfh_rotator: LANES_P must be a power of two");
  end

endmodule
