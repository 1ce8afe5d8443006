// =============================================================================
// pmc_ddt_cluster.sv : di/dt predictor and response of one cluster
// =============================================================================

module pmc_ddt_cluster
  import pmc_pkg::HintW;
  import pmc_pkg::HintSumW;
  import pmc_pkg::WindowW;
  import pmc_pkg::DdtDepth;
  import pmc_pkg::DdtStepW;
  import pmc_pkg::EventCountW;
  import pmc_pkg::SkipW;
  import pmc_pkg::ThrottleW;
  import pmc_pkg::cycles_t;
  import pmc_pkg::hint_t;
  import pmc_pkg::hint_sum_t;
  import pmc_pkg::skip_t;
  import pmc_pkg::throttle_t;
  import pmc_pkg::ddt_cluster_t;
  import pmc_pkg::ddt_state_e;
  import pmc_pkg::DdtIdle;
  import pmc_pkg::DdtHold;
  import pmc_pkg::DdtRelease;
  import pmc_reg_pkg::DdtWindowMin;
  import pmc_reg_pkg::DdtWindowMax;
  import pmc_reg_pkg::DdtRiseMin;
  import pmc_reg_pkg::DdtRiseMax;
#(
    parameter int unsigned CoresPerCluster = pmc_pkg::CoresPerCluster
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [CoresPerCluster-1:0][HintW-1:0] hint_i,
    input ddt_cluster_t                                  cfg_i,
    input logic                                          emergency_now_i,
    input logic                                          clear_i,

    output logic       [    SkipW-1:0] pre_skip_o,
    output logic       [ThrottleW-1:0] pre_throttle_o,
    output ddt_state_e                 state_o,
    output logic       [    SkipW-1:0] level_skip_o,
    output logic       [ThrottleW-1:0] level_throttle_o,
    output logic       [EventCountW-1:0] events_o,
    output hint_t      [CoresPerCluster-1:0] hint_o
);

  `include "pmc_assert.svh"

  localparam int unsigned DelayIdxW = $clog2(DdtDepth);
  localparam int unsigned HintMax   = (1 << HintW) - 1;

  typedef logic [DdtStepW-1:0]    step_t;
  typedef logic [EventCountW-1:0] event_count_t;

  localparam step_t StepMax = '1;

  // ===========================================================================
  // Hint input flops and sum
  // ===========================================================================

  hint_t     [CoresPerCluster-1:0] hint_q;
  hint_sum_t                       hint_total;
  hint_sum_t                       sum_q;
  hint_sum_t [       DdtDepth-1:0] delay_q;

  always_comb begin
    hint_total = '0;
    for (int k = 0; k < CoresPerCluster; k++) begin
      hint_total = hint_total + HintSumW'(hint_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_q  <= '0;
      sum_q   <= '0;
      delay_q <= '0;
    end else begin
      hint_q  <= hint_i;
      sum_q   <= hint_total;
      delay_q <= {delay_q[DdtDepth-2:0], sum_q};
    end
  end

  // the input flops also feed the LDO boost
  assign hint_o = hint_q;

  // ===========================================================================
  // Rise detection
  // ===========================================================================

  logic [DelayIdxW-1:0] delay_index;
  hint_sum_t            older;
  logic [ HintSumW:0]   older_plus_rise;
  logic                 rise_met;
  logic                 level_met;
  logic                 event_d;
  logic                 event_q;
  logic                 event_in_force;

  // WINDOW is 1 to 8 because the register block refuses other values, and
  // delay_q[0] holds the sum of one cycle earlier.
  assign delay_index     = DelayIdxW'(cfg_i.window - WindowW'(1));
  assign older           = delay_q[delay_index];
  assign older_plus_rise = {1'b0, older} + {1'b0, cfg_i.rise};
  assign rise_met        = {1'b0, sum_q} >= older_plus_rise;
  assign level_met       = sum_q >= cfg_i.level;
  assign event_d         = cfg_i.enable && rise_met && level_met;
  assign event_in_force  = event_q && cfg_i.enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= 1'b0;
    end else begin
      event_q <= event_d;
    end
  end

  // ===========================================================================
  // Response state
  // ===========================================================================

  ddt_state_e state_d;
  ddt_state_e state_q;
  cycles_t    timer_d;
  cycles_t    timer_q;
  step_t      step_d;
  step_t      step_q;
  step_t      step_level;
  skip_t      state_skip;
  throttle_t  state_throttle;
  logic       timer_expired;
  step_t      stepped;

  assign timer_expired = timer_q <= cycles_t'(1);
  assign stepped       = (step_q == StepMax) ? StepMax : step_q + step_t'(1);

  always_comb begin
    state_d    = state_q;
    timer_d    = timer_q;
    step_d     = step_q;
    step_level = step_q;

    if (!cfg_i.enable) begin
      state_d = DdtIdle;
      timer_d = '0;
      step_d  = '0;
    end else if (event_in_force) begin
      state_d = DdtHold;
      timer_d = cfg_i.hold;
      step_d  = '0;
    end else begin
      unique case (state_q)
        DdtHold: begin
          if (timer_expired) begin
            state_d = DdtRelease;
            timer_d = cfg_i.dwell;
          end else begin
            timer_d = timer_q - cycles_t'(1);
          end
        end
        DdtRelease: begin
          if (!timer_expired) begin
            timer_d = timer_q - cycles_t'(1);
          end else if (!emergency_now_i) begin
            // the step waits while a code is at emergency
            step_level = stepped;
            if (cfg_i.skip <= stepped && {1'b0, cfg_i.throttle} <= stepped) begin
              state_d = DdtIdle;
              timer_d = '0;
              step_d  = '0;
            end else begin
              step_d  = stepped;
              timer_d = cfg_i.dwell;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Levels of the state alone, without an event. A move to idle has
  // SKIP <= n and THROTTLE <= n, so both come out zero.
  always_comb begin
    state_skip     = '0;
    state_throttle = '0;
    if (cfg_i.enable && state_q == DdtHold) begin
      state_skip     = cfg_i.skip;
      state_throttle = cfg_i.throttle;
    end else if (cfg_i.enable && state_q == DdtRelease) begin
      if (cfg_i.skip > step_level) begin
        state_skip = cfg_i.skip - step_level;
      end
      if ({1'b0, cfg_i.throttle} > step_level) begin
        state_throttle = throttle_t'({1'b0, cfg_i.throttle} - step_level);
      end
    end
  end

  // ===========================================================================
  // Levels and emergency hold
  // ===========================================================================

  skip_t     skip_q;
  throttle_t throttle_q;
  skip_t     event_skip;
  throttle_t event_throttle;
  skip_t     quiet_skip;
  throttle_t quiet_throttle;
  skip_t     skip_d;
  throttle_t throttle_d;

  // The hold is applied to both candidates ahead of the event select, so the
  // event register reaches the merge in pmc_drp through a single mux.
  assign event_skip     = (emergency_now_i && cfg_i.skip < skip_q) ? skip_q : cfg_i.skip;
  assign event_throttle = (emergency_now_i && cfg_i.throttle < throttle_q) ? throttle_q :
                          cfg_i.throttle;
  assign quiet_skip     = (emergency_now_i && state_skip < skip_q) ? skip_q : state_skip;
  assign quiet_throttle = (emergency_now_i && state_throttle < throttle_q) ? throttle_q :
                          state_throttle;

  assign skip_d         = event_in_force ? event_skip : quiet_skip;
  assign throttle_d     = event_in_force ? event_throttle : quiet_throttle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= DdtIdle;
      timer_q    <= '0;
      step_q     <= '0;
      skip_q     <= '0;
      throttle_q <= '0;
    end else begin
      state_q    <= state_d;
      timer_q    <= timer_d;
      step_q     <= step_d;
      skip_q     <= skip_d;
      throttle_q <= throttle_d;
    end
  end

  // ===========================================================================
  // Event counter
  // ===========================================================================

  event_count_t events_d;
  event_count_t events_q;

  always_comb begin
    if (clear_i) begin
      events_d = event_count_t'(event_in_force);
    end else if (event_in_force && events_q != '1) begin
      events_d = events_q + event_count_t'(1);
    end else begin
      events_d = events_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign pre_skip_o       = skip_d;
  assign pre_throttle_o   = throttle_d;
  assign state_o          = state_q;
  assign level_skip_o     = skip_q;
  assign level_throttle_o = throttle_q;
  assign events_o         = events_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT_INIT(SumFits, CoresPerCluster * HintMax < (1 << HintSumW))
  `PMC_ASSERT_INIT(StepMatchesSkip, DdtStepW == SkipW)

  `PMC_ASSERT(WindowInRange, cfg_i.window >= WindowW'(DdtWindowMin) &&
                             cfg_i.window <= WindowW'(DdtWindowMax) &&
                             cfg_i.rise >= HintSumW'(DdtRiseMin) &&
                             cfg_i.rise <= HintSumW'(DdtRiseMax))
  `PMC_ASSERT(StateLegal, state_q inside {DdtIdle, DdtHold, DdtRelease})
  `PMC_ASSERT(IdleQuiet, state_q != DdtIdle || (timer_q == '0 && step_q == '0))
  `PMC_ASSERT(HoldStepZero, state_q != DdtHold || step_q == '0)
  `PMC_ASSERT(SumInRange, sum_q <= HintSumW'(CoresPerCluster * HintMax))
  `PMC_ASSERT(DisabledIdle, cfg_i.enable || state_d == DdtIdle)

  // single-expression forms of the level rules, kept in formal builds
  `PMC_ASSERT(EventLevels, !event_in_force || (skip_d >= cfg_i.skip && throttle_d >= cfg_i.throttle))
  `PMC_ASSERT(HoldLevels, state_d != DdtHold || (skip_d >= cfg_i.skip && throttle_d >= cfg_i.throttle))
  `PMC_ASSERT(LevelsHoldInEmergency, !emergency_now_i || (skip_d >= skip_q && throttle_d >= throttle_q))
  `PMC_ASSERT(QuietWhenDisabled, cfg_i.enable || emergency_now_i || (skip_d == '0 && throttle_d == '0))

  // concurrent forms
  `PMC_ASSERT_SEQ(SumOfHints, sum_q == $past(hint_total))
  `PMC_ASSERT_SEQ(ThreeEdges, $past(event_d) && cfg_i.enable |=> skip_q >= $past(cfg_i.skip) &&
                              throttle_q >= $past(cfg_i.throttle))
  `PMC_ASSERT_SEQ(NoFallInEmergency, emergency_now_i |=> skip_q >= $past(skip_q) &&
                                     throttle_q >= $past(throttle_q))
  `PMC_ASSERT_SEQ(HoldAtLeastProgrammed, state_q == DdtHold |-> skip_q >= $past(cfg_i.skip) &&
                                         throttle_q >= $past(cfg_i.throttle))
  `PMC_ASSERT_SEQ(CountsEvents, event_in_force && !clear_i && events_q != '1 |=>
                                events_q == $past(events_q) + 1)
  `PMC_ASSERT_SEQ(ClearCountsAfter, clear_i |=> events_q == event_count_t'($past(event_in_force)))

endmodule
