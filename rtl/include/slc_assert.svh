// Assertion macros, clocked by the enclosing module's clk_i and disabled in reset.
`ifndef SLC_ASSERT_SVH
`define SLC_ASSERT_SVH

`ifndef SYNTHESIS
`define SLC_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

`define SLC_ASSERT_INIT(name, prop) \
  name : assert property (@(posedge clk_i) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

`define SLC_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define SLC_ASSERT(name, prop)
`define SLC_ASSERT_INIT(name, prop)
`define SLC_COVER(name, prop)
`endif

`endif
