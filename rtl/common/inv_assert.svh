// =============================================================================
// inv_assert.svh : assertion macros shared by every module
// =============================================================================

`ifndef INV_ASSERT_SVH
`define INV_ASSERT_SVH

// Assertions are compiled for simulation only. Synthesis and the formal
// front end define SYNTHESIS and see none of them.
`ifndef SYNTHESIS
  `define INV_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
    name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
      else $error("%m: assertion %s failed", `"name`");

  `define INV_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
    name: assert property (@(posedge clk) disable iff (!(rst_n)) !(prop)) \
      else $error("%m: assertion %s failed", `"name`");

  `define INV_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
    name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
      else $error("%m: %s is unknown", `"name`");

  `define INV_ASSERT_INIT(name, cond) \
    initial begin : name \
      if (!(cond)) $fatal(1, "%m: parameter check %s failed", `"name`"); \
    end

  `define INV_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
    name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
  `define INV_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
  `define INV_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni)
  `define INV_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
  `define INV_ASSERT_INIT(name, cond)
  `define INV_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
