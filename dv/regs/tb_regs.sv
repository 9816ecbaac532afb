// Unit testbench of mfh_regs: APB access, commit, configuration check, interrupts and counters.
module tb_regs;
  import mfh_pkg::*;
  import mfh_unit_result_pkg::*;

  // Carrier the build's buffers hold, 275 or the 64 of the layout build
  parameter int unsigned MAX_PRB_P = MAX_PRB;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned SEED = 1;

  // DUT
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [APB_AW-1:0]     paddr = '0;
  logic [APB_DW-1:0]     pwdata = '0;
  logic [APB_DW/8-1:0]   pstrb = '0;
  logic [APB_DW-1:0]     prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  logic                  enable;
  mfh_cfg_t              cfg_active;
  mfh_cfg_derived_t      cfg_derived;
  logic                  cfg_pending_valid;
  mfh_cfg_t              cfg_pending;
  mfh_cfg_derived_t      cfg_pending_derived;
  logic                  cfg_apply = 1'b0;
  logic [SLOT_NUM_W-1:0] cfg_apply_slot = '0;
  logic                  tb_running = 1'b0;
  logic                  ring_ready = 1'b0;
  mfh_dl_cnt_ev_t        cnt_ev = '0;
  mfh_ul_cnt_ev_t        ul_ev = '0;

  mfh_regs #(
    .MAX_PRB_P(MAX_PRB_P)
  ) dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .psel_i               (psel),
    .penable_i            (penable),
    .pwrite_i             (pwrite),
    .paddr_i              (paddr),
    .pwdata_i             (pwdata),
    .pstrb_i              (pstrb),
    .pprot_i              (3'b000),
    .prdata_o             (prdata),
    .pready_o             (pready),
    .pslverr_o            (pslverr),
    .irq_o                (irq),
    .enable_o             (enable),
    .cfg_active_o         (cfg_active),
    .cfg_derived_o        (cfg_derived),
    .cfg_pending_valid_o  (cfg_pending_valid),
    .cfg_pending_o        (cfg_pending),
    .cfg_pending_derived_o(cfg_pending_derived),
    .cfg_apply_i          (cfg_apply),
    .cfg_apply_slot_i     (cfg_apply_slot),
    .tb_running_i         (tb_running),
    .ring_ready_i         (ring_ready),
    .dl_cnt_ev_i          (cnt_ev),
    .ul_cnt_ev_i          (ul_ev)
  );

  // Narrow counters, so that saturation is reached in a short run
  localparam int unsigned SMALL_W = 8;
  logic [1:0][6:0]         small_inc = '0;
  logic [1:0]              small_clear = '0;
  logic [1:0][SMALL_W-1:0] small_count;

  mfh_counters #(
    .COUNTERS(2),
    .WIDTH   (SMALL_W),
    .INC_W   (7)
  ) u_small_counters (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .inc_i  (small_inc),
    .clear_i(small_clear),
    .count_o(small_count)
  );

  // A narrow counter with the increment of a whole UL frame
  localparam int unsigned BYTES_W = 16;
  logic [0:0][13:0]        bytes_inc = '0;
  logic [0:0]              bytes_clear = '0;
  logic [0:0][BYTES_W-1:0] bytes_count;

  mfh_counters #(
    .COUNTERS(1),
    .WIDTH   (BYTES_W),
    .INC_W   (14)
  ) u_bytes_counter (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .inc_i  (bytes_inc),
    .clear_i(bytes_clear),
    .count_o(bytes_count)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("FAIL regs_watchdog cycle limit reached");
    $fatal(1, "watchdog");
  end

  // REGISTER MAP, as written in the interface specification
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] APPLIED_SLOT = 12'h00C;
  localparam logic [11:0] IRQ_STATUS = 12'h010;
  localparam logic [11:0] IRQ_ENABLE = 12'h014;
  localparam logic [11:0] CHECK_CODE = 12'h018;
  localparam logic [11:0] MAX_PKT_PRBS = 12'h01C;
  localparam logic [11:0] SHADOW = 12'h100;
  localparam logic [11:0] ACTIVE = 12'h200;
  localparam logic [11:0] COUNTER = 12'h300;
  localparam int unsigned COUNTERS = 21;

  // Configuration words: offset, writable bits, reset value
  typedef struct {
    logic [7:0]  offset;
    logic [31:0] mask;
    logic [31:0] reset;
  } word_t;

  word_t words[$];

  function automatic void build_words();
    int unsigned offsets[14] = '{0, 36198, 71875, 107552, 143229, 178906, 214583, 250260,
                                 285937, 321614, 357291, 392968, 428645, 464322};
    words.delete();
    words.push_back('{8'h00, 32'h001F_01FF, 32'h0010_0000 | MAX_PRB_P});
    words.push_back('{8'h04, 32'hFFFF_FFFF, 32'd500000});
    words.push_back('{8'h08, 32'hFFFF_FFFF, 32'd15000});
    words.push_back('{8'h0C, 32'hFFFF_FFFF, 32'd60000});
    words.push_back('{8'h10, 32'hFFFF_FFFF, 32'd2000});
    words.push_back('{8'h14, 32'hFFFF_FFFF, 32'd50});
    words.push_back('{8'h18, 32'h0000_3FFF, 32'd9000});
    words.push_back('{8'h1C, 32'h0000_FFFF, 32'h88B5});
    words.push_back('{8'h20, 32'hFFFF_FFFF, 32'd0});
    words.push_back('{8'h24, 32'h0000_FFFF, 32'd0});
    words.push_back('{8'h28, 32'hFFFF_FFFF, 32'd0});
    words.push_back('{8'h2C, 32'h0000_FFFF, 32'd0});
    words.push_back('{8'h30, 32'hFFFF_FFFF, 32'd0});
    words.push_back('{8'h34, 32'h0000_FFFF, 32'd625});
    words.push_back('{8'h38, 32'h0000_00FF, 32'd24});
    for (int i = 0; i < 14; i++) words.push_back('{8'(8'h40 + 4 * i), 32'hFFFF_FFFF, offsets[i]});
    for (int s = 0; s < 16; s++) words.push_back('{8'(8'h80 + 4 * s), 32'hFFFF_FFFF, 32'd50000});
  endfunction

  // A set as software sees it: one value per configuration word
  typedef logic [31:0] set_t[int unsigned];

  function automatic set_t reset_set();
    set_t s;
    foreach (words[w]) s[words[w].offset] = words[w].reset;
    return s;
  endfunction

  // APB
  bit               last_error;
  logic [31:0]      last_data;
  int unsigned      last_access;  // cycle of the access phase

  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? strobe : 4'b0000;
    @(posedge clk);
    #1;
    penable     = 1'b1;
    last_access = cycle;
    @(negedge clk);
    last_error = pslverr;
    last_data  = prdata;
    if (!pready) fail_check("pready low in an access");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    apb(1'b1, address, data, 4'hF);
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    apb(1'b0, address, '0, 4'h0);
    data = last_data;
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    read_reg(address, data);
    if (last_error) fail_check($sformatf("%s: PSLVERR on read of 0x%03h", what, address));
    if (data !== expected) begin
      fail_check($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, address, data,
                           expected));
    end
  endtask

  task automatic write_set(input set_t s);
    foreach (s[offset]) write_reg(SHADOW + 12'(offset), s[offset]);
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // Wait until STATUS.BUSY falls
  task automatic wait_idle(output int unsigned cycles);
    logic [31:0] status;
    cycles = 0;
    do begin
      read_reg(STATUS, status);
      cycles += 3;
    end while (status[1] && cycles < 20000);
    if (status[1]) fail_check("commit never finished");
  endtask

  // RESULTS
  int unsigned errors = 0;
  int unsigned test_errors = 0;

  task automatic fail_check(input string what);
    if (test_errors < 10) $display("  error at cycle %0d: %s", cycle, what);
    test_errors++;
    errors++;
  endtask

  task automatic start_test();
    rst_n       = 1'b0;
    tb_running  = 1'b0;
    cfg_apply   = 1'b0;
    cnt_ev      = '0;
    ul_ev       = '0;
    test_errors = 0;
    wait_cycles(3);
    rst_n = 1'b1;
  endtask

  // Tests of the layout build carry its size in their names
  task automatic end_test(input string name);
    if (MAX_PRB_P != MAX_PRB) name = $sformatf("%s_prb%0d", name, MAX_PRB_P);
    test_result(name, count_failure(test_errors));
  endtask

  `include "check_model.svh"
  `include "tests_regs.svh"

  initial begin
    process::self().srandom(SEED);
    build_words();
    run_tests();
    print_totals();
    if (failed != 0) $fatal(1, "register tests failed");
    $finish;
  end

endmodule
