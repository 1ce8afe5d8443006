// =============================================================================
// pmc_pwe_energy.sv : per-core energy slots and cluster sums
// =============================================================================

module pmc_pwe_energy
  import pmc_pkg::*;
  import pmc_pwe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input energy_write_t                write_i,
    input logic                         fill_i,
    input logic                         parity_i,
    // cores left out of the cluster sums, taken in the fill cycle
    input logic          [NumCores-1:0] regulating_i,

    output cluster_energy_t [NumClusters-1:0] sum_o,
    // energies of the summed interval, from the cycle after the fill
    output core_energy_t    [   NumCores-1:0] energy_o
);

  `include "pmc_assert.svh"

  localparam int unsigned PairsPerCluster = CoresPerCluster / 2;
  localparam int unsigned QuadsPerCluster = CoresPerCluster / 4;

  // ===========================================================================
  // Slots by interval parity
  // ===========================================================================

  core_energy_t [         1:0][NumCores-1:0] slot_q;
  logic         [         1:0][NumCores-1:0] fresh_q;
  core_energy_t [NumCores-1:0]               effective;
  core_energy_t [NumCores-1:0]               bypassed;

  // a stale core takes the energy it had in the previous interval
  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      effective[k] = fresh_q[parity_i][k] ? slot_q[parity_i][k] : slot_q[!parity_i][k];
      bypassed[k]  = regulating_i[k] ? '0 : effective[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      fresh_q <= '0;
    end else begin
      if (write_i.valid) begin
        slot_q[write_i.parity][write_i.core]  <= write_i.energy;
        fresh_q[write_i.parity][write_i.core] <= 1'b1;
      end
      if (fill_i) begin
        slot_q[parity_i]  <= effective;
        fresh_q[parity_i] <= '0;
      end
    end
  end

  // ===========================================================================
  // Bypassed cluster sums, three add stages, held from P+3 until the next fill
  // ===========================================================================

  logic            [NumClusters-1:0][PairsPerCluster-1:0][  CoreEnergyW:0] pair_q;
  logic            [NumClusters-1:0][QuadsPerCluster-1:0][CoreEnergyW+1:0] quad_q;
  cluster_energy_t [NumClusters-1:0]                                       sum_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumClusters; c++) begin
      for (int i = 0; i < PairsPerCluster; i++) begin
        if (fill_i) begin
          pair_q[c][i] <= (CoreEnergyW + 1)'(bypassed[c*CoresPerCluster+2*i]) +
              (CoreEnergyW + 1)'(bypassed[c*CoresPerCluster+2*i+1]);
        end
      end
      for (int i = 0; i < QuadsPerCluster; i++) begin
        quad_q[c][i] <= (CoreEnergyW + 2)'(pair_q[c][2*i]) + (CoreEnergyW + 2)'(pair_q[c][2*i+1]);
      end
      sum_q[c] <= ClusterEnergyW'(quad_q[c][0]) + ClusterEnergyW'(quad_q[c][1]);
    end
  end

  assign sum_o    = sum_q;
  assign energy_o = slot_q[parity_i];

  // ===========================================================================
  // Checks
  // ===========================================================================

  // every record of the summed interval is in its slot before the fill
  `PMC_ASSERT(NoWriteIntoFill, !(fill_i && write_i.valid && write_i.parity == parity_i))

endmodule
