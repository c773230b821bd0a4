// Assertion macros

`ifndef BRC_ASSERT_SVH
`define BRC_ASSERT_SVH

`ifndef BRC_NO_ASSERT
`define BRC_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define BRC_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s unknown", `"name`");

`define BRC_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define BRC_ASSERT(name, prop, clk, rst_n)
`define BRC_ASSERT_KNOWN(name, sig, clk, rst_n)
`define BRC_COVER(name, prop, clk, rst_n)
`endif

`endif
