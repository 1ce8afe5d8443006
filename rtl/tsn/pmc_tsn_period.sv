// =============================================================================
// pmc_tsn_period.sv : slope, prediction and hot set per period
// =============================================================================

`include "pmc_assert.svh"

module pmc_tsn_period
  import pmc_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumDomains = pmc_pkg::NumDomains
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      boundary_i,
    input cfg_tsn_t                  cfg_i,
    input temp_t                     domain_max_i     [NumDomains],
    input logic     [NumDomains-1:0] domain_reported_i,

    output thermal_t thermal_o,
    output logic     hot_event_o
);

  localparam int unsigned SlopeW = TempW + 1;
  localparam int unsigned ProductW = SlopeW + FracW + 1;
  localparam int unsigned RoundW = 32;
  localparam int unsigned TermW = TempW + 2;
  localparam int unsigned PredSumW = TempW + 3;
  localparam int unsigned GroupSize = 3;
  localparam int unsigned Groups = (NumDomains + GroupSize - 1) / GroupSize;
  localparam int unsigned BaseShift = 16;

  localparam temp_t TempMin = temp_t'(-(2 ** (TempW - 1)));
  localparam temp_t TempMax = temp_t'(2 ** (TempW - 1) - 1);

  function automatic temp_t larger(temp_t a, temp_t b);
    return (a > b) ? a : b;
  endfunction

  // ===========================================================================
  // Stage 1: sample at the boundary
  // ===========================================================================

  logic        [           5:1] stage_q;

  temp_t                        sample_q            [NumDomains];
  logic signed [    SlopeW-1:0] slope_q             [NumDomains];
  temp_t                        previous_q          [NumDomains];
  logic        [NumDomains-1:0] previous_reported_q;
  logic        [NumDomains-1:0] hot_next_q;
  logic        [     FracW-1:0] slope_gain_q;
  logic        [           3:0] slope_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < NumDomains; d++) begin
        previous_q[d] <= TempMin;
      end
      previous_reported_q <= '0;
    end else if (boundary_i) begin
      for (int d = 0; d < NumDomains; d++) begin
        previous_q[d] <= domain_max_i[d];
      end
      previous_reported_q <= domain_reported_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (boundary_i) begin
      for (int d = 0; d < NumDomains; d++) begin
        sample_q[d] <= domain_max_i[d];
        if (previous_reported_q[d] && domain_reported_i[d]) begin
          slope_q[d] <= SlopeW'(domain_max_i[d]) - SlopeW'(previous_q[d]);
        end else begin
          slope_q[d] <= '0;
        end
        if (thermal_o.hot[d]) begin
          hot_next_q[d] <= domain_max_i[d] >= cfg_i.hot_clear;
        end else begin
          hot_next_q[d] <= domain_max_i[d] >= cfg_i.hot_set;
        end
      end
      slope_gain_q  <= cfg_i.slope_gain;
      slope_shift_q <= cfg_i.slope_shift;
    end
  end

  // ===========================================================================
  // Stage 2: slope times gain
  // ===========================================================================

  logic signed [ProductW-1:0] product_q[NumDomains];

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      for (int d = 0; d < NumDomains; d++) begin
        product_q[d] <= ProductW'(slope_q[d]) * $signed({1'b0, slope_gain_q});
      end
    end
  end

  // ===========================================================================
  // Stage 3: rounding shift
  // ===========================================================================

  logic signed [ TermW-1:0] term_q[NumDomains];
  logic        [ShiftW-1:0] shift;
  logic signed [RoundW-1:0] half;

  assign shift = ShiftW'(BaseShift) + ShiftW'(slope_shift_q);
  assign half  = RoundW'(1) <<< (shift - ShiftW'(1));

  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      for (int d = 0; d < NumDomains; d++) begin
        term_q[d] <= TermW'((RoundW'(product_q[d]) + half) >>> shift);
      end
    end
  end

  // ===========================================================================
  // Stage 4: predicted temperature
  // ===========================================================================

  logic signed [PredSumW-1:0] predicted_sum[NumDomains];
  temp_t                      predicted    [NumDomains];
  temp_t                      predicted_q  [NumDomains];

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      predicted_sum[d] = PredSumW'(sample_q[d]) + PredSumW'(term_q[d]);
      if (predicted_sum[d] > PredSumW'(TempMax)) begin
        predicted[d] = TempMax;
      end else if (predicted_sum[d] < PredSumW'(TempMin)) begin
        predicted[d] = TempMin;
      end else begin
        predicted[d] = TempW'(predicted_sum[d]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[3]) begin
      for (int d = 0; d < NumDomains; d++) begin
        predicted_q[d] <= predicted[d];
      end
    end
  end

  // ===========================================================================
  // Stage 5: hottest prediction, first level
  // ===========================================================================

  // A reduced unit fills its last group with the minimum.
  temp_t grouped    [Groups*GroupSize];
  temp_t group_max_q[          Groups];

  for (genvar i = 0; i < Groups * GroupSize; i++) begin : gen_grouped
    if (i < NumDomains) begin : gen_domain
      assign grouped[i] = predicted_q[i];
    end else begin : gen_fill
      assign grouped[i] = TempMin;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[4]) begin
      for (int g = 0; g < Groups; g++) begin
        group_max_q[g] <=
            larger(larger(grouped[GroupSize*g], grouped[GroupSize*g+1]), grouped[GroupSize*g+2]);
      end
    end
  end

  // ===========================================================================
  // Hottest prediction, second level
  // ===========================================================================

  temp_t hottest;

  always_comb begin
    hottest = group_max_q[0];
    for (int g = 1; g < Groups; g++) begin
      hottest = larger(hottest, group_max_q[g]);
    end
  end

  // ===========================================================================
  // Publish
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[4:1], boundary_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thermal_o.period    <= 1'b0;
      thermal_o.hot       <= '0;
      thermal_o.temp      <= {pmc_pkg::NumDomains{TempMin}};
      thermal_o.predicted <= {pmc_pkg::NumDomains{TempMin}};
      thermal_o.hottest   <= TempMin;
      hot_event_o         <= 1'b0;
    end else begin
      thermal_o.period <= stage_q[5];
      hot_event_o      <= stage_q[5] && (hot_next_q != thermal_o.hot[NumDomains-1:0]);
      if (stage_q[5]) begin
        thermal_o.hot[NumDomains-1:0] <= hot_next_q;
        thermal_o.hottest             <= hottest;
        for (int d = 0; d < NumDomains; d++) begin
          thermal_o.temp[d]      <= sample_q[d];
          thermal_o.predicted[d] <= predicted_q[d];
        end
      end
    end
  end

  // critical threshold is used by the trip logic
  temp_t unused_critical;

  assign unused_critical = cfg_i.critical;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT_INIT(AtMostThreeGroups, Groups >= 1 && Groups <= 3)
  // boundaries come at least one interval apart
  `PMC_ASSUME(BoundaryAfterPublish, !(boundary_i && |stage_q))
  `PMC_ASSERT_SEQ(PeriodOneCycle, thermal_o.period |=> !thermal_o.period)
  `PMC_ASSERT(HotEventWithPeriod, !hot_event_o || thermal_o.period)

endmodule
