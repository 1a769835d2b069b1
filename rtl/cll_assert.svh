// Assertion macros, compiled out for synthesis

`ifndef CLL_ASSERT_SVH
`define CLL_ASSERT_SVH

`ifdef SYNTHESIS
`define CLL_ASSERT(name, prop, clk, rst_n)
`define CLL_ASSERT_NEVER(name, prop, clk, rst_n)
`define CLL_ASSERT_KNOWN(name, sig, clk, rst_n)
`define CLL_ASSERT_INIT(name, prop)
`define CLL_COVER(name, prop, clk, rst_n)
`else
`define CLL_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`define CLL_ASSERT_NEVER(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(prop)) \
    else $error("%m: assertion %s failed", `"name`");
`define CLL_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");
`define CLL_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) else $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end
`define CLL_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`endif

`endif
