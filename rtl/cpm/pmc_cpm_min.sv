// =============================================================================
// pmc_cpm_min.sv : live and lowest minima per core and cluster
// =============================================================================

module pmc_cpm_min
  import pmc_pkg::MonCodeW;
  import pmc_pkg::MonitorsPerCore;
  import pmc_pkg::mon_code_t;
  import pmc_cpm_pkg::*;
#(
    parameter  int unsigned NumClusters        = pmc_pkg::NumClusters,
    parameter  int unsigned MonitorsPerCluster = pmc_pkg::MonitorsPerCluster,
    localparam int unsigned NumMonitors        = NumClusters * MonitorsPerCluster,
    localparam int unsigned CoresPerCluster    = MonitorsPerCluster / MonitorsPerCore,
    localparam int unsigned NumCores           = NumClusters * CoresPerCluster
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumMonitors-1:0][MonCodeW-1:0] calibrated_i,
    input logic                                 clear_i,

    output mon_code_t [   NumCores-1:0] core_live_o,
    output mon_code_t [   NumCores-1:0] core_lowest_o,
    output mon_code_t [NumClusters-1:0] cluster_live_o,
    output mon_code_t [NumClusters-1:0] cluster_lowest_o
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

  // balanced tree over the cores of a cluster, node i above nodes 2i and 2i+1
  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      mon_code_t [2*CoresPerCluster-1:0] node;
      node = {(2 * CoresPerCluster) {CodeMax}};
      for (int k = 0; k < CoresPerCluster; k++) begin
        node[CoresPerCluster+k] = core_live_q[CoresPerCluster*c+k];
      end
      for (int i = CoresPerCluster - 1; i >= 1; i--) begin
        node[i] = min2(node[2*i], node[2*i+1]);
      end
      cluster_live_d[c] = node[1];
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

  assign core_live_o      = core_live_q;
  assign core_lowest_o    = core_lowest_q;
  assign cluster_live_o   = cluster_live_q;
  assign cluster_lowest_o = cluster_lowest_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT_INIT(CoresArePowerOfTwo, (CoresPerCluster & (CoresPerCluster - 1)) == 0)
  `PMC_ASSERT_INIT(WholeCores, CoresPerCluster * MonitorsPerCore == MonitorsPerCluster)

  for (genvar c = 0; c < NumClusters; c++) begin : g_check
    `PMC_ASSERT(LowestNotAboveLive, cluster_lowest_q[c] <= cluster_live_q[c])
  end

endmodule
