// =============================================================================
// pmc_vtr.sv : closed-loop voltage trimming per cluster
// =============================================================================

module pmc_vtr
  import pmc_pkg::mon_code_t;
  import pmc_pkg::trim_cmd_e;
  import pmc_pkg::vtr_cluster_t;
  import pmc_pkg::seq_trim_t;
  import pmc_pkg::vtr_window_t;
#(
    parameter  int unsigned NumClusters        = pmc_pkg::NumClusters,
    parameter  int unsigned MonitorsPerCluster = pmc_pkg::MonitorsPerCluster,
    localparam int unsigned NumMonitors        = NumClusters * MonitorsPerCluster,
    localparam int unsigned CountW             = 32,
    localparam int unsigned StatusW            = 3 * NumClusters * CountW
) (
    input logic clk_i,
    input logic rst_ni,

    input vtr_cluster_t [NumClusters-1:0] cfg_i,
    input logic                           strobe_i,
    input mon_code_t    [NumClusters-1:0] cluster_min_i,
    input logic         [NumMonitors-1:0] warning_i,
    input logic         [NumMonitors-1:0] emergency_i,
    input logic         [NumClusters-1:0] droop_busy_i,
    input seq_trim_t    [NumClusters-1:0] seq_i,
    input logic         [NumClusters-1:0] clear_i,
    input logic         [NumClusters-1:0] transfer_ok_i,

    output trim_cmd_e   [NumClusters-1:0] cmd_o,
    output vtr_window_t [NumClusters-1:0] window_o,

    // counts in the layout of vtr_status_t
    output logic [StatusW-1:0] status_o
);

  `include "pmc_assert.svh"

  // ===========================================================================
  // Clusters
  // ===========================================================================

  logic [NumClusters-1:0][CountW-1:0] lowered;
  logic [NumClusters-1:0][CountW-1:0] raised;
  logic [NumClusters-1:0][CountW-1:0] backoffs;

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    pmc_vtr_cluster #(
        .MonitorsPerCluster(MonitorsPerCluster)
    ) u_cluster (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cfg_i        (cfg_i[c]),
        .strobe_i     (strobe_i),
        .cluster_min_i(cluster_min_i[c]),
        .warning_i    (warning_i[c*MonitorsPerCluster+:MonitorsPerCluster]),
        .emergency_i  (emergency_i[c*MonitorsPerCluster+:MonitorsPerCluster]),
        .droop_busy_i (droop_busy_i[c]),
        .seq_i        (seq_i[c]),
        .clear_i      (clear_i[c]),
        .transfer_ok_i(transfer_ok_i[c]),
        .cmd_o        (cmd_o[c]),
        .window_o     (window_o[c]),
        .lowered_o    (lowered[c]),
        .raised_o     (raised[c]),
        .backoffs_o   (backoffs[c])
    );
  end

  assign status_o = {lowered, raised, backoffs};

  `PMC_ASSERT_INIT(StatusLayout, NumClusters != pmc_pkg::NumClusters ||
                                 StatusW == $bits(pmc_pkg::vtr_status_t))

endmodule
