// =============================================================================
// pmc_lim_pkg.sv : limiter widths, stages and loop types
// =============================================================================

package pmc_lim_pkg;

  import pmc_pkg::BudgetW;
  import pmc_pkg::FracW;

  // ===========================================================================
  // Averages
  // ===========================================================================

  // accumulator U16.48 W, input package power U16.40 W
  localparam int unsigned AccW = 64;
  localparam int unsigned AccInShift = 8;
  localparam int unsigned AccAvgShift = 41;
  localparam int unsigned AlphaPartW = 16;
  localparam int unsigned AlphaParts = AccW / AlphaPartW;
  localparam int unsigned AlphaProdW = AccW + AlphaPartW;

  // loop copies of the averages and of the latest power, U9.17 W
  localparam int unsigned LoopAvgW = 26;
  localparam int unsigned LoopAvgShift = 31;
  localparam int unsigned LoopPowerShift = 23;

  typedef logic [AccW-1:0] acc_t;
  typedef logic [LoopAvgW-1:0] loop_avg_t;

  // ===========================================================================
  // PL2 forecast
  // ===========================================================================

  localparam int unsigned LeadFracW = 20;
  localparam int unsigned LeadDiffW = LoopAvgW + 1;
  localparam int unsigned LeadSplit = 14;
  localparam int unsigned LeadProdW = LeadFracW + LeadDiffW;

  typedef logic signed [LeadDiffW-1:0] lead_diff_t;
  typedef logic signed [LeadProdW-1:0] lead_prod_t;

  // ===========================================================================
  // Current
  // ===========================================================================

  // power[d] >> 24 is U12.16, times 1/V U2.14, summed to U18.30
  localparam int unsigned CurrentPowerShift = 24;
  localparam int unsigned CurrentPowerW = 28;
  localparam int unsigned CurrentProdW = 44;
  localparam int unsigned CurrentSumW = 48;
  localparam int unsigned CurrentOutShift = 24;

  // ===========================================================================
  // Loops
  // ===========================================================================

  localparam int unsigned NumLoops = 4;
  localparam int unsigned LoopPl1 = 0;
  localparam int unsigned LoopPl2 = 1;
  localparam int unsigned LoopCurrent = 2;
  localparam int unsigned LoopThermal = 3;

  // power errors in 2^-17 W, current and thermal scaled up to 8 W per unit
  localparam int unsigned ErrorW = 28;
  localparam int unsigned PowerErrShift = 10;
  localparam int unsigned CurrentErrShift = 4;
  localparam int unsigned ThermalErrShift = 7;

  // budgets inside the loops carry 16 more fraction bits
  localparam int unsigned FineExtraW = 16;
  localparam int unsigned FineW = BudgetW + FineExtraW;
  localparam int unsigned GainSplit = 14;
  localparam int unsigned GainPartW = FracW + GainSplit + 1;
  localparam int unsigned GainProdW = ErrorW + FracW + 1;
  localparam int unsigned LoopSumW = GainProdW + 2;

  typedef logic signed [ErrorW-1:0] error_t;
  typedef logic signed [GainPartW-1:0] gain_part_t;
  typedef logic [FineW-1:0] fine_t;
  typedef logic signed [GainProdW-1:0] gain_prod_t;
  typedef logic signed [LoopSumW-1:0] loop_sum_t;

  // ===========================================================================
  // Run schedule, cycles after the estimate
  // ===========================================================================

  localparam int unsigned StageCurrentDone = 12;
  localparam int unsigned StageForecast = 7;
  localparam int unsigned StageError = 12;
  localparam int unsigned StageSelect = 18;
  localparam int unsigned StageIssue = 19;
  localparam int unsigned StageTrack = 20;
  localparam int unsigned RunStages = 20;

endpackage
