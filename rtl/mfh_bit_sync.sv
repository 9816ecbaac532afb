// Bit synchronizer: two flops on the destination clock.
module mfh_bit_sync #(
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  `include "mfh_assert.svh"

  logic [1:0] sync_q;

  // A technology synchronizer cell replaces the chain when the library provides one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= {2{RESET_VALUE}};
    end else begin
      sync_q <= {sync_q[0], d_i};
    end
  end

  assign q_o = sync_q[1];

  `MFH_ASSERT_KNOWN(SyncKnown, q_o, clk_i, rst_ni)

endmodule
