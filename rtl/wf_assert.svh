// Assertion macros used by every module of the slice.
`ifndef WF_ASSERT_SVH
`define WF_ASSERT_SVH

`ifndef SYNTHESIS
`define WF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define WF_ASSERT_NEVER(name, expr, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !(expr)) \
    else $error("%m: assertion %s failed", `"name`");

`define WF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

`define WF_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define WF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define WF_ASSERT_NEVER(name, expr, clk = clk_i, rst_n = rst_ni)
`define WF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define WF_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
