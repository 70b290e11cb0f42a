// Property macros for bound checkers

`ifndef SBP_PROPS_SVH
`define SBP_PROPS_SVH

// Checkers compile for simulation with assertions on and for the formal proofs
`ifdef SBP_ASSERT_ON
`define SBP_PROPS_ON
`elsif SBP_FORMAL
`define SBP_PROPS_ON
`endif

// Keep every property one expression, because Yosys reads no sequence operators
`define SBP_PROP(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: property %s failed", `"name`");

// Rules of the surrounding blocks are assumed by a proof and checked in simulation
`ifdef SBP_FORMAL
`define SBP_RULE(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define SBP_RULE(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: rule %s broken", `"name`");
`endif

`endif
