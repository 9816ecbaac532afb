`timescale 1ns / 1ps

// The Liberty gives read data only as an arc from the rising clock, so a read
// updates rd_out at the edge and a cycle without ce_in holds it. Read data
// after a write is not described there, and the model drives X to catch any
// use of it. Contents start as X, and an unknown control or address corrupts
// what it might have written.
module gls_fakeram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter AW    = 8
) (
    input                  clk,
    input                  ce_in,
    input                  we_in,
    input      [   AW-1:0] addr_in,
    input      [WIDTH-1:0] wd_in,
    output reg [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
        rd_out <= mem[addr_in];
      end else begin
        rd_out <= {WIDTH{1'bx}};
      end

      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {WIDTH{1'bx}};
        end else if (ce_in === 1'b1 && we_in === 1'b1) begin
          mem[addr_in] <= wd_in;
        end else begin
          mem[addr_in] <= {WIDTH{1'bx}};
        end
      end
    end
  end

endmodule

module fakeram7_256x32 (
    output [31:0] rd_out,
    input  [ 7:0] addr_in,
    input         we_in,
    input  [31:0] wd_in,
    input         clk,
    input         ce_in
);

  gls_fakeram_sp #(
      .DEPTH(256),
      .WIDTH(32),
      .AW   (8)
  ) u_array (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_2048x39 (
    output [38:0] rd_out,
    input  [10:0] addr_in,
    input         we_in,
    input  [38:0] wd_in,
    input         clk,
    input         ce_in
);

  gls_fakeram_sp #(
      .DEPTH(2048),
      .WIDTH(39),
      .AW   (11)
  ) u_array (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
