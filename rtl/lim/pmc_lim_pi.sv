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
    input error_t   prop_error_i,
    input pi_gain_t gain_i,
    input fine_t    low_i,
    input fine_t    high_i,
    input logic     bind_rule_i,
    input fine_t    limit_i,
    input logic     hold_i,
    input logic     track_i,
    input fine_t    budget_i,

    output fine_t proposal_o
);

  `include "pmc_assert.svh"

  // Each product is split at bit GainSplit of the error to keep the multipliers near 16 x 16
  function automatic gain_part_t low_part(input logic [FracW-1:0] frac,
                                          input logic [GainSplit-1:0] error_low);
    logic [GainPartW-2:0] product;
    product = (GainPartW - 1)'(frac) * (GainPartW - 1)'(error_low);
    return $signed({1'b0, product});
  endfunction

  function automatic gain_part_t high_part(input logic [FracW-1:0] frac,
                                           input logic signed [ErrorW-GainSplit-1:0] error_high);
    gain_part_t product;
    product = $signed({1'b0, frac}) * error_high;
    return product;
  endfunction

  function automatic gain_prod_t join_parts(input gain_part_t high, input gain_part_t low);
    return (GainProdW'(high) <<< GainSplit) + GainProdW'(low);
  endfunction

  function automatic fine_t clamp(input loop_sum_t value, input fine_t low, input fine_t high);
    if (value < $signed(LoopSumW'(low))) return low;
    if (value > $signed(LoopSumW'(high))) return high;
    return fine_t'(value);
  endfunction

  logic        [3:0] stage_q;
  error_t            error_q;
  error_t            prop_error_q;
  frac_shift_t       kp_q;
  frac_shift_t       ki_q;
  logic              bind_rule_q;
  fine_t             limit_q;
  logic              hold_q;
  gain_part_t        kp_low_q;
  gain_part_t        kp_high_q;
  gain_part_t        ki_low_q;
  gain_part_t        ki_high_q;
  gain_prod_t        kp_prod_q;
  gain_prod_t        ki_prod_q;
  gain_prod_t        prop_q;
  gain_prod_t        delta_q;
  logic              open_q;
  fine_t             integ_q;
  fine_t             integ_next_q;
  fine_t             proposal_q;

  // ===========================================================================
  // Loop arithmetic
  // ===========================================================================

  error_t            kp_error;
  loop_sum_t         integ_sum;
  loop_sum_t         proposal_sum;
  loop_sum_t         track_level;
  fine_t             integ_tracked;
  logic              negative;
  logic              binding;
  logic              hold;

  assign negative = error_q < 0;
  assign binding = bind_rule_q && negative && open_q;
  assign hold = hold_q && negative;

  // The tick that binds cuts through p on its own error, not the proportional one
  assign kp_error = (bind_rule_q && negative && integ_q >= high_i) ? error_q : prop_error_q;

  always_comb begin
    if (binding) integ_sum = $signed(LoopSumW'(limit_q));
    else if (hold) integ_sum = $signed(LoopSumW'(integ_q));
    else integ_sum = $signed(LoopSumW'(integ_q)) + LoopSumW'(delta_q);
  end

  assign proposal_sum = LoopSumW'(prop_q) + $signed(LoopSumW'(integ_next_q));

  // A loop above its own limit is pulled down to the issued budget
  assign track_level = $signed(LoopSumW'(budget_i)) - LoopSumW'(prop_q);
  assign integ_tracked = (negative && track_level < $signed(
      LoopSumW'(integ_next_q)
  )) ? fine_t'(track_level) : integ_next_q;

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q      <= '0;
      error_q      <= '0;
      prop_error_q <= '0;
      kp_q         <= '0;
      ki_q         <= '0;
      bind_rule_q       <= 1'b0;
      limit_q      <= '0;
      hold_q       <= 1'b0;
      kp_low_q     <= '0;
      kp_high_q    <= '0;
      ki_low_q     <= '0;
      ki_high_q    <= '0;
      kp_prod_q    <= '0;
      ki_prod_q    <= '0;
      prop_q       <= '0;
      delta_q      <= '0;
      open_q       <= 1'b0;
      integ_q      <= '1;
      integ_next_q <= '0;
      proposal_q   <= '0;
    end else if (clear_i) begin
      stage_q <= '0;
      integ_q <= clear_value_i;
    end else begin
      stage_q <= {stage_q[2:0], start_i};

      // error, gains and integrator rules
      if (start_i) begin
        error_q      <= error_i;
        prop_error_q <= prop_error_i;
        kp_q    <= gain_i.kp;
        ki_q    <= gain_i.ki;
        bind_rule_q  <= bind_rule_i;
        limit_q <= limit_i;
        hold_q  <= hold_i;
      end

      // partial products
      if (stage_q[0]) begin
        kp_low_q  <= low_part(kp_q.frac, kp_error[GainSplit-1:0]);
        kp_high_q <= high_part(kp_q.frac, kp_error[ErrorW-1:GainSplit]);
        ki_low_q  <= low_part(ki_q.frac, error_q[GainSplit-1:0]);
        ki_high_q <= high_part(ki_q.frac, error_q[ErrorW-1:GainSplit]);
      end

      // products
      if (stage_q[1]) begin
        kp_prod_q <= join_parts(kp_high_q, kp_low_q);
        ki_prod_q <= join_parts(ki_high_q, ki_low_q);
      end

      // gain shifts, open loop flag
      if (stage_q[2]) begin
        prop_q  <= kp_prod_q >>> kp_q.shift;
        delta_q <= ki_prod_q >>> ki_q.shift;
        open_q  <= integ_q >= high_i;
      end

      // clamped integrator
      if (stage_q[3]) integ_next_q <= clamp(integ_sum, low_i, high_i);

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

  `PMC_ASSERT(ClampBoundsOrdered, !stage_q[3] || low_i <= high_i)
  `PMC_ASSERT(BindOnlyWhenOpen, !(stage_q[3] && binding) || integ_q >= high_i)
  `PMC_ASSERT(TrackOnlyLowers, !track_i || integ_tracked <= integ_next_q)
  `PMC_ASSERT(TrackAboveBudget,
              !track_i || integ_tracked == integ_next_q || integ_tracked >= budget_i)

endmodule
