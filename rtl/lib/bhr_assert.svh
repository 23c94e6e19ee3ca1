// Assertion macros

`ifndef BHR_ASSERT_SVH
`define BHR_ASSERT_SVH

// Compile out for synthesis and for the equivalence checker
`ifdef SYNTHESIS
`define BHR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define BHR_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define BHR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define BHR_ASSERT_INIT(name, expr)
`else
`define BHR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
  else $error("%m: assertion %s failed", `"name`");
`define BHR_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define BHR_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define BHR_ASSERT_INIT(name, expr) \
  initial begin : name \
    if (!(expr)) $fatal(1, "%m: elaboration check %s failed", `"name`"); \
  end
`endif

// Known value on a control signal outside reset
`define BHR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `BHR_ASSERT(name, !$isunknown(sig), clk, rst_n)

`endif
