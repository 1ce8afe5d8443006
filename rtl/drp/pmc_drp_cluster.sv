// =============================================================================
// pmc_drp_cluster.sv : droop state machine of one cluster
// =============================================================================

module pmc_drp_cluster
  import pmc_pkg::SkipW;
  import pmc_pkg::ThrottleW;
  import pmc_pkg::cfg_drp_t;
  import pmc_pkg::cycles_t;
  import pmc_pkg::skip_t;
  import pmc_pkg::throttle_t;
  import pmc_pkg::droop_state_e;
  import pmc_pkg::DroopIdle;
  import pmc_pkg::DroopHold;
  import pmc_pkg::DroopRelease;
#(
    parameter int unsigned CoresPerCluster = pmc_pkg::CoresPerCluster
) (
    input logic clk_i,
    input logic rst_ni,

    input cfg_drp_t                       cfg_i,
    input logic                           emergency_i,
    input logic                           emergency_now_i,
    input logic     [CoresPerCluster-1:0] warning_i,
    input logic                           div_failed_i,
    input skip_t                          pre_skip_i,
    input throttle_t                      pre_throttle_i,
    input skip_t                          pre_skip_in_force_i,

    output logic         [          SkipW-1:0]                skip_o,
    output logic         [CoresPerCluster-1:0][ThrottleW-1:0] throttle_o,
    output droop_state_e                                      state_o,
    output logic                                              leave_idle_o
);

  `include "pmc_assert.svh"

  localparam skip_t     SkipMax     = skip_t'(15);
  localparam throttle_t ThrottleMax = throttle_t'(7);

  // ===========================================================================
  // State
  // ===========================================================================

  droop_state_e                       state_d;
  droop_state_e                       state_q;
  skip_t                              level_d;
  skip_t                              level_q;
  skip_t                              peak_d;
  skip_t                              peak_q;
  cycles_t                            timer_d;
  cycles_t                            timer_q;
  throttle_t                          eased_d;
  throttle_t                          eased_q;
  skip_t                              skip_d;
  skip_t                              skip_q;
  throttle_t    [CoresPerCluster-1:0] throttle_d;
  throttle_t    [CoresPerCluster-1:0] throttle_q;

  logic                               timer_expired;
  logic         [            SkipW:0] escalated;
  skip_t                              base;
  skip_t                              stepped;
  skip_t                              candidate;
  skip_t                              merged;
  skip_t                              own_load;
  skip_t                              loaded;
  logic         [        ThrottleW:0] eased_sum;
  throttle_t                          raised;
  logic                               last_step;
  throttle_t                          droop_throttle;
  throttle_t    [CoresPerCluster-1:0] own_throttle;
  throttle_t    [CoresPerCluster-1:0] merged_throttle;

  assign timer_expired = timer_q <= cycles_t'(1);
  assign escalated     = {1'b0, peak_q} + {1'b0, cfg_i.escalate_step};
  assign stepped       = (level_q > cfg_i.release_step) ? level_q - cfg_i.release_step : '0;

  // throttle step, and the last step once the level is at zero
  assign eased_sum     = {1'b0, eased_q} + {1'b0, cfg_i.throttle_step};
  assign raised        = eased_sum[ThrottleW] ? ThrottleMax : eased_sum[ThrottleW-1:0];
  assign last_step     = (stepped == '0) &&
                         ((cfg_i.throttle_step == '0) || (raised >= cfg_i.emergency_throttle));

  // emergency load
  assign base          = (state_q != DroopRelease) ? level_q :
                         escalated[SkipW] ? SkipMax : escalated[SkipW-1:0];
  assign own_load      = (base > cfg_i.emergency_level) ? base : cfg_i.emergency_level;
  assign loaded        = (pre_skip_in_force_i > own_load) ? pre_skip_in_force_i : own_load;

  // ===========================================================================
  // Next state
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    level_d = level_q;
    peak_d  = peak_q;
    timer_d = timer_q;
    eased_d = eased_q;

    if (emergency_i) begin
      // Load from the pre-skip in force, not from the merged ratio. The
      // merged ratio carries the fallback ratio, which release 1.0 never
      // loaded into the level.
      level_d = loaded;
      peak_d  = level_d;
      eased_d = '0;
      timer_d = cfg_i.hold;
      state_d = DroopHold;
    end else begin
      unique case (state_q)
        DroopHold: begin
          if (timer_expired) begin
            state_d = DroopRelease;
            timer_d = cfg_i.dwell;
          end else begin
            timer_d = timer_q - cycles_t'(1);
          end
        end
        DroopRelease: begin
          if (!timer_expired) begin
            timer_d = timer_q - cycles_t'(1);
          end else if (!emergency_now_i) begin
            // step-down, blocked above while a code is at emergency
            level_d = stepped;
            eased_d = raised;
            if (last_step) begin
              state_d = DroopIdle;
              peak_d  = '0;
              eased_d = '0;
              timer_d = '0;
            end else begin
              timer_d = cfg_i.dwell;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Skip ratio and throttles
  // ===========================================================================

  always_comb begin
    candidate = level_d;
    if (div_failed_i && (cfg_i.fallback > candidate)) begin
      candidate = cfg_i.fallback;
    end

    merged = (pre_skip_i > candidate) ? pre_skip_i : candidate;

    // A fallback that ends while a code is at emergency must not lower the
    // ratio in that cycle.
    skip_d = (emergency_now_i && (merged < skip_q)) ? skip_q : merged;

    droop_throttle = '0;
    if ((state_d != DroopIdle) && (cfg_i.emergency_throttle > eased_d)) begin
      droop_throttle = cfg_i.emergency_throttle - eased_d;
    end

    // Hold each core's throttle while a code is at emergency, as the skip
    // ratio is, so that a lower register write or a warning that ends
    // cannot lower it in that cycle.
    for (int k = 0; k < CoresPerCluster; k++) begin
      own_throttle[k] = droop_throttle;
      if (warning_i[k] && (cfg_i.warning_throttle > own_throttle[k])) begin
        own_throttle[k] = cfg_i.warning_throttle;
      end

      merged_throttle[k] = (pre_throttle_i > own_throttle[k]) ? pre_throttle_i : own_throttle[k];

      throttle_d[k] = (emergency_now_i && (merged_throttle[k] < throttle_q[k])) ? throttle_q[k] :
                      merged_throttle[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= DroopIdle;
      level_q    <= '0;
      peak_q     <= '0;
      timer_q    <= '0;
      eased_q    <= '0;
      skip_q     <= '0;
      throttle_q <= '0;
    end else begin
      state_q    <= state_d;
      level_q    <= level_d;
      peak_q     <= peak_d;
      timer_q    <= timer_d;
      eased_q    <= eased_d;
      skip_q     <= skip_d;
      throttle_q <= throttle_d;
    end
  end

  assign skip_o       = skip_q;
  assign throttle_o   = throttle_q;
  assign state_o      = state_q;
  assign leave_idle_o = (state_q == DroopIdle) && (state_d != DroopIdle);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT(StateLegal, state_q inside {DroopIdle, DroopHold, DroopRelease})
  `PMC_ASSERT(IdleLevelZero, (state_q != DroopIdle) || (level_q == '0 && peak_q == '0))
  `PMC_ASSERT(LevelBelowPeak, level_q <= peak_q)
  `PMC_ASSERT_SEQ(SkipHoldsInEmergency, emergency_now_i |=> skip_q >= $past(skip_q))
  `PMC_ASSERT_SEQ(FlagSetsLevel, emergency_i |=> skip_q >= $past(cfg_i.emergency_level))
  `PMC_ASSERT_SEQ(DroopPathTwoEdges, emergency_now_i |-> ##2 (skip_q >= $past
                                     (cfg_i.emergency_level)))

  // predictor merge, one edge from the event register to the outputs
  `PMC_ASSERT(MergeCoversPreSkip, skip_d >= pre_skip_i)
  `PMC_ASSERT_SEQ(PredictOneEdge, 1'b1 |=> skip_q >= $past(pre_skip_i))

  for (genvar k = 0; k < CoresPerCluster; k++) begin : g_merge_check
    `PMC_ASSERT(MergeCoversPreThrottle, throttle_d[k] >= pre_throttle_i)
    `PMC_ASSERT_SEQ(PredictThrottleOneEdge, 1'b1 |=> throttle_q[k] >= $past(pre_throttle_i))
  end
  `PMC_ASSERT(LevelCoversRatio, !emergency_i || level_d >= pre_skip_in_force_i)

  // merged outputs never below the own levels
  `PMC_ASSERT(MergeCoversOwnSkip, skip_d >= candidate)

  for (genvar k = 0; k < CoresPerCluster; k++) begin : g_own_check
    `PMC_ASSERT(MergeCoversOwnThrottle,
                throttle_d[k] >= droop_throttle &&
                (!warning_i[k] || throttle_d[k] >= cfg_i.warning_throttle))
  end

  // throttle release
  for (genvar k = 0; k < CoresPerCluster; k++) begin : g_throttle_check
    `PMC_ASSERT(ThrottleHoldsOnCompare, !emergency_now_i || throttle_d[k] >= throttle_q[k])
    `PMC_ASSERT_SEQ(ThrottleHoldsInEmergency,
                    emergency_now_i |=> throttle_q[k] >= $past(throttle_q[k]))
  end
  `PMC_ASSERT(EasedRisesOnStep,
              eased_d <= eased_q ||
              (state_q == DroopRelease && timer_expired && !emergency_now_i && !emergency_i))
  `PMC_ASSERT(IdleEasedZero, (state_q != DroopIdle) || (eased_q == '0))
  `PMC_ASSERT(HoldEasedZero, (state_q != DroopHold) || (eased_q == '0))

endmodule
