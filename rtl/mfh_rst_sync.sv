// Reset synchronizer: asynchronous assertion, release on the second clock edge.
module mfh_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "mfh_assert.svh"

  logic [STAGES-1:0] sync_q;

  // The chain is the only place where rst_ni is used as data. A technology
  // synchronizer cell replaces it here when the library provides one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  `MFH_ASSERT_KNOWN(RstKnown, rst_no, clk_i, rst_ni)

endmodule
