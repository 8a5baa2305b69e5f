// Assertion macros

`ifndef YSMT_ASSERT_SVH
`define YSMT_ASSERT_SVH

// Concurrent assertions are compiled for simulation only
`ifndef SYNTHESIS
`define YSMT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("[%0t] assertion %s failed", $time, `"name`");

`define YSMT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define YSMT_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define YSMT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `YSMT_ASSERT(name, !$isunknown(sig), clk, rst_n)
`else
`define YSMT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define YSMT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define YSMT_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define YSMT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
