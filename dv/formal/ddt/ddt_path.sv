// =============================================================================
// ddt_path.sv : proof harness for the predictor and droop path
// =============================================================================

module ddt_path
  import pmc_pkg::*;
#(
    parameter  int unsigned NumClusters        = 1,
    parameter  int unsigned MonitorsPerCluster = 2,
    parameter  int unsigned HintCores          = 8,
    localparam int unsigned NumMonitors        = NumClusters * MonitorsPerCluster,
    localparam int unsigned NumCores           = NumMonitors / MonitorsPerCore,
    localparam int unsigned NumHints           = NumClusters * HintCores,
    localparam int unsigned StatusCodes        = 2 * NumCores + 2 * NumClusters,
    localparam int unsigned DrpStatusW         = NumClusters * ($bits(droop_state_e) + SkipW) + 1,
    localparam int unsigned DdtStatusW         = NumClusters * ($bits(ddt_state_e) + SkipW +
                                                                ThrottleW + EventCountW)
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic           [NumMonitors-1:0][MonCodeW-1:0] mon_code_i,
    input logic           [   NumHints-1:0][   HintW-1:0] issue_hint_i,
    input cpm_threshold_t [NumClusters-1:0]               threshold_i,
    input cfg_drp_t                                        cfg_i,
    input ddt_cluster_t   [NumClusters-1:0]               ddt_cfg_i,
    input table_req_t                                      table_i,
    input logic                                            min_clear_i,
    input logic           [NumClusters-1:0]               div_failed_i,
    input logic           [NumClusters-1:0]               clear_i
);

  localparam int unsigned CoresPerDrp = MonitorsPerCluster / MonitorsPerCore;

  table_rsp_t                                    table_rsp;
  mon_code_t  [StatusCodes-1:0]                  cpm_status;
  logic       [NumMonitors-1:0]                  emergency;
  logic       [NumMonitors-1:0]                  warning;
  logic       [NumClusters-1:0]                  emergency_now;
  logic       [NumClusters-1:0][    SkipW-1:0]   pre_skip;
  logic       [NumClusters-1:0][ThrottleW-1:0]   pre_throttle;
  logic       [NumClusters-1:0][    SkipW-1:0]   pre_skip_in_force;
  logic       [NumClusters-1:0]                  active;
  logic       [ DdtStatusW-1:0]                  ddt_status;
  logic       [NumClusters-1:0][    SkipW-1:0]   skip_ratio;
  logic       [   NumCores-1:0][ThrottleW-1:0]   throttle;
  logic       [NumClusters-1:0]                  busy;
  logic       [ DrpStatusW-1:0]                  drp_status;

  // ===========================================================================
  // Monitors, predictor and droop response, wired as in the top level
  // ===========================================================================

  pmc_cpm #(
      .NumClusters       (NumClusters),
      .MonitorsPerCluster(MonitorsPerCluster)
  ) u_cpm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mon_code_i     (mon_code_i),
      .cfg_i          (threshold_i),
      .table_i        (table_i),
      .table_o        (table_rsp),
      .min_clear_i    (min_clear_i),
      .emergency_o    (emergency),
      .warning_o      (warning),
      .emergency_now_o(emergency_now),
      .status_o       (cpm_status)
  );

  // The predictor keeps its eight hints per cluster, so the sum spans 0 to 120
  // while the droop side runs at the smallest cluster.
  pmc_ddt #(
      .NumClusters    (NumClusters),
      .CoresPerCluster(HintCores)
  ) u_ddt (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .issue_hint_i       (issue_hint_i),
      .cfg_i              (ddt_cfg_i),
      .emergency_now_i    (emergency_now),
      .clear_i            (clear_i),
      .pre_skip_o         (pre_skip),
      .pre_throttle_o     (pre_throttle),
      .active_o           (active),
      .pre_skip_in_force_o(pre_skip_in_force),
      .status_o           (ddt_status)
  );

  pmc_drp #(
      .NumClusters       (NumClusters),
      .MonitorsPerCluster(MonitorsPerCluster)
  ) u_drp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .emergency_i        (emergency),
      .warning_i          (warning),
      .emergency_now_i    (emergency_now),
      .div_failed_i       (div_failed_i),
      .pre_skip_i         (pre_skip),
      .pre_throttle_i     (pre_throttle),
      .pre_skip_in_force_i(pre_skip_in_force),
      .skip_ratio_o       (skip_ratio),
      .throttle_o         (throttle),
      .busy_o             (busy),
      .status_o           (drp_status)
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
  // Settings the register block can give
  // ===========================================================================

  // Every field is free in every cycle. DDT_DETECT refuses WINDOW outside 1
  // to 8 and RISE outside 1 to 120, so only those are bounded.
  for (genvar c = 0; c < NumClusters; c++) begin : g_settings
    always_comb begin
      assume (ddt_cfg_i[c].window >= 1 && ddt_cfg_i[c].window <= 8);
      assume (ddt_cfg_i[c].rise >= 1 && ddt_cfg_i[c].rise <= 120);
    end
  end

  // ===========================================================================
  // Reference events from the hint pins
  // ===========================================================================

  hint_t     [NumHints-1:0]                   hint_ref_q;
  hint_sum_t [NumClusters-1:0]                sum_ref_q;
  hint_sum_t [NumClusters-1:0][DdtDepth:1]    older_ref_q;
  logic      [NumClusters-1:0]                event_ref_q;
  logic      [NumClusters-1:0]                event_ref_d;
  hint_sum_t [NumClusters-1:0]                sum_ref_d;

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      logic signed [HintSumW+1:0] rise;
      sum_ref_d[c] = '0;
      for (int k = 0; k < HintCores; k++) begin
        sum_ref_d[c] = sum_ref_d[c] + HintSumW'(hint_ref_q[c*HintCores+k]);
      end
      rise = $signed({2'b00, sum_ref_q[c]}) -
             $signed({2'b00, older_ref_q[c][ddt_cfg_i[c].window]});
      event_ref_d[c] = ddt_cfg_i[c].enable && rise >= $signed({2'b00, ddt_cfg_i[c].rise}) &&
                       sum_ref_q[c] >= ddt_cfg_i[c].level;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_ref_q  <= '0;
      sum_ref_q   <= '0;
      older_ref_q <= '0;
      event_ref_q <= '0;
    end else begin
      hint_ref_q  <= issue_hint_i;
      sum_ref_q   <= sum_ref_d;
      event_ref_q <= event_ref_d;
      for (int c = 0; c < NumClusters; c++) begin
        older_ref_q[c][1] <= sum_ref_q[c];
        for (int i = 2; i <= DdtDepth; i++) begin
          older_ref_q[c][i] <= older_ref_q[c][i-1];
        end
      end
    end
  end

  // ===========================================================================
  // Own levels of the droop state machine
  // ===========================================================================

  skip_t     [NumClusters-1:0]                  own_skip;
  throttle_t [NumClusters-1:0][CoresPerDrp-1:0] own_throttle;
  logic      [NumClusters-1:0]                  event_register;
  throttle_t [NumClusters-1:0]                  eased;
  logic      [NumClusters-1:0]                  step_due;

  // The droop throttle is the emergency throttle less the eased count of the
  // next state, and a warned core keeps at least the warning throttle.
  for (genvar c = 0; c < NumClusters; c++) begin : g_probe
    droop_state_e                   own_state;
    throttle_t                      own_eased;
    logic         [CoresPerDrp-1:0] own_warning;
    throttle_t                      droop_throttle;
    droop_state_e                   state;
    cycles_t                        timer;
    logic                           flag;

    assign own_skip[c]       = u_drp.g_cluster[c].u_cluster.candidate;
    assign own_state         = u_drp.g_cluster[c].u_cluster.state_d;
    assign own_eased         = u_drp.g_cluster[c].u_cluster.eased_d;
    assign own_warning       = u_drp.g_cluster[c].u_cluster.warning_i;
    assign event_register[c] = u_ddt.g_cluster[c].u_cluster.event_q;

    assign droop_throttle    = (own_state == DroopIdle) ? '0 :
                               (cfg_i.emergency_throttle > own_eased) ?
                               cfg_i.emergency_throttle - own_eased : '0;

    for (genvar k = 0; k < CoresPerDrp; k++) begin : g_core
      assign own_throttle[c][k] = (own_warning[k] && cfg_i.warning_throttle > droop_throttle) ?
                                  cfg_i.warning_throttle : droop_throttle;
    end

    // staircase step of the cycle, with neither N nor E set
    assign eased[c]          = u_drp.g_cluster[c].u_cluster.eased_q;
    assign state             = u_drp.g_cluster[c].u_cluster.state_q;
    assign timer             = u_drp.g_cluster[c].u_cluster.timer_q;
    assign flag              = |emergency[c*MonitorsPerCluster+:MonitorsPerCluster];
    assign step_due[c]       = state == DroopRelease && timer <= cycles_t'(1) &&
                               !emergency_now[c] && !flag;
  end

  // ===========================================================================
  // History
  // ===========================================================================

  logic      [NumClusters-1:0]                  compare_q1;
  logic      [NumClusters-1:0][    SkipW-1:0]   skip_ratio_q1;
  logic      [   NumCores-1:0][ThrottleW-1:0]   throttle_q1;
  throttle_t [NumClusters-1:0]                  eased_q1;
  logic      [NumClusters-1:0]                  step_due_q1;
  logic      [NumClusters-1:0]                  in_force_q1;
  logic      [NumClusters-1:0]                  from_hints_q1;
  skip_t     [NumClusters-1:0]                  set_skip_q1;
  throttle_t [NumClusters-1:0]                  set_throttle_q1;
  skip_t     [NumClusters-1:0]                  pre_skip_q1;
  throttle_t [NumClusters-1:0]                  pre_throttle_q1;
  skip_t     [NumClusters-1:0]                  own_skip_q1;
  throttle_t [NumClusters-1:0][CoresPerDrp-1:0] own_throttle_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_q1      <= '0;
      skip_ratio_q1   <= '0;
      throttle_q1     <= '0;
      eased_q1        <= '0;
      step_due_q1     <= '0;
      in_force_q1     <= '0;
      from_hints_q1   <= '0;
      set_skip_q1     <= '0;
      set_throttle_q1 <= '0;
      pre_skip_q1     <= '0;
      pre_throttle_q1 <= '0;
      own_skip_q1     <= '0;
      own_throttle_q1 <= '0;
    end else begin
      compare_q1      <= emergency_now;
      skip_ratio_q1   <= skip_ratio;
      throttle_q1     <= throttle;
      eased_q1        <= eased;
      step_due_q1     <= step_due;
      pre_skip_q1     <= pre_skip;
      pre_throttle_q1 <= pre_throttle;
      own_skip_q1     <= own_skip;
      own_throttle_q1 <= own_throttle;
      for (int c = 0; c < NumClusters; c++) begin
        in_force_q1[c]     <= event_register[c] && ddt_cfg_i[c].enable;
        from_hints_q1[c]   <= event_ref_q[c] && ddt_cfg_i[c].enable;
        set_skip_q1[c]     <= ddt_cfg_i[c].skip;
        set_throttle_q1[c] <= ddt_cfg_i[c].throttle;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        EventFromHints : assert (event_register[c] == event_ref_q[c]);

        // (a) one edge from the event register, three from the hint flops
        EventOneEdge : assert (!in_force_q1[c] || skip_ratio[c] >= set_skip_q1[c]);
        HintsThreeEdges : assert (!from_hints_q1[c] || skip_ratio[c] >= set_skip_q1[c]);
        PreSkipInForce : assert (skip_ratio[c] >= pre_skip_q1[c]);

        // (b) never below the droop state machine
        OwnSkipInForce : assert (skip_ratio[c] >= own_skip_q1[c]);

        // (c) no fall in a cycle with the same-cycle compare set. The compare
        // is matched to the codes by the droop path job, whose predictor
        // levels are free.
        SkipHoldsOnCompare : assert (!compare_q1[c] || skip_ratio[c] >= skip_ratio_q1[c]);

        // (d) the throttle eases only at an unblocked step of the staircase
        EasedOnlyOnStep : assert (eased[c] <= eased_q1[c] || step_due_q1[c]);
      end
    end

    for (genvar k = 0; k < CoresPerDrp; k++) begin : g_core
      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          EventThrottleOneEdge :
          assert (!in_force_q1[c] || throttle[c*CoresPerDrp+k] >= set_throttle_q1[c]);
          HintsThrottleThreeEdges :
          assert (!from_hints_q1[c] || throttle[c*CoresPerDrp+k] >= set_throttle_q1[c]);
          PreThrottleInForce : assert (throttle[c*CoresPerDrp+k] >= pre_throttle_q1[c]);
          OwnThrottleInForce : assert (throttle[c*CoresPerDrp+k] >= own_throttle_q1[c][k]);
          ThrottleHoldsOnCompare :
          assert (!compare_q1[c] || throttle[c*CoresPerDrp+k] >= throttle_q1[c*CoresPerDrp+k]);
        end
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  for (genvar c = 0; c < NumClusters; c++) begin : g_reach
    ddt_state_e predictor_state;

    assign predictor_state = u_ddt.g_cluster[c].u_cluster.state_q;

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        HintsRaiseEvent : cover (from_hints_q1[c] && set_skip_q1[c] > own_skip_q1[c] &&
                                 set_throttle_q1[c] != '0);
        ReleaseWaitsOnCompare : cover (predictor_state == DdtRelease && compare_q1[c] &&
                                       pre_skip_q1[c] != '0);
        HoldOverridesFall : cover (compare_q1[c] && skip_ratio_q1[c] > own_skip_q1[c] &&
                                   skip_ratio_q1[c] > pre_skip_q1[c]);
        OwnAbovePredictor : cover (busy[c] && predictor_state == DdtHold &&
                                   own_skip_q1[c] > pre_skip_q1[c]);
      end
    end
  end

endmodule
