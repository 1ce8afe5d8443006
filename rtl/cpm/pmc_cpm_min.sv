// =============================================================================
// pmc_cpm_min.sv : live and lowest minima per core and cluster
// =============================================================================

module pmc_cpm_min
  import pmc_pkg::*;
  import pmc_cpm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumMonitors-1:0][MonCodeW-1:0] calibrated_i,
    input logic                                 clear_i,

    output cpm_status_t status_o
);

  `include "pmc_assert.svh"

  function automatic mon_code_t min2(mon_code_t a, mon_code_t b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Calibrated codes
  // ===========================================================================

  mon_code_t [NumMonitors-1:0] calibrated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calibrated_q <= {NumMonitors{CodeMax}};
    end else begin
      calibrated_q <= calibrated_i;
    end
  end

  // ===========================================================================
  // Core minima
  // ===========================================================================

  mon_code_t [NumCores-1:0] core_live_d;
  mon_code_t [NumCores-1:0] core_live_q;
  mon_code_t [NumCores-1:0] core_lowest_q;

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      core_live_d[k] = min2(calibrated_q[MonitorsPerCore*k], calibrated_q[MonitorsPerCore*k+1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_live_q   <= {NumCores{CodeMax}};
      core_lowest_q <= {NumCores{CodeMax}};
    end else begin
      core_live_q <= core_live_d;
      for (int k = 0; k < NumCores; k++) begin
        core_lowest_q[k] <= clear_i ? core_live_d[k] : min2(core_lowest_q[k], core_live_d[k]);
      end
    end
  end

  // ===========================================================================
  // Cluster minima
  // ===========================================================================

  mon_code_t [NumClusters-1:0] cluster_live_d;
  mon_code_t [NumClusters-1:0] cluster_live_q;
  mon_code_t [NumClusters-1:0] cluster_lowest_q;

  // three-level tree over the eight cores of a cluster
  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      mon_code_t [3:0] level1;
      mon_code_t [1:0] level2;
      for (int i = 0; i < 4; i++) begin
        level1[i] = min2(core_live_q[CoresPerCluster*c+2*i], core_live_q[CoresPerCluster*c+2*i+1]);
      end
      level2[0]         = min2(level1[0], level1[1]);
      level2[1]         = min2(level1[2], level1[3]);
      cluster_live_d[c] = min2(level2[0], level2[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cluster_live_q   <= {NumClusters{CodeMax}};
      cluster_lowest_q <= {NumClusters{CodeMax}};
    end else begin
      cluster_live_q <= cluster_live_d;
      for (int c = 0; c < NumClusters; c++) begin
        cluster_lowest_q[c] <= clear_i ? cluster_live_d[c] :
            min2(cluster_lowest_q[c], cluster_live_d[c]);
      end
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  assign status_o.core_live      = core_live_q;
  assign status_o.core_lowest    = core_lowest_q;
  assign status_o.cluster_live   = cluster_live_q;
  assign status_o.cluster_lowest = cluster_lowest_q;

  for (genvar c = 0; c < NumClusters; c++) begin : g_check
    `PMC_ASSERT(lowest_not_above_live, cluster_lowest_q[c] <= cluster_live_q[c])
  end

endmodule
