// Assertion macros

`ifndef CAY_ASSERT_SVH
`define CAY_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion, disabled in reset
`define CAY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal known once out of reset
`define CAY_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `CAY_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Cover point
`define CAY_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Elaboration-time check
`define CAY_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: static check %s failed", `"name`"); \
  end

`else

`define CAY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define CAY_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define CAY_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define CAY_ASSERT_INIT(name, cond)

`endif

`endif
