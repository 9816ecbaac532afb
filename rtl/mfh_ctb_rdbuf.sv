// Credit-counted output buffer behind the corner-turn read pipeline.
module mfh_ctb_rdbuf #(
    parameter int unsigned DEPTH_P = 6,  // read latency plus one
    parameter int unsigned WIDTH_P = 513,
    localparam int unsigned PTR_W = (DEPTH_P > 1) ? $clog2(DEPTH_P) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH_P + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline side
    input  logic               reserve_i,    // request accepted, takes one credit
    output logic               credit_o,     // a request may be accepted
    input  logic               push_i,
    input  logic [WIDTH_P-1:0] push_data_i,
    input  logic [  CNT_W-1:0] in_flight_i,  // pipeline stages holding a beat

    // Output side
    output logic               valid_o,
    input  logic               ready_i,
    output logic [WIDTH_P-1:0] data_o
);

  `include "mfh_assert.svh"

  // STORAGE
  logic [WIDTH_P-1:0] mem_q                                 [DEPTH_P];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [  CNT_W-1:0] fill_q;  // beats held
  logic [  CNT_W-1:0] credits_d;  // beats held or in flight
  logic [  CNT_W-1:0] credits_q;
  logic               credit_q;
  logic               pop;

  assign pop       = valid_o && ready_i;
  assign valid_o   = (fill_q != '0);
  assign data_o    = mem_q[read_ptr_q];
  assign credit_o  = credit_q;
  assign credits_d = credits_q + CNT_W'(reserve_i && credit_o) - CNT_W'(pop);

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH_P - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= push_data_i;
    end
  end

  // POINTERS AND COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      fill_q      <= '0;
      credits_q   <= '0;
      credit_q    <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      fill_q    <= fill_q + CNT_W'(push_i) - CNT_W'(pop);
      credits_q <= credits_d;
      credit_q  <= (credits_d < CNT_W'(DEPTH_P));
    end
  end

  // ASSERTIONS
  `MFH_ASSERT(ReserveWithCredit, !reserve_i || credit_o, clk_i, rst_ni)
  `MFH_ASSERT(NoPushWhenFull, !push_i || (fill_q < CNT_W'(DEPTH_P)) || pop, clk_i, rst_ni)
  `MFH_ASSERT(FillWithinCredits, fill_q <= credits_q, clk_i, rst_ni)
  `MFH_ASSERT(CreditOnlyWhenFree, !credit_q || (credits_q < CNT_W'(DEPTH_P)), clk_i, rst_ni)
  `MFH_ASSERT(CreditsBounded, credits_q <= CNT_W'(DEPTH_P), clk_i, rst_ni)
  `MFH_ASSERT(HoldWhileStalled, valid_o && !ready_i |=> valid_o && $stable(data_o), clk_i, rst_ni)
  `MFH_ASSERT(CreditsConserved, credits_q == fill_q + in_flight_i, clk_i, rst_ni)
  `MFH_ASSERT_KNOWN(ControlKnown, {reserve_i, push_i, ready_i}, clk_i, rst_ni)

endmodule
