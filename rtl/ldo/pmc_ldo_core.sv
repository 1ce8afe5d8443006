// =============================================================================
// pmc_ldo_core.sv : fast loop and core trim of one LDO
// =============================================================================

module pmc_ldo_core
  import pmc_pkg::MonitorsPerCore;
  import pmc_pkg::LegW;
  import pmc_pkg::VidW;
  import pmc_pkg::HoldoffW;
  import pmc_pkg::LdoCoarseW;
  import pmc_pkg::HintW;
  import pmc_pkg::BoostWindowW;
  import pmc_pkg::BoostHoldW;
  import pmc_pkg::LdoNearSteps;
  import pmc_pkg::LdoFarSteps;
  import pmc_pkg::hint_t;
  import pmc_pkg::mon_code_t;
  import pmc_pkg::vid_t;
  import pmc_pkg::ldo_cmp_t;
  import pmc_pkg::legs_t;
  import pmc_pkg::ldo_trim_t;
  import pmc_pkg::ldo_mode_e;
  import pmc_pkg::LdoBypass;
  import pmc_pkg::LdoRegulate;
  import pmc_pkg::LdoRamp;
#(
    localparam int unsigned StepW      = LdoCoarseW + 1,
    localparam int unsigned SumW       = LegW + 2,
    localparam int unsigned BoostDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // settings, the loop ones from the cluster's window copy
    input logic                       selected_i,
    input ldo_trim_t                  limit_i,
    input mon_code_t                  lower_i,
    input mon_code_t                  upper_i,
    input logic      [LdoCoarseW-1:0] coarse_i,
    input legs_t                      ramp_i,
    input legs_t                      floor_i,
    input logic      [  HoldoffW-1:0] holdoff_i,

    // boost settings, used as presented
    input logic                    boost_enable_i,
    input logic [BoostWindowW-1:0] boost_window_i,
    input hint_t                   boost_threshold_i,
    input logic [  BoostHoldW-1:0] boost_hold_i,

    input ldo_cmp_t                        cmp_i,
    input hint_t                           hint_i,
    input mon_code_t                       core_min_i,
    input logic      [MonitorsPerCore-1:0] warning_i,
    input logic                            emergency_now_i,
    input logic                            window_restart_i,
    input logic                            window_take_i,
    input logic                            window_last_i,
    input logic                            rail_lowered_i,
    input vid_t                            rail_low_i,
    input vid_t                            rail_fall_i,
    input vid_t                            rail_top_i,
    input logic                            hold_i,
    input logic                            fault_clear_i,

    output legs_t     count_o,
    output vid_t      vref_o,
    output vid_t      charge_o,
    output ldo_mode_e mode_o,
    output ldo_trim_t trim_o,
    output logic      fault_o,
    output logic      regulating_o,
    output logic      bypass_next_o,
    output logic      transfer_ok_o,

    // events of this cycle for the cluster counts
    output logic lowered_o,
    output logic raised_o,
    output logic backoff_o,
    output logic dropout_o,
    output logic boost_o,
    output logic fault_set_o
);

  `include "pmc_assert.svh"

  typedef logic [HoldoffW-1:0]     holdoff_t;
  typedef logic [BoostHoldW-1:0]   boost_hold_t;
  typedef logic signed [StepW-1:0] step_t;
  typedef logic signed [ SumW-1:0] sum_t;
  typedef logic signed [VidW+1:0]  level_t;

  localparam legs_t     LegsMax = '1;
  localparam mon_code_t CodeMax = '1;

  // comparator codes, bit i set above comparator i
  localparam ldo_cmp_t CmpFarBelow = 4'b0000;
  localparam ldo_cmp_t CmpBelow    = 4'b0001;
  localparam ldo_cmp_t CmpInBand   = 4'b0011;
  localparam ldo_cmp_t CmpAbove    = 4'b0111;
  localparam ldo_cmp_t CmpFarAbove = 4'b1111;

  // ===========================================================================
  // Input flops and flags
  // ===========================================================================

  ldo_cmp_t  cmp_q;
  mon_code_t code_q;
  logic      warned_q;
  logic      fault_q;
  logic      warning;
  logic      warning_edge;
  logic      emergency;
  logic      enabled;
  logic      thermometer;
  logic      bad;
  logic      zero;

  assign warning      = |warning_i;
  assign warning_edge = warning && !warned_q;
  assign emergency    = emergency_now_i;
  assign enabled      = selected_i && !fault_q;
  assign thermometer  = cmp_q inside {CmpFarBelow, CmpBelow, CmpInBand, CmpAbove, CmpFarAbove};
  assign bad          = selected_i && !thermometer;
  assign zero         = !enabled || hold_i || emergency || warning_edge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q    <= CmpInBand;
      code_q   <= CodeMax;
      warned_q <= 1'b0;
    end else begin
      cmp_q    <= cmp_i;
      code_q   <= core_min_i;
      warned_q <= warning;
    end
  end

  // set wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else if (bad) begin
      fault_q <= 1'b1;
    end else if (fault_clear_i) begin
      fault_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Window minimum
  // ===========================================================================

  mon_code_t minimum_d;
  mon_code_t minimum_q;
  mon_code_t window_minimum;
  logic      above_upper;
  logic      below_lower;

  assign window_minimum = (code_q < minimum_q) ? code_q : minimum_q;

  // both compares run beside the minimum rather than behind it
  assign above_upper = (minimum_q > upper_i) && (code_q > upper_i);
  assign below_lower = (minimum_q < lower_i) || (code_q < lower_i);

  always_comb begin
    minimum_d = minimum_q;
    if (window_restart_i) begin
      minimum_d = CodeMax;
    end else if (window_take_i) begin
      minimum_d = window_minimum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      minimum_q <= CodeMax;
    end else begin
      minimum_q <= minimum_d;
    end
  end

  // ===========================================================================
  // Core trim and hold-off
  // ===========================================================================

  ldo_mode_e mode_q;
  ldo_trim_t trim_d;
  ldo_trim_t trim_q;
  holdoff_t  holdoff_d;
  holdoff_t  holdoff_q;
  vid_t      vref_d;
  vid_t      vref_q;
  logic      rise_ready;
  logic      fall_ready;
  logic      rise;
  logic      fall;
  logic      trim_kept;

  assign rise_ready = above_upper && (trim_q < limit_i) && (rail_low_i > vid_t'(trim_q)) &&
                      (holdoff_q == '0) && (mode_q != LdoRamp);
  assign fall_ready = below_lower && (trim_q != '0);
  assign rise       = window_last_i && !rail_lowered_i && rise_ready;
  assign fall       = window_last_i && fall_ready;

  // A fall of R_low comes off u in the cycle it is seen, so the reference
  // registered below holds still while the rail moves down.
  typedef struct packed {
    logic      kept;
    ldo_trim_t trim;
    vid_t      vref;
  } outcome_t;

  // R - max(0, uw - d) is R itself unless u is kept, and then it equals the
  // higher of R and R_low of the cycle before less uw, which needs no
  // subtraction after the kept compare.
  function automatic outcome_t outcome(ldo_trim_t trim_in, vid_t fall_in, vid_t top_in,
                                       vid_t low_in);
    outcome_t result;
    result.kept = vid_t'(trim_in) > fall_in;
    result.trim = result.kept ? trim_in - ldo_trim_t'(fall_in) : '0;
    if (!result.kept) begin
      result.vref = low_in;
    end else if (top_in >= vid_t'(trim_in)) begin
      result.vref = top_in - vid_t'(trim_in);
    end else begin
      result.vref = '0;
    end
    return result;
  endfunction

  // The window flags of pmc_vtr arrive late in the cycle, so the outcome of
  // each window decision is formed ahead of them and they only pick one.
  outcome_t keep_outcome;
  outcome_t fall_outcome;
  outcome_t rise_outcome;
  outcome_t next_outcome;

  assign keep_outcome = outcome(trim_q, rail_fall_i, rail_top_i, rail_low_i);
  assign fall_outcome = outcome(trim_q - ldo_trim_t'(1), rail_fall_i, rail_top_i, rail_low_i);
  assign rise_outcome = outcome(trim_q + ldo_trim_t'(1), rail_fall_i, rail_top_i, rail_low_i);

  always_comb begin
    if (zero) begin
      next_outcome = '{kept: 1'b0, trim: '0, vref: rail_low_i};
    end else if (fall) begin
      next_outcome = fall_outcome;
    end else if (rise) begin
      next_outcome = rise_outcome;
    end else begin
      next_outcome = keep_outcome;
    end
  end

  assign trim_kept = next_outcome.kept;
  assign trim_d    = next_outcome.trim;
  assign vref_d    = next_outcome.vref;

  always_comb begin
    if (!enabled) begin
      holdoff_d = '0;
    end else if (emergency || warning_edge) begin
      holdoff_d = holdoff_i;
    end else if (window_last_i && holdoff_q != '0) begin
      holdoff_d = holdoff_q - holdoff_t'(1);
    end else begin
      holdoff_d = holdoff_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q    <= '0;
      holdoff_q <= '0;
      vref_q    <= '0;
    end else begin
      trim_q    <= trim_d;
      holdoff_q <= holdoff_d;
      vref_q    <= vref_d;
    end
  end

  // ===========================================================================
  // Boost
  // ===========================================================================

  hint_t [BoostDepth:1] past_q;
  hint_t                past;
  logic  [   HintW:0]   past_plus_threshold;
  logic                 boost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q <= '0;
    end else begin
      past_q <= {past_q[BoostDepth-1:1], hint_i};
    end
  end

  // WINDOW is 1 to 4 because the register block refuses other values
  always_comb begin
    unique case (boost_window_i)
      BoostWindowW'(1): past = past_q[1];
      BoostWindowW'(2): past = past_q[2];
      BoostWindowW'(3): past = past_q[3];
      default:          past = past_q[4];
    endcase
  end

  // the rise compared as hint >= past + THRESHOLD, so a fall never boosts
  assign past_plus_threshold = {1'b0, past} + {1'b0, boost_threshold_i};
  assign boost               = boost_enable_i && enabled && {1'b0, hint_i} >= past_plus_threshold;

  // ===========================================================================
  // Fast loop
  // ===========================================================================

  legs_t       count_d;
  legs_t       count_q;
  boost_hold_t hold_d;
  boost_hold_t hold_q;
  logic        held;
  legs_t       count_regulate;
  legs_t       count_ramp;
  ldo_mode_e   mode_d;
  logic        regulating_q;
  step_t       step;
  step_t       coarse;
  sum_t        regulate_sum;
  logic [LegW:0] ramp_sum;

  assign coarse = step_t'(coarse_i);

  // a code that is not a thermometer code counts as far below
  always_comb begin
    unique case (cmp_q)
      CmpBelow:    step = step_t'(1);
      CmpInBand:   step = '0;
      CmpAbove:    step = -step_t'(1);
      CmpFarAbove: step = -coarse;
      default:     step = coarse;
    endcase
  end

  // Both next counts are formed beside each other from the flops and picked
  // by the mode, so the trim decision only drives the final select.
  assign regulate_sum = sum_t'(count_q) + sum_t'(step);
  assign ramp_sum     = {1'b0, count_q} + {1'b0, ramp_i};

  always_comb begin
    if (regulate_sum > sum_t'(LegsMax)) begin
      count_regulate = LegsMax;
    end else if (regulate_sum < sum_t'(floor_i)) begin
      count_regulate = floor_i;
    end else begin
      count_regulate = legs_t'(regulate_sum);
    end
  end

  assign count_ramp = ramp_sum[LegW] ? LegsMax : ramp_sum[LegW-1:0];
  assign held       = boost || hold_q != '0;

  // a boost holds a regulating core at 255 and ends a ramp at once
  always_comb begin
    if (emergency) begin
      count_d = LegsMax;
      mode_d  = LdoBypass;
    end else if (mode_q == LdoBypass) begin
      count_d = LegsMax;
      mode_d  = trim_kept ? LdoRegulate : LdoBypass;
    end else if (mode_q == LdoRegulate && trim_kept) begin
      count_d = held ? LegsMax : count_regulate;
      mode_d  = LdoRegulate;
    end else if (boost) begin
      count_d = LegsMax;
      mode_d  = LdoBypass;
    end else begin
      count_d = count_ramp;
      mode_d  = (count_ramp == LegsMax) ? LdoBypass : LdoRamp;
    end
  end

  always_comb begin
    if (emergency || mode_d != LdoRegulate) begin
      hold_d = '0;
    end else if (boost) begin
      hold_d = boost_hold_i;
    end else if (hold_q != '0) begin
      hold_d = hold_q - boost_hold_t'(1);
    end else begin
      hold_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= LegsMax;
      mode_q       <= LdoBypass;
      regulating_q <= 1'b0;
      hold_q       <= '0;
    end else begin
      count_q      <= count_d;
      mode_q       <= mode_d;
      regulating_q <= mode_d == LdoRegulate;
      hold_q       <= hold_d;
    end
  end

  // ===========================================================================
  // Charged supply
  // ===========================================================================

  vid_t   charge_d;
  vid_t   charge_q;
  level_t zone_top;
  logic   at_rail;
  logic   dropout;

  assign dropout = (mode_q == LdoRegulate) && (count_q == LegsMax) &&
                   !(cmp_q inside {CmpInBand, CmpAbove, CmpFarAbove});

  // The band is charged at its middle, because a regulated supply spends
  // most cycles there and sits near the reference. Every other bounded zone
  // takes its upper edge, and far above and bad codes take R below.
  always_comb begin
    unique case (cmp_q)
      CmpFarBelow: zone_top = level_t'(vref_q) - level_t'(LdoFarSteps);
      CmpBelow:    zone_top = level_t'(vref_q) - level_t'(LdoNearSteps);
      CmpInBand:   zone_top = level_t'(vref_q);
      default:     zone_top = level_t'(vref_q) + level_t'(LdoFarSteps);
    endcase
  end

  assign at_rail = mode_q != LdoRegulate || held || dropout || !thermometer ||
                   cmp_q == CmpFarAbove || (count_q == floor_i && cmp_q == CmpAbove);

  always_comb begin
    if (at_rail || zone_top > level_t'(rail_low_i)) begin
      charge_d = rail_low_i;
    end else if (zone_top < 0) begin
      charge_d = '0;
    end else begin
      charge_d = vid_t'(zone_top);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q <= '0;
    end else begin
      charge_q <= charge_d;
    end
  end

  // ===========================================================================
  // Outputs and events
  // ===========================================================================

  assign count_o       = count_q;
  assign vref_o        = vref_q;
  assign charge_o      = charge_q;
  assign mode_o        = mode_q;
  assign trim_o        = trim_q;
  assign fault_o       = fault_q;
  assign regulating_o  = regulating_q;
  assign bypass_next_o = mode_d == LdoBypass;
  assign transfer_ok_o = (trim_q != '0) && !below_lower;

  assign lowered_o   = rise && !zero && !fall;
  assign raised_o    = fall && !zero;
  assign backoff_o   = enabled && (warning_edge || (emergency && mode_q != LdoBypass));
  assign dropout_o   = dropout;
  assign boost_o     = boost;
  assign fault_set_o = bad && (!fault_q || fault_clear_i);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT(ModeLegal, mode_q inside {LdoBypass, LdoRegulate, LdoRamp})
  `PMC_ASSERT(BypassAt255, mode_q != LdoBypass || count_q == LegsMax)
  `PMC_ASSERT(RegulateWithinFloor, (mode_q != LdoRegulate || trim_q != '0) &&
                                   (mode_d != LdoRegulate || count_d >= floor_i))
  `PMC_ASSERT(TrimWithinLimit, trim_d <= limit_i && (enabled || trim_d == '0))
  `PMC_ASSERT(ReferenceAboveZero, rail_low_i >= vid_t'(trim_d) &&
                                  vref_d == rail_low_i - vid_t'(trim_d))
  `PMC_ASSERT(RegulatingFlag, regulating_q == (mode_q == LdoRegulate))
  `PMC_ASSERT(HoldInRegulate, hold_q == '0 || mode_q == LdoRegulate)
  `PMC_ASSERT(ChargeAtMost, charge_d <= rail_low_i)

  // concurrent forms
  `PMC_ASSERT_SEQ(EmergencyTo255, emergency |=> count_q == LegsMax && mode_q == LdoBypass)
  `PMC_ASSERT_SEQ(CountStepsRegulate,
                  mode_q == LdoRegulate && mode_d == LdoRegulate |=>
                  count_q == $past(count_q) || count_q == $past(count_q) + legs_t'(1) ||
                  count_q == $past(count_q) - legs_t'(1) ||
                  count_q == $past(count_q) + legs_t'($past(coarse_i)) ||
                  count_q == $past(count_q) - legs_t'($past(coarse_i)) ||
                  count_q == $past(floor_i) || count_q == LegsMax)
  `PMC_ASSERT_SEQ(BoostTo255, boost && !emergency |=>
                  count_q == LegsMax && (mode_q != LdoRegulate || hold_q == $past(boost_hold_i)))
  `PMC_ASSERT_SEQ(HoldAt255, hold_q != '0 && !emergency && mode_d == LdoRegulate |=>
                  count_q == LegsMax && (hold_q == $past(hold_q) - boost_hold_t'(1) ||
                                         hold_q == $past(boost_hold_i)))
  `PMC_ASSERT_SEQ(CountStepsRamp,
                  mode_q != LdoBypass && !emergency && !boost && mode_d != LdoRegulate |=>
                  count_q == (({1'b0, $past(count_q)} + {1'b0, $past(ramp_i)} > 9'(LegsMax)) ?
                              LegsMax : $past(count_q) + $past(ramp_i)))
  `PMC_ASSERT_SEQ(NoFallWithRail, rail_fall_i != '0 && vid_t'(trim_q) >= rail_fall_i &&
                                  !lowered_o |=> vref_q >= $past(vref_q))

endmodule
