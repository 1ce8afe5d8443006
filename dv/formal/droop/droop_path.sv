// =============================================================================
// droop_path.sv : proof harness for the whole droop path
// =============================================================================

module droop_path
  import pmc_pkg::*;
#(
    parameter  int unsigned NumClusters        = 1,
    parameter  int unsigned MonitorsPerCluster = 2,
    localparam int unsigned NumMonitors        = NumClusters * MonitorsPerCluster,
    localparam int unsigned NumCores           = NumMonitors / MonitorsPerCore,
    localparam int unsigned StatusCodes        = 2 * NumCores + 2 * NumClusters,
    localparam int unsigned DrpStatusW         = NumClusters * ($bits(droop_state_e) + SkipW) + 1
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic           [NumMonitors-1:0][MonCodeW-1:0] mon_code_i,
    input cpm_threshold_t [NumClusters-1:0]               threshold_i,
    input cfg_drp_t                                        cfg_i,
    input table_req_t                                      table_i,
    input logic                                            min_clear_i,
    input logic           [NumClusters-1:0]               div_failed_i,
    input logic           [NumClusters-1:0][    SkipW-1:0] pre_skip_i,
    input logic           [NumClusters-1:0][ThrottleW-1:0] pre_throttle_i,
    input logic           [NumClusters-1:0][    SkipW-1:0] pre_skip_in_force_i
);

  localparam int unsigned SumW = MonCodeW + 2;

  table_rsp_t                                    table_rsp;
  mon_code_t  [StatusCodes-1:0]                  cpm_status;
  logic       [NumMonitors-1:0]                  emergency;
  logic       [NumMonitors-1:0]                  warning;
  logic       [NumClusters-1:0]                  emergency_now;
  logic       [NumClusters-1:0][    SkipW-1:0]   skip_ratio;
  logic       [   NumCores-1:0][ThrottleW-1:0]   throttle;
  logic       [NumClusters-1:0]                  busy;
  logic       [ DrpStatusW-1:0]                  drp_status;

  // ===========================================================================
  // Droop pair, wired as in the top level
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
      .pre_skip_i         (pre_skip_i),
      .pre_throttle_i     (pre_throttle_i),
      .pre_skip_in_force_i(pre_skip_in_force_i),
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
  // Reference crossing from the ports
  // ===========================================================================

  // input flops, threshold copy and offsets as the monitor section states them
  mon_code_t      [NumMonitors-1:0] code_q;
  cpm_threshold_t [NumClusters-1:0] threshold_q;
  mon_offset_t    [NumMonitors-1:0] offset_q;
  logic                             table_take;

  assign table_take = table_i.valid && !table_rsp.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q      <= '1;
      threshold_q <= '0;
      offset_q    <= '0;
    end else begin
      code_q      <= mon_code_i;
      threshold_q <= threshold_i;
      for (int m = 0; m < NumMonitors; m++) begin
        if (table_take && table_i.write && table_i.address == TableAddrW'(m)) begin
          offset_q[m] <= mon_offset_t'(table_i.write_data[MonOffsetW-1:0]);
        end
      end
    end
  end

  logic [NumClusters-1:0] crossing;

  always_comb begin
    crossing = '0;
    for (int m = 0; m < NumMonitors; m++) begin
      logic signed [SumW-1:0] sum;
      mon_code_t              calibrated;
      sum = $signed({2'b00, code_q[m]}) + SumW'(offset_q[m]);
      if (sum < 0) begin
        calibrated = '0;
      end else if (sum > $signed(SumW'(255))) begin
        calibrated = '1;
      end else begin
        calibrated = sum[MonCodeW-1:0];
      end
      if (calibrated <= threshold_q[m/MonitorsPerCluster].emergency) begin
        crossing[m/MonitorsPerCluster] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // History
  // ===========================================================================

  throttle_t [NumClusters-1:0]                eased;
  logic      [NumClusters-1:0]                step_due;
  logic      [NumClusters-1:0]                crossing_q1;
  logic      [NumClusters-1:0]                crossing_q2;
  logic      [NumClusters-1:0][    SkipW-1:0] skip_q1;
  logic      [   NumCores-1:0][ThrottleW-1:0] throttle_q1;
  throttle_t [NumClusters-1:0]                eased_q1;
  logic      [NumClusters-1:0]                step_due_q1;
  skip_t                                      level_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_q1 <= '0;
      crossing_q2 <= '0;
      skip_q1     <= '0;
      throttle_q1 <= '0;
      eased_q1    <= '0;
      step_due_q1 <= '0;
      level_q1    <= '0;
    end else begin
      crossing_q1 <= crossing;
      crossing_q2 <= crossing_q1;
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

  // The flag E of cycle t is the crossing of cycle t-1, so a step is due
  // only with neither the crossing nor its registered copy set.
  for (genvar c = 0; c < NumClusters; c++) begin : g_probe
    droop_state_e state;
    cycles_t      timer;

    assign eased[c]    = u_drp.g_cluster[c].u_cluster.eased_q;
    assign state       = u_drp.g_cluster[c].u_cluster.state_q;
    assign timer       = u_drp.g_cluster[c].u_cluster.timer_q;
    assign step_due[c] = state == DroopRelease && timer <= cycles_t'(1) && !crossing[c] &&
                         !crossing_q1[c];
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        PathTwoEdges : assert (!crossing_q2[c] || (skip_ratio[c] >= level_q1));
        SkipNeverFalls : assert (!crossing_q1[c] || (skip_ratio[c] >= skip_q1[c]));
        EasedOnlyOnStep : assert (eased[c] <= eased_q1[c] || step_due_q1[c]);
      end
    end
  end

  for (genvar k = 0; k < NumCores; k++) begin : g_core
    localparam int unsigned Cluster = k * MonitorsPerCore / MonitorsPerCluster;

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        ThrottleNeverFalls : assert (!crossing_q1[Cluster] || (throttle[k] >= throttle_q1[k]));
      end
    end
  end

endmodule
