// =============================================================================
// pmc_pwe_charge.sv : charged supply sums and mean code per core
// =============================================================================

module pmc_pwe_charge
  import pmc_pkg::*;
  import pmc_pwe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ldo_core_t [NumCores-1:0] ldo_core_i,
    input logic                     boundary_i,
    input factor_t                  factor_i,

    // flag and mean code per interval parity, core k from cycle b+8+k
    output core_charge_t [1:0][NumCores-1:0] result_o,
    output logic                             busy_o
);

  `include "pmc_assert.svh"

  localparam int unsigned MulLatency = 1 + $clog2(((ChargeSumW + 15) / 16) * ((FactorW + 15) / 16));
  localparam int unsigned ProductW = ChargeSumW + FactorW;
  localparam int unsigned MeanShift = FactorShift;
  localparam logic [CoreIdxW-1:0] LastCore = CoreIdxW'(NumCores - 1);

  typedef logic [ChargeSumW-1:0] charge_sum_t;

  // ===========================================================================
  // Interval phase
  // ===========================================================================

  // The charge of cycle t arrives in cycle t+1, so the sums switch parity one
  // cycle after the flags. The charge seen in cycle 0 belongs to no interval.
  logic live_q;
  logic last_q;
  logic first_q;
  logic flag_parity_q;
  logic sum_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= 1'b0;
      last_q        <= 1'b0;
      first_q       <= 1'b0;
      flag_parity_q <= 1'b0;
      sum_parity_q  <= 1'b0;
    end else begin
      live_q        <= 1'b1;
      last_q        <= boundary_i;
      first_q       <= last_q;
      flag_parity_q <= flag_parity_q ^ boundary_i;
      sum_parity_q  <= sum_parity_q ^ last_q;
    end
  end

  // ===========================================================================
  // Sums and flags by interval parity
  // ===========================================================================

  charge_sum_t [1:0][NumCores-1:0] sum_q;
  logic        [1:0][NumCores-1:0] flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q  <= '0;
      flag_q <= '0;
    end else begin
      for (int k = 0; k < NumCores; k++) begin
        if (live_q) begin
          sum_q[sum_parity_q][k] <= (first_q ? '0 : sum_q[sum_parity_q][k]) +
              ChargeSumW'(ldo_core_i[k].charge);
        end
        flag_q[flag_parity_q][k] <= (last_q ? 1'b0 : flag_q[flag_parity_q][k]) |
            ldo_core_i[k].regulating;
      end
    end
  end

  // ===========================================================================
  // Mean unit, one core per cycle from cycle b+2
  // ===========================================================================

  typedef struct packed {
    logic                valid;
    logic                parity;
    logic [CoreIdxW-1:0] core;
    logic                regulating;
  } mean_tag_t;

  logic                                 busy_q;
  logic         [  CoreIdxW-1:0]        core_q;
  logic                                 parity_q;
  factor_t                              factor_q;
  charge_sum_t                          operand_q;
  mean_tag_t    [MulLatency:0]          tag_q;
  logic         [  ProductW-1:0]        product;
  logic         [  ProductW-1:0]        rounded;
  core_charge_t [           1:0][NumCores-1:0] result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      core_q   <= '0;
      parity_q <= 1'b0;
    end else if (last_q) begin
      busy_q   <= 1'b1;
      core_q   <= '0;
      parity_q <= sum_parity_q;
    end else if (busy_q) begin
      core_q <= core_q + CoreIdxW'(1);
      if (core_q == LastCore) begin
        busy_q <= 1'b0;
      end
    end
  end

  // the factor of the interval that ends in the boundary cycle
  always_ff @(posedge clk_i) begin
    if (boundary_i) begin
      factor_q <= factor_i;
    end
    operand_q <= sum_q[parity_q][core_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= '{
          valid: busy_q,
          parity: parity_q,
          core: core_q,
          regulating: flag_q[parity_q][core_q]
      };
      for (int i = 1; i <= MulLatency; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  pmc_pwe_mul #(
      .AW(ChargeSumW),
      .BW(FactorW)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (operand_q),
      .b_i  (factor_q),
      .p_o  (product)
  );

  assign rounded = product + (ProductW'(1) << (MeanShift - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (tag_q[MulLatency].valid) begin
      result_q[tag_q[MulLatency].parity][tag_q[MulLatency].core] <= '{
          regulating: tag_q[MulLatency].regulating,
          vid: VidW'(rounded >> MeanShift)
      };
    end
  end

  assign result_o = result_q;
  assign busy_o   = busy_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic pipe_busy;

  always_comb begin
    pipe_busy = busy_q;
    for (int i = 0; i <= MulLatency; i++) begin
      pipe_busy = pipe_busy || tag_q[i].valid;
    end
  end

  `PMC_ASSERT(MeansBeforeNextInterval, !(last_q && pipe_busy))
  `PMC_ASSERT(MeanFits, !tag_q[MulLatency].valid || rounded >> (MeanShift + VidW) == '0)
  `PMC_ASSERT(NoRoundingCarryOut, !tag_q[MulLatency].valid || rounded >= product)
  `PMC_ASSERT(ParitiesOneCycleApart, sum_parity_q == (flag_parity_q ^ last_q))
  `PMC_ASSERT_INIT(SumCoversLongestInterval,
                   ChargeSumW >= VidW + $clog2(IntervalLenMax))

  for (genvar k = 0; k < NumCores; k++) begin : g_check
    `PMC_ASSERT(SumNoWrap,
                !live_q || first_q ||
                {1'b0, sum_q[sum_parity_q][k]} + (ChargeSumW + 1)'(ldo_core_i[k].charge) <
                {1'b1, {ChargeSumW{1'b0}}})
  end

  logic unused_vid;
  always_comb begin
    unused_vid = 1'b0;
    for (int k = 0; k < NumCores; k++) begin
      unused_vid ^= ^ldo_core_i[k].vid;
    end
  end

endmodule
