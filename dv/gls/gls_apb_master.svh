reg [63:0] last_access_cycle;

task apb_access(input write, input [11:0] addr, input [31:0] wdata, output [31:0] rdata,
                output slverr);
  begin
    psel_i    = 1'b1;
    penable_i = 1'b0;
    pwrite_i  = write;
    paddr_i   = addr;
    pwdata_i  = wdata;
    next_cycle;
    penable_i = 1'b1;
    @(negedge clk);
    while (pready_o !== 1'b1) begin
      next_cycle;
      @(negedge clk);
    end
    last_access_cycle = cycle;
    rdata = prdata_o;
    slverr = pslverr_o;
    next_cycle;
    psel_i    = 1'b0;
    penable_i = 1'b0;
    pwrite_i  = 1'b0;
    paddr_i   = 12'h0;
    pwdata_i  = 32'h0;
  end
endtask

task apb_write(input [11:0] addr, input [31:0] data);
  reg [31:0] unused;
  reg slverr;
  begin
    apb_access(1'b1, addr, data, unused, slverr);
    if (slverr !== 1'b0) begin
      $display("ERROR cycle %0d: write of 0x%08h to 0x%03h answered with PSLVERR %b", cycle,
               data, addr, slverr);
      errors = errors + 1;
    end
  end
endtask
