// ============================================================================
// tmu_assert.svh : assertion macros shared by every module
// ============================================================================

`ifndef TMU_ASSERT_SVH
`define TMU_ASSERT_SVH

// Assertions are compiled only for simulation and formal runs. Synthesis
// defines SYNTHESIS, which removes them.
`ifndef SYNTHESIS
  `define TMU_ASSERT(name, prop, clk, rst_n) \
    name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
      else $error("%m: assertion %s failed", `"name`");

  `define TMU_COVER(name, prop, clk, rst_n) \
    name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

  `define TMU_ASSERT_INIT(name, prop) \
    initial begin : name \
      assert (prop) else $error("%m: assertion %s failed", `"name`"); \
    end
`else
  `define TMU_ASSERT(name, prop, clk, rst_n)
  `define TMU_COVER(name, prop, clk, rst_n)
  `define TMU_ASSERT_INIT(name, prop)
`endif

`endif
