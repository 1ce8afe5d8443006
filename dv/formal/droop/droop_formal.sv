// =============================================================================
// droop_formal.sv : proof harness for the droop path
// =============================================================================

module droop_formal
  import pmc_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic [NumMonitors-1:0][MonCodeW-1:0] mon_code_i,
  input  cfg_cpm_t                             cfg_cpm_i,
  input  cfg_drp_t                             cfg_drp_i,
  input  table_req_t                           table_i,
  input  logic                                 min_clear_i,
  input  logic [NumClusters-1:0]               div_failed_i
);

  `include "pmc_assert.svh"

  table_rsp_t                         table_rsp;
  cpm_status_t                        cpm_status;
  drp_status_t                        drp_status;
  logic [NumMonitors-1:0]             mon_emergency;
  logic [NumMonitors-1:0]             mon_warning;
  logic [NumClusters-1:0]             emergency_now;
  logic [NumClusters-1:0][SkipW-1:0]  skip_ratio;
  logic [NumCores-1:0][ThrottleW-1:0] throttle;
  logic [NumClusters-1:0]             busy;

  // ===========================================================================
  // Droop pair
  // ===========================================================================

  pmc_cpm u_cpm (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mon_code_i      (mon_code_i),
    .cfg_i           (cfg_cpm_i),
    .table_i         (table_i),
    .table_o         (table_rsp),
    .min_clear_i     (min_clear_i),
    .emergency_o     (mon_emergency),
    .warning_o       (mon_warning),
    .emergency_now_o (emergency_now),
    .status_o        (cpm_status)
  );

  pmc_drp u_drp (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_drp_i),
    .emergency_i     (mon_emergency),
    .warning_i       (mon_warning),
    .emergency_now_i (emergency_now),
    .div_failed_i    (div_failed_i),
    .skip_ratio_o    (skip_ratio),
    .throttle_o      (throttle),
    .busy_o          (busy),
    .status_o        (drp_status)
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
  // Reference compare from the ports
  // ===========================================================================

  mon_code_t   [NumMonitors-1:0] code_q;
  mon_offset_t [NumMonitors-1:0] offset_q;
  mon_code_t   [NumClusters-1:0] emergency_threshold_q;
  logic                          ready_q;
  logic                          take;
  logic        [NumClusters-1:0] crossing;

  assign take = table_i.valid && !ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q                <= {NumMonitors{8'hFF}};
      offset_q              <= '0;
      emergency_threshold_q <= '0;
      ready_q               <= 1'b0;
    end else begin
      code_q  <= mon_code_i;
      ready_q <= take;
      for (int c = 0; c < NumClusters; c++) begin
        emergency_threshold_q[c] <= cfg_cpm_i.threshold[c].emergency;
      end
      if (take && table_i.write && (table_i.address < TableAddrW'(NumMonitors))) begin
        offset_q[table_i.address[MonitorIdxW-1:0]] <= table_i.write_data[MonOffsetW-1:0];
      end
    end
  end

  always_comb begin
    crossing = '0;
    for (int m = 0; m < NumMonitors; m++) begin
      logic signed [MonCodeW+1:0] sum;
      logic        [MonCodeW-1:0] calibrated;
      sum = $signed({2'b00, code_q[m]}) + (MonCodeW + 2)'(offset_q[m]);
      if (sum < 0) begin
        calibrated = '0;
      end else if (sum > 255) begin
        calibrated = 8'hFF;
      end else begin
        calibrated = sum[MonCodeW-1:0];
      end
      if (calibrated <= emergency_threshold_q[m/MonitorsPerCluster]) begin
        crossing[m/MonitorsPerCluster] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // History for the properties
  // ===========================================================================

  logic [NumClusters-1:0]             crossing_q1;
  logic [NumClusters-1:0]             crossing_q2;
  logic [NumClusters-1:0][SkipW-1:0]  skip_q1;
  skip_t                              level_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_q1 <= '0;
      crossing_q2 <= '0;
      skip_q1     <= '0;
      level_q1    <= '0;
    end else begin
      crossing_q1 <= crossing;
      crossing_q2 <= crossing_q1;
      skip_q1     <= skip_ratio;
      level_q1    <= cfg_drp_i.emergency_level;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      table_answer : assert (table_rsp.ready == ready_q);
    end
  end

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        same_cycle_exact : assert (emergency_now[c] == crossing[c]);
        path_two_edges : assert (!crossing_q2[c] || (skip_ratio[c] >= level_q1));
        skip_never_falls : assert (!crossing_q1[c] || (skip_ratio[c] >= skip_q1[c]));
      end
    end
  end

endmodule
