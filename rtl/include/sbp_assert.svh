// Assertion macros

`ifndef SBP_ASSERT_SVH
`define SBP_ASSERT_SVH

// Concurrent assertions are compiled for simulation only and disabled in reset
`ifdef SBP_ASSERT_ON

`define SBP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define SBP_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define SBP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

`define SBP_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define SBP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SBP_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define SBP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SBP_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
