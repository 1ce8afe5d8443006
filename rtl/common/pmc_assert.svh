// =============================================================================
// pmc_assert.svh : assertion macros for every PMC module
// =============================================================================

`ifndef PMC_ASSERT_SVH
`define PMC_ASSERT_SVH

// Every macro carries its own terminator, so a use takes no trailing
// semicolon. PMC_ASSERT_SEQ takes temporal properties (|->, |=>, ##) and is
// left out of formal builds, because Yosys proves immediate assertions only.
// FORMAL is tested first because read_slang always defines SYNTHESIS.

`ifdef FORMAL

// ---- Formal (immediate forms for Yosys) ------------------------------------

`define PMC_ASSERT_CLK(name, prop, clk, rst_n) \
  always @(posedge clk) begin \
    if (rst_n) begin \
      name: assert (prop); \
    end \
  end
`define PMC_ASSERT(name, prop) `PMC_ASSERT_CLK(name, prop, clk_i, rst_ni)
`define PMC_ASSERT_SEQ_CLK(name, prop, clk, rst_n)
`define PMC_ASSERT_SEQ(name, prop)
`define PMC_ASSUME_CLK(name, prop, clk, rst_n) \
  always @(posedge clk) begin \
    if (rst_n) begin \
      name: assume (prop); \
    end \
  end
`define PMC_ASSUME(name, prop) `PMC_ASSUME_CLK(name, prop, clk_i, rst_ni)
`define PMC_COVER_CLK(name, prop, clk, rst_n) \
  always @(posedge clk) begin \
    if (rst_n) begin \
      name: cover (prop); \
    end \
  end
`define PMC_COVER(name, prop) `PMC_COVER_CLK(name, prop, clk_i, rst_ni)
`define PMC_ASSERT_KNOWN(name, sig)
`define PMC_ASSERT_INIT(name, expr) \
  initial begin \
    name: assert (expr); \
  end

`elsif SYNTHESIS

// ---- Synthesis and elaboration ---------------------------------------------

`define PMC_ASSERT_CLK(name, prop, clk, rst_n)
`define PMC_ASSERT(name, prop)
`define PMC_ASSERT_SEQ_CLK(name, prop, clk, rst_n)
`define PMC_ASSERT_SEQ(name, prop)
`define PMC_ASSUME_CLK(name, prop, clk, rst_n)
`define PMC_ASSUME(name, prop)
`define PMC_COVER_CLK(name, prop, clk, rst_n)
`define PMC_COVER(name, prop)
`define PMC_ASSERT_KNOWN(name, sig)
`define PMC_ASSERT_INIT(name, expr)

`else

// ---- Simulation -------------------------------------------------------------

// With a random initial state the first evaluation can see a clock edge
// before the testbench drives the reset, so checks start after time zero.
`define PMC_CHECKS_OFF(rst_n) (!(rst_n) || $time == 0)

`define PMC_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (`PMC_CHECKS_OFF(rst_n)) (prop)) \
  else $error("%m: assertion %s failed", `"name`");
`define PMC_ASSERT(name, prop) `PMC_ASSERT_CLK(name, prop, clk_i, rst_ni)
`define PMC_ASSERT_SEQ_CLK(name, prop, clk, rst_n) \
  `PMC_ASSERT_CLK(name, prop, clk, rst_n)
`define PMC_ASSERT_SEQ(name, prop) `PMC_ASSERT_CLK(name, prop, clk_i, rst_ni)
`define PMC_ASSUME_CLK(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (`PMC_CHECKS_OFF(rst_n)) (prop)) \
  else $error("%m: assumption %s failed", `"name`");
`define PMC_ASSUME(name, prop) `PMC_ASSUME_CLK(name, prop, clk_i, rst_ni)
`define PMC_COVER_CLK(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (`PMC_CHECKS_OFF(rst_n)) (prop));
`define PMC_COVER(name, prop) `PMC_COVER_CLK(name, prop, clk_i, rst_ni)
`define PMC_ASSERT_KNOWN(name, sig) \
  `PMC_ASSERT_CLK(name, !$isunknown(sig), clk_i, rst_ni)
`define PMC_ASSERT_INIT(name, expr) \
  initial begin \
    name: assert (expr) \
    else $error("%m: parameter check %s failed", `"name`"); \
  end

`endif

`endif  // PMC_ASSERT_SVH
