// Single-port RAM with one cycle of read latency.
module mfh_sram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,   // qualifies the checks only, the array has no reset
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "mfh_assert.svh"

`ifdef SYNTHESIS
`ifndef FORMAL
  `define MFH_SRAM_SP_MACROS
`endif
`endif

`ifdef MFH_SRAM_SP_MACROS

  // MACRO TILING
  // Up to 1,024 words of 32 bits use fakeram7_256x32, anything larger
  // fakeram7_2048x39. Neither macro has a write mask.
  localparam bit SMALL = (WIDTH <= 32) && (DEPTH <= 1024);
  localparam int unsigned MACRO_D = SMALL ? 256 : 2048;
  localparam int unsigned MACRO_W = SMALL ? 32 : 39;
  localparam int unsigned MACRO_AW = $clog2(MACRO_D);
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_W;

  logic [MACRO_AW-1:0]            macro_addr;
  logic [   ROW_W-1:0]            row_sel;
  logic [   ROW_W-1:0]            row_sel_q;
  logic [   PAD_W-1:0]            wdata_pad;
  logic [    ROWS-1:0][PAD_W-1:0] rdata_pad;

  assign macro_addr = MACRO_AW'(addr_i);
  assign wdata_pad  = PAD_W'(wdata_i);

  if (ROWS > 1) begin : g_row_sel
    assign row_sel = ROW_W'(addr_i >> MACRO_AW);
  end else begin : g_one_row
    assign row_sel = '0;
  end

  // The row of the last read steers the output multiplexer. It is datapath
  // state that only matters after a read, so it has no reset.
  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      row_sel_q <= row_sel;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic macro_en;

    assign macro_en = en_i && (row_sel == ROW_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (SMALL) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_pad[row][col*MACRO_W+:MACRO_W])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (macro_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_pad[row][col*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  assign rdata_o = rdata_pad[row_sel_q][WIDTH-1:0];

  logic unused_pad;
  assign unused_pad = ^{rdata_pad, rst_ni};

`else

  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

`ifndef SYNTHESIS
  // Random power-up contents, so nothing can depend on a zeroed array
  initial begin
    logic [WIDTH-1:0] fill;
    for (int word = 0; word < DEPTH; word++) begin
      for (int part = 0; part < WIDTH; part += 32) begin
        fill = WIDTH'({fill, $urandom});
      end
      mem[word] = fill;
    end
  end
`endif

  always @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end
      rdata_q <= mem[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  // ASSERTIONS
  `MFH_ASSERT(AddrInRange, !en_i || (32'(addr_i) < DEPTH), clk_i, rst_ni)
  `MFH_ASSERT_KNOWN(ControlKnown, {en_i, we_i}, clk_i, rst_ni)

`endif

endmodule

`undef MFH_SRAM_SP_MACROS
