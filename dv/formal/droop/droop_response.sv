// =============================================================================
// droop_response.sv : proof harness for the droop response
// =============================================================================

module droop_response
  import pmc_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input cfg_drp_t                   cfg_i,
    input logic     [NumMonitors-1:0] emergency_i,
    input logic     [NumMonitors-1:0] warning_i,
    input logic     [NumClusters-1:0] emergency_now_i,
    input logic     [NumClusters-1:0] div_failed_i
);

  logic        [NumClusters-1:0][    SkipW-1:0] skip_ratio;
  logic        [   NumCores-1:0][ThrottleW-1:0] throttle;
  logic        [NumClusters-1:0]                busy;
  drp_status_t                                  status;

  pmc_drp u_drp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .emergency_i        (emergency_i),
      .warning_i          (warning_i),
      .emergency_now_i    (emergency_now_i),
      .div_failed_i       (div_failed_i),
      .pre_skip_i         ('0),
      .pre_throttle_i     ('0),
      .pre_skip_in_force_i('0),
      .skip_ratio_o       (skip_ratio),
      .throttle_o         (throttle),
      .busy_o             (busy),
      .status_o           (status)
  );

  // ===========================================================================
  // Reset once at the start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // ===========================================================================
  // History
  // ===========================================================================

  throttle_t [NumClusters-1:0]                eased;
  logic      [NumClusters-1:0]                step_due;
  logic      [NumClusters-1:0]                now_q1;
  logic      [NumClusters-1:0]                now_q2;
  logic      [NumClusters-1:0][    SkipW-1:0] skip_q1;
  logic      [   NumCores-1:0][ThrottleW-1:0] throttle_q1;
  throttle_t [NumClusters-1:0]                eased_q1;
  logic      [NumClusters-1:0]                step_due_q1;
  skip_t                                      level_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q1      <= '0;
      now_q2      <= '0;
      skip_q1     <= '0;
      throttle_q1 <= '0;
      eased_q1    <= '0;
      step_due_q1 <= '0;
      level_q1    <= '0;
    end else begin
      now_q1      <= emergency_now_i;
      now_q2      <= now_q1;
      skip_q1     <= skip_ratio;
      throttle_q1 <= throttle;
      eased_q1    <= eased;
      step_due_q1 <= step_due;
      level_q1    <= cfg_i.emergency_level;
    end
  end

  // ===========================================================================
  // Eased count and staircase step of the droop state machine
  // ===========================================================================

  for (genvar c = 0; c < NumClusters; c++) begin : g_probe
    droop_state_e state;
    cycles_t      timer;
    logic         flag;

    assign eased[c]    = u_drp.g_cluster[c].u_cluster.eased_q;
    assign state       = u_drp.g_cluster[c].u_cluster.state_q;
    assign timer       = u_drp.g_cluster[c].u_cluster.timer_q;
    assign flag        = |emergency_i[c*MonitorsPerCluster+:MonitorsPerCluster];
    assign step_due[c] = state == DroopRelease && timer <= cycles_t'(1) && !emergency_now_i[c] &&
                         !flag;
  end

  // ===========================================================================
  // Monitor guarantee and properties
  // ===========================================================================

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    // pmc_cpm raises a flag of the cluster one cycle after emergency_now,
    // which the monitor job proves
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        flags_follow_now :
        assume (!now_q1[c] || (|emergency_i[c*MonitorsPerCluster+:MonitorsPerCluster]));
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        path_two_edges : assert (!now_q2[c] || (skip_ratio[c] >= level_q1));
        skip_never_falls : assert (!now_q1[c] || (skip_ratio[c] >= skip_q1[c]));
        eased_only_on_step : assert (eased[c] <= eased_q1[c] || step_due_q1[c]);
      end
    end
  end

  for (genvar k = 0; k < NumCores; k++) begin : g_core
    localparam int unsigned Cluster = k / CoresPerCluster;

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        throttle_never_falls : assert (!now_q1[Cluster] || (throttle[k] >= throttle_q1[k]));
      end
    end
  end

endmodule
