// =============================================================================
// pmc_drp.sv : droop response per cluster
// =============================================================================

module pmc_drp
  import pmc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cfg_drp_t                   cfg_i,
    input logic     [NumMonitors-1:0] emergency_i,
    input logic     [NumMonitors-1:0] warning_i,
    input logic     [NumClusters-1:0] emergency_now_i,
    input logic     [NumClusters-1:0] div_failed_i,

    output logic        [NumClusters-1:0][    SkipW-1:0] skip_ratio_o,
    output logic        [   NumCores-1:0][ThrottleW-1:0] throttle_o,
    output logic        [NumClusters-1:0]                busy_o,
    output drp_status_t                                  status_o
);

  `include "pmc_assert.svh"

  // ===========================================================================
  // Clusters
  // ===========================================================================

  droop_state_e [NumClusters-1:0] state;
  logic         [NumClusters-1:0] leave_idle;

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    logic                       emergency;
    logic [CoresPerCluster-1:0] warning;

    assign emergency = |emergency_i[c*MonitorsPerCluster+:MonitorsPerCluster];

    for (genvar k = 0; k < CoresPerCluster; k++) begin : g_core
      localparam int unsigned Monitor = (c * CoresPerCluster + k) * MonitorsPerCore;
      assign warning[k] = warning_i[Monitor] | warning_i[Monitor+1];
    end

    pmc_drp_cluster u_cluster (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cfg_i          (cfg_i),
        .emergency_i    (emergency),
        .emergency_now_i(emergency_now_i[c]),
        .warning_i      (warning),
        .div_failed_i   (div_failed_i[c]),
        .skip_o         (skip_ratio_o[c]),
        .throttle_o     (throttle_o[c*CoresPerCluster+:CoresPerCluster]),
        .state_o        (state[c]),
        .leave_idle_o   (leave_idle[c])
    );

    assign busy_o[c]         = state[c] != DroopIdle;
    assign status_o.state[c] = state[c];
    assign status_o.skip[c]  = skip_ratio_o[c];
  end

  // ===========================================================================
  // Droop event
  // ===========================================================================

  logic droop_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      droop_event_q <= 1'b0;
    end else begin
      droop_event_q <= |leave_idle;
    end
  end

  assign status_o.droop_event = droop_event_q;

  `PMC_ASSERT_SEQ(event_on_leaving_idle, |leave_idle |=> droop_event_q)

endmodule
