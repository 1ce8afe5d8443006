// =============================================================================
// cpm_min_miter.sv : monitor minima against mutant cpm-03
// =============================================================================

module cpm_min_miter
  import pmc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumMonitors-1:0][MonCodeW-1:0] calibrated_i,
    input logic                                 clear_i
);

  mon_code_t [   NumCores-1:0] gold_core_live;
  mon_code_t [   NumCores-1:0] gold_core_lowest;
  mon_code_t [NumClusters-1:0] gold_cluster_live;
  mon_code_t [NumClusters-1:0] gold_cluster_lowest;

  mon_code_t [   NumCores-1:0] gate_core_live;
  mon_code_t [   NumCores-1:0] gate_core_lowest;
  mon_code_t [NumClusters-1:0] gate_cluster_live;
  mon_code_t [NumClusters-1:0] gate_cluster_lowest;

  // ===========================================================================
  // Original and mutant at full size, on the same inputs and reset
  // ===========================================================================

  pmc_cpm_min u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .calibrated_i    (calibrated_i),
      .clear_i         (clear_i),
      .core_live_o     (gold_core_live),
      .core_lowest_o   (gold_core_lowest),
      .cluster_live_o  (gold_cluster_live),
      .cluster_lowest_o(gold_cluster_lowest)
  );

  pmc_cpm_min_mutant u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .calibrated_i    (calibrated_i),
      .clear_i         (clear_i),
      .core_live_o     (gate_core_live),
      .core_lowest_o   (gate_core_lowest),
      .cluster_live_o  (gate_cluster_live),
      .cluster_lowest_o(gate_cluster_lowest)
  );

  // ===========================================================================
  // Reset in the first cycle, free afterwards
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    assert (gold_core_live == gate_core_live);
    assert (gold_core_lowest == gate_core_lowest);
    assert (gold_cluster_live == gate_cluster_live);
    assert (gold_cluster_lowest == gate_cluster_lowest);
  end

endmodule
