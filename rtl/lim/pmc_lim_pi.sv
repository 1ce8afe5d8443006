// =============================================================================
// pmc_lim_pi.sv : PI loop with clamped and tracking integrator
// =============================================================================

module pmc_lim_pi
  import pmc_pkg::*;
  import pmc_lim_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     clear_i,
    input fine_t    clear_value_i,
    input logic     start_i,
    input error_t   error_i,
    input pi_gain_t gain_i,
    input fine_t    low_i,
    input fine_t    high_i,
    input logic     track_i,
    input fine_t    budget_i,

    output fine_t proposal_o
);

  `include "pmc_assert.svh"

  function automatic gain_prod_t gain_product(input logic [FracW-1:0] frac, input error_t error);
    return $signed({1'b0, frac}) * gain_prod_t'(error);
  endfunction

  function automatic fine_t clamp(input loop_sum_t value, input fine_t low, input fine_t high);
    if (value < $signed(LoopSumW'(low))) return low;
    if (value > $signed(LoopSumW'(high))) return high;
    return fine_t'(value);
  endfunction

  logic        [2:0] stage_q;
  error_t            error_q;
  frac_shift_t       kp_q;
  frac_shift_t       ki_q;
  gain_prod_t        kp_prod_q;
  gain_prod_t        ki_prod_q;
  gain_prod_t        prop_q;
  gain_prod_t        delta_q;
  fine_t             integ_q;
  fine_t             integ_next_q;
  fine_t             proposal_q;

  // ===========================================================================
  // Loop arithmetic
  // ===========================================================================

  loop_sum_t         integ_sum;
  loop_sum_t         proposal_sum;
  loop_sum_t         track_level;
  fine_t             integ_tracked;

  assign integ_sum = $signed(LoopSumW'(integ_q)) + LoopSumW'(delta_q);
  assign proposal_sum = LoopSumW'(prop_q) + $signed(LoopSumW'(integ_next_q));

  // A loop above its own limit is pulled down to the issued budget
  assign track_level = $signed(LoopSumW'(budget_i)) - LoopSumW'(prop_q);
  assign integ_tracked = (error_q < 0 && track_level < $signed(
      LoopSumW'(integ_next_q)
  )) ? fine_t'(track_level) : integ_next_q;

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q      <= '0;
      error_q      <= '0;
      kp_q         <= '0;
      ki_q         <= '0;
      kp_prod_q    <= '0;
      ki_prod_q    <= '0;
      prop_q       <= '0;
      delta_q      <= '0;
      integ_q      <= '1;
      integ_next_q <= '0;
      proposal_q   <= '0;
    end else if (clear_i) begin
      stage_q <= '0;
      integ_q <= clear_value_i;
    end else begin
      stage_q <= {stage_q[1:0], start_i};

      // error and gains
      if (start_i) begin
        error_q <= error_i;
        kp_q    <= gain_i.kp;
        ki_q    <= gain_i.ki;
      end

      // products
      if (stage_q[0]) begin
        kp_prod_q <= gain_product(kp_q.frac, error_q);
        ki_prod_q <= gain_product(ki_q.frac, error_q);
      end

      // gain shifts
      if (stage_q[1]) begin
        prop_q  <= kp_prod_q >>> kp_q.shift;
        delta_q <= ki_prod_q >>> ki_q.shift;
      end

      // clamped integrator
      if (stage_q[2]) integ_next_q <= clamp(integ_sum, low_i, high_i);

      // proposed budget, one cycle after the integrator
      proposal_q <= clamp(proposal_sum, low_i, high_i);

      // tracking
      if (track_i) integ_q <= integ_tracked;
    end
  end

  assign proposal_o = proposal_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT(ClampBoundsOrdered, !stage_q[2] || low_i <= high_i)
  `PMC_ASSERT(TrackOnlyLowers, !track_i || integ_tracked <= integ_next_q)
  `PMC_ASSERT(TrackAboveBudget,
              !track_i || integ_tracked == integ_next_q || integ_tracked >= budget_i)

endmodule
