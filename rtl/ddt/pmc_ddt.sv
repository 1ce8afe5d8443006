// =============================================================================
// pmc_ddt.sv : di/dt predictor per cluster
// =============================================================================

module pmc_ddt
  import pmc_pkg::HintW;
  import pmc_pkg::SkipW;
  import pmc_pkg::ThrottleW;
  import pmc_pkg::EventCountW;
  import pmc_pkg::ddt_cluster_t;
  import pmc_pkg::ddt_state_e;
  import pmc_pkg::DdtIdle;
#(
    parameter  int unsigned NumClusters     = pmc_pkg::NumClusters,
    parameter  int unsigned CoresPerCluster = pmc_pkg::CoresPerCluster,
    localparam int unsigned NumCores        = NumClusters * CoresPerCluster,
    localparam int unsigned StatusW         = NumClusters * ($bits(ddt_state_e) + SkipW +
                                                             ThrottleW + EventCountW)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [   NumCores-1:0][HintW-1:0] issue_hint_i,
    input ddt_cluster_t [NumClusters-1:0]            cfg_i,
    input logic         [NumClusters-1:0]            emergency_now_i,
    input logic         [NumClusters-1:0]            clear_i,

    // next levels, merged into the droop outputs
    output logic [NumClusters-1:0][    SkipW-1:0] pre_skip_o,
    output logic [NumClusters-1:0][ThrottleW-1:0] pre_throttle_o,
    output logic [NumClusters-1:0]                active_o,

    // pre-skip in force, for the emergency load of pmc_drp
    output logic [NumClusters-1:0][    SkipW-1:0] pre_skip_in_force_o,

    // captured hints, for the LDO boost
    output logic [NumCores-1:0][HintW-1:0] hint_o,

    // state, levels and event counts in the layout of ddt_status_t
    output logic [StatusW-1:0] status_o
);

  `include "pmc_assert.svh"

  // ===========================================================================
  // Clusters
  // ===========================================================================

  ddt_state_e [NumClusters-1:0]                  state;
  logic       [NumClusters-1:0][    SkipW-1:0]   level_skip;
  logic       [NumClusters-1:0][ThrottleW-1:0]   level_throttle;
  logic       [NumClusters-1:0][EventCountW-1:0] events;

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    pmc_ddt_cluster #(
        .CoresPerCluster(CoresPerCluster)
    ) u_cluster (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .hint_i          (issue_hint_i[c*CoresPerCluster+:CoresPerCluster]),
        .cfg_i           (cfg_i[c]),
        .emergency_now_i (emergency_now_i[c]),
        .clear_i         (clear_i[c]),
        .pre_skip_o      (pre_skip_o[c]),
        .pre_throttle_o  (pre_throttle_o[c]),
        .state_o         (state[c]),
        .level_skip_o    (level_skip[c]),
        .level_throttle_o(level_throttle[c]),
        .events_o        (events[c]),
        .hint_o          (hint_o[c*CoresPerCluster+:CoresPerCluster])
    );

    assign active_o[c] = state[c] != DdtIdle;
  end

  assign pre_skip_in_force_o = level_skip;
  assign status_o            = {state, level_skip, level_throttle, events};

  `PMC_ASSERT_INIT(StatusLayout, NumClusters != pmc_pkg::NumClusters ||
                                 StatusW == $bits(pmc_pkg::ddt_status_t))

endmodule
