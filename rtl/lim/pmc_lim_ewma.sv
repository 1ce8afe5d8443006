// =============================================================================
// pmc_lim_ewma.sv : exponentially weighted package power average
// =============================================================================

module pmc_lim_ewma
  import pmc_pkg::*;
  import pmc_lim_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic           clear_i,
    input logic           sample_i,
    input package_power_t power_i,
    input frac_shift_t    alpha_i,

    output budget_t   avg_o,
    output loop_avg_t avg_fine_o
);

  `include "pmc_assert.svh"

  localparam budget_t AvgMax = '1;
  localparam loop_avg_t FineMax = '1;

  logic        [           4:0]                   stage_q;
  acc_t                                           acc_q;
  acc_t                                           input_q;
  frac_shift_t                                    alpha_q;
  logic                                           rise_q;
  acc_t                                           diff_q;
  logic        [AlphaParts-1:0][2*AlphaPartW-1:0] part_q;
  logic        [AlphaProdW-1:0]                   prod_q;
  acc_t                                           quot_q;
  logic                                           sticky_q;
  budget_t                                        avg_q;
  loop_avg_t                                      avg_fine_q;

  // ===========================================================================
  // Difference and its magnitude
  // ===========================================================================

  logic                                           rise;
  acc_t                                           diff;

  // Both subtractions run side by side so the magnitude needs no negate
  assign rise = input_q >= acc_q;
  assign diff = rise ? input_q - acc_q : acc_q - input_q;

  // ===========================================================================
  // Step, rounded toward the input
  // ===========================================================================

  logic [AlphaProdW-1:0] prod_sum;
  acc_t                  prod_shifted;
  logic [AlphaProdW-1:0] prod_mask;
  logic [           6:0] step_shift;

  assign prod_sum = (AlphaProdW'({part_q[3], part_q[1]}) << AlphaPartW)
                  + AlphaProdW'({part_q[2], part_q[0]});

  assign step_shift = 7'(AlphaPartW) + 7'(alpha_q.shift);
  assign prod_shifted = acc_t'(prod_q >> step_shift);
  assign prod_mask = ~({AlphaProdW{1'b1}} << step_shift);

  acc_t acc_next;

  assign acc_next = rise_q ? acc_q + quot_q + acc_t'(sticky_q) : acc_q - quot_q - acc_t'(sticky_q);

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q    <= '0;
      acc_q      <= '0;
      input_q    <= '0;
      alpha_q    <= '0;
      rise_q     <= 1'b0;
      diff_q     <= '0;
      part_q     <= '0;
      prod_q     <= '0;
      quot_q     <= '0;
      sticky_q   <= 1'b0;
      avg_q      <= '0;
      avg_fine_q <= '0;
    end else if (clear_i) begin
      stage_q    <= '0;
      acc_q      <= '0;
      avg_q      <= '0;
      avg_fine_q <= '0;
    end else begin
      stage_q <= {stage_q[3:0], sample_i};

      // sample
      if (sample_i) begin
        input_q <= acc_t'(power_i) << AccInShift;
        alpha_q <= alpha_i;
      end

      // difference
      if (stage_q[0]) begin
        rise_q <= rise;
        diff_q <= diff;
      end

      // partial products
      if (stage_q[1]) begin
        for (int i = 0; i < AlphaParts; i++) begin
          part_q[i] <= diff_q[i*AlphaPartW+:AlphaPartW] * alpha_q.frac;
        end
      end

      // product
      if (stage_q[2]) prod_q <= prod_sum;

      // shift and sticky bit
      if (stage_q[3]) begin
        quot_q   <= prod_shifted;
        sticky_q <= |(prod_q & prod_mask);
      end

      // accumulate
      if (stage_q[4]) acc_q <= acc_next;

      avg_q <= (|acc_q[AccW-1:AccAvgShift+BudgetW]) ? AvgMax : acc_q[AccAvgShift+:BudgetW];
      avg_fine_q <= (|acc_q[AccW-1:LoopAvgShift+LoopAvgW]) ? FineMax :
          acc_q[LoopAvgShift+:LoopAvgW];
    end
  end

  assign avg_o      = avg_q;
  assign avg_fine_o = avg_fine_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT(StepWithinDifference, !stage_q[4] || (quot_q + acc_t'(sticky_q)) <= diff_q)
  `PMC_ASSERT(SampleNotInFlight, !(sample_i && |stage_q))

endmodule
