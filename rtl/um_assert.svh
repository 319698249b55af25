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

// Flag the clock edges since reset, up to the deepest look-back of the module.
// The n-th edge after a reset sets since_reset_q[n]. An assertion
// that looks n edges back needs it, because a reset with no edge in it leaves
// the values sampled before it to $past and $stable, and some simulators test
// disable iff only at edges and keep attempts that began before it.
`define UM_ASSERT_EDGES(depth, clk = clk_i, rst_n = rst_ni) \
  logic [(depth):0] since_reset_q; \
  always_ff @(posedge clk or negedge rst_n) begin \
    if (!rst_n) begin \
      since_reset_q <= {{(depth){1'b0}}, 1'b1}; \
    end else begin \
      since_reset_q <= {since_reset_q[(depth)-1:0], 1'b1}; \
    end \
  end
`else
`define UM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define UM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define UM_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define UM_ASSERT_EDGES(depth, clk = clk_i, rst_n = rst_ni)
`endif

`endif
