`ifndef CHC_ASSERT_SVH
`define CHC_ASSERT_SVH

// concurrent checks are left out of synthesis and formal reads that define
// CHC_NO_SVA, since the formal front end takes only single-expression forms

`ifndef SYNTHESIS
`ifndef CHC_NO_SVA
`define CHC_SVA_ON
`endif
`endif

`ifdef CHC_SVA_ON

`define CHC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define CHC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed: %s unknown", `"name`", `"sig`");

`define CHC_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %s failed", `"name`");

`define CHC_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define CHC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define CHC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define CHC_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define CHC_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

// single-expression form for formal proofs, kept as an immediate assertion
// inside a clocked block so that the proof front end accepts it
`ifdef CHC_FORMAL
`define CHC_PROVE(name, expr, clk = clk_i, rst_n = rst_ni) \
  always_ff @(posedge clk) if (rst_n) name: assert (expr);
`else
`define CHC_PROVE(name, expr, clk = clk_i, rst_n = rst_ni)
`endif

`endif
