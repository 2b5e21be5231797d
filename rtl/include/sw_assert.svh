// Assertion macros shared by every module

`ifndef SW_ASSERT_SVH
`define SW_ASSERT_SVH

`ifdef SYNTHESIS
`define SW_ASSERT(name, prop)
`define SW_ASSERT_KNOWN(name, sig)
`define SW_ASSUME(name, prop)
`define SW_COVER(name, prop)
`define SW_ASSERT_RST(name, prop, rst_n)
`define SW_ASSERT_KNOWN_RST(name, sig, rst_n)
`else
// Concurrent checks on clk_i, off while rst_ni is low
`define SW_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`define SW_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");
`define SW_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define SW_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
// Same checks against a reset other than rst_ni
`define SW_ASSERT_RST(name, prop, rst_n) \
  name : assert property (@(posedge clk_i) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`define SW_ASSERT_KNOWN_RST(name, sig, rst_n) \
  name : assert property (@(posedge clk_i) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");
`endif

`endif
