// Assertion macros for the formal runs: the unit's own checks stay in, except
// X checks, which have no meaning in a proof

`ifndef CLL_ASSERT_SVH
`define CLL_ASSERT_SVH

`define CLL_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define CLL_ASSERT_NEVER(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(prop));
`define CLL_ASSERT_KNOWN(name, sig, clk, rst_n)
`define CLL_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop); \
  end
`define CLL_COVER(name, prop, clk, rst_n)

`endif
