// Assertion macros shared by every module of the block.
`ifndef MFH_ASSERT_SVH
`define MFH_ASSERT_SVH

`ifndef SYNTHESIS
`define MFH_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define MFH_ASSERT_NEVER(name, cond, clk, rst_n) \
  `MFH_ASSERT(name, !(cond), clk, rst_n)

`define MFH_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `MFH_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define MFH_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  `MFH_ASSERT(name, $onehot0(sig), clk, rst_n)

`define MFH_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define MFH_ASSERT(name, prop, clk, rst_n)
`define MFH_ASSERT_NEVER(name, cond, clk, rst_n)
`define MFH_ASSERT_KNOWN(name, sig, clk, rst_n)
`define MFH_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define MFH_COVER(name, prop, clk, rst_n)
`endif

`endif
