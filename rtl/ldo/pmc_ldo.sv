// =============================================================================
// pmc_ldo.sv : per-core digital LDO control
// =============================================================================

module pmc_ldo
  import pmc_pkg::MonitorsPerCore;
  import pmc_pkg::LdoCmpW;
  import pmc_pkg::HintW;
  import pmc_pkg::LegW;
  import pmc_pkg::VidW;
  import pmc_pkg::mon_code_t;
  import pmc_pkg::ldo_cluster_t;
  import pmc_pkg::ldo_core_t;
  import pmc_pkg::ldo_core_status_t;
  import pmc_pkg::vtr_window_t;
  import pmc_pkg::oppoint_t;
#(
    parameter  int unsigned NumClusters     = pmc_pkg::NumClusters,
    parameter  int unsigned CoresPerCluster = pmc_pkg::CoresPerCluster,
    localparam int unsigned NumCores        = NumClusters * CoresPerCluster,
    localparam int unsigned NumMonitors     = NumCores * MonitorsPerCore,
    localparam int unsigned CountW          = 32,
    localparam int unsigned StatusW         = NumCores * $bits(ldo_core_status_t) +
                                              6 * NumClusters * CountW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // settings in the layout of cfg_ldo_t
    input ldo_cluster_t [NumClusters-1:0] cfg_i,

    input logic        [   NumCores-1:0][LdoCmpW-1:0] cmp_i,
    input logic        [   NumCores-1:0][  HintW-1:0] hint_i,
    input mon_code_t   [   NumCores-1:0]              core_min_i,
    input logic        [NumMonitors-1:0]              warning_i,
    input logic        [   NumCores-1:0]              emergency_now_i,
    input vtr_window_t [NumClusters-1:0]              window_i,
    input oppoint_t    [NumClusters-1:0]              oppoint_i,
    input logic        [NumClusters-1:0]              hold_i,
    input logic        [   NumCores-1:0]              fault_clear_i,
    input logic        [NumClusters-1:0]              clear_i,

    output logic      [   NumCores-1:0][LegW-1:0] legs_o,
    output logic      [   NumCores-1:0][VidW-1:0] vref_o,
    output logic      [NumClusters-1:0]           transfer_ok_o,
    output logic      [NumClusters-1:0]           bypass_o,
    output ldo_core_t [   NumCores-1:0]           core_o,

    // state and counts in the layout of ldo_status_t
    output logic [StatusW-1:0] status_o
);

  `include "pmc_assert.svh"

  // ===========================================================================
  // Clusters
  // ===========================================================================

  ldo_core_status_t [   NumCores-1:0]             core_status;
  logic             [NumClusters-1:0][CountW-1:0] lowered;
  logic             [NumClusters-1:0][CountW-1:0] raised;
  logic             [NumClusters-1:0][CountW-1:0] backoffs;
  logic             [NumClusters-1:0][CountW-1:0] transfers;
  logic             [NumClusters-1:0][CountW-1:0] dropout;
  logic             [NumClusters-1:0][CountW-1:0] boosts;
  logic             [NumClusters-1:0]             fault_set;

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    localparam int unsigned First = c * CoresPerCluster;

    pmc_ldo_cluster #(
        .CoresPerCluster(CoresPerCluster)
    ) u_cluster (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cfg_i          (cfg_i[c]),
        .cmp_i          (cmp_i[First+:CoresPerCluster]),
        .hint_i         (hint_i[First+:CoresPerCluster]),
        .core_min_i     (core_min_i[First+:CoresPerCluster]),
        .warning_i      (warning_i[First*MonitorsPerCore+:CoresPerCluster*MonitorsPerCore]),
        .emergency_now_i(emergency_now_i[First+:CoresPerCluster]),
        .window_i       (window_i[c]),
        .rail_low_i     (oppoint_i[c].vid_low),
        .hold_i         (hold_i[c]),
        .fault_clear_i  (fault_clear_i[First+:CoresPerCluster]),
        .clear_i        (clear_i[c]),
        .legs_o         (legs_o[First+:CoresPerCluster]),
        .vref_o         (vref_o[First+:CoresPerCluster]),
        .transfer_ok_o  (transfer_ok_o[c]),
        .bypass_o       (bypass_o[c]),
        .core_o         (core_o[First+:CoresPerCluster]),
        .core_status_o  (core_status[First+:CoresPerCluster]),
        .lowered_o      (lowered[c]),
        .raised_o       (raised[c]),
        .backoffs_o     (backoffs[c]),
        .transfers_o    (transfers[c]),
        .dropout_o      (dropout[c]),
        .boosts_o       (boosts[c]),
        .fault_set_o    (fault_set[c])
    );
  end

  // ===========================================================================
  // Fault event
  // ===========================================================================

  logic fault_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_event_q <= 1'b0;
    end else begin
      fault_event_q <= |fault_set;
    end
  end

  assign status_o = {core_status, lowered, raised, backoffs, transfers, dropout, boosts,
                     fault_event_q};

  // only R_low of each operating point is read
  logic unused_oppoint;

  always_comb begin
    unused_oppoint = 1'b0;
    for (int c = 0; c < NumClusters; c++) begin
      unused_oppoint ^= ^{oppoint_i[c].known, oppoint_i[c].vsq_low, oppoint_i[c].vinv_low,
                          oppoint_i[c].vid_high, oppoint_i[c].vsq_high, oppoint_i[c].vinv_high};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT_INIT(StatusLayout, NumClusters != pmc_pkg::NumClusters ||
                                 CoresPerCluster != pmc_pkg::CoresPerCluster ||
                                 StatusW == $bits(pmc_pkg::ldo_status_t))

endmodule
