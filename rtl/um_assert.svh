// Assertion macros

`ifndef UM_ASSERT_SVH
`define UM_ASSERT_SVH

`ifndef SYNTHESIS
`define UM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s failed", `"name`");
`define UM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s unknown", `"name`");
`define UM_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define UM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define UM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define UM_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
