// Assertion macros used by every module of the slice.
`ifndef WF_ASSERT_SVH
`define WF_ASSERT_SVH

`ifdef FORMAL
// The proofs take immediate assertions only, so a property here must be one expression of the
// current cycle. Names of earlier cycles are registers of the module or of its proof harness.
`define WF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  always_ff @(posedge clk) if (rst_n) name: assert (prop);

`define WF_ASSERT_NEVER(name, expr, clk = clk_i, rst_n = rst_ni) \
  always_ff @(posedge clk) if (rst_n) name: assert (!(expr));

`define WF_ASSERT_IMPLIES(name, cause, effect, clk = clk_i, rst_n = rst_ni) \
  always_ff @(posedge clk) if (rst_n && (cause)) name: assert (effect);

`define WF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)

`define WF_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  always_ff @(posedge clk) if (rst_n) name: cover (prop);

`define WF_ASSERT_COMB(name, prop) \
  always_comb name: assert (prop);

`define WF_ASSERT_COMB_IMPLIES(name, cause, effect) \
  always_comb if (cause) name: assert (effect);
`elsif SYNTHESIS
`define WF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define WF_ASSERT_NEVER(name, expr, clk = clk_i, rst_n = rst_ni)
`define WF_ASSERT_IMPLIES(name, cause, effect, clk = clk_i, rst_n = rst_ni)
`define WF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define WF_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define WF_ASSERT_COMB(name, prop)
`define WF_ASSERT_COMB_IMPLIES(name, cause, effect)
`else
`define WF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define WF_ASSERT_NEVER(name, expr, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !(expr)) \
    else $error("%m: assertion %s failed", `"name`");

`define WF_ASSERT_IMPLIES(name, cause, effect, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (cause) |-> (effect)) \
    else $error("%m: assertion %s failed", `"name`");

`define WF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

`define WF_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// A module without a clock checks its outputs with deferred immediate assertions, evaluated
// whenever an input changes. A value that is still unknown (a RAM word before its first write, a
// stage register before its first load) is not judged. The checks start after time zero, whose
// combinational logic a simulator may settle in any order.
`define WF_ASSERT_COMB(name, prop) \
  always_comb begin \
    if (($realtime > 0) && !$isunknown(prop)) begin \
      name: assert final (prop) else $error("%m: assertion %s failed", `"name`"); \
    end \
  end

`define WF_ASSERT_COMB_IMPLIES(name, cause, effect) \
  `WF_ASSERT_COMB(name, !(cause) || (effect))
`endif

`endif
