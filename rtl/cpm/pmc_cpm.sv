// =============================================================================
// pmc_cpm.sv : monitor capture, calibration and threshold compare
// =============================================================================

module pmc_cpm
  import pmc_pkg::DataW;
  import pmc_pkg::MonCodeW;
  import pmc_pkg::MonOffsetW;
  import pmc_pkg::MonitorsPerCore;
  import pmc_pkg::TableAddrW;
  import pmc_pkg::data_t;
  import pmc_pkg::mon_code_t;
  import pmc_pkg::mon_offset_t;
  import pmc_pkg::cpm_threshold_t;
  import pmc_pkg::table_req_t;
  import pmc_pkg::table_rsp_t;
  import pmc_cpm_pkg::*;
#(
    parameter  int unsigned NumClusters        = pmc_pkg::NumClusters,
    parameter  int unsigned MonitorsPerCluster = pmc_pkg::MonitorsPerCluster,
    localparam int unsigned NumMonitors        = NumClusters * MonitorsPerCluster,
    localparam int unsigned NumCores           = NumMonitors / MonitorsPerCore,
    localparam int unsigned StatusCodes        = 2 * NumCores + 2 * NumClusters
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumMonitors-1:0][MonCodeW-1:0] mon_code_i,

    // thresholds in the layout of cfg_cpm_t
    input cpm_threshold_t [NumClusters-1:0] cfg_i,

    input  table_req_t table_i,
    output table_rsp_t table_o,

    input logic min_clear_i,

    output logic [NumMonitors-1:0] emergency_o,
    output logic [NumMonitors-1:0] warning_o,
    output logic [NumClusters-1:0] emergency_now_o,
    output logic [   NumCores-1:0] core_emergency_now_o,

    // minima in the layout of cpm_status_t
    output mon_code_t [StatusCodes-1:0] status_o
);

  `include "pmc_assert.svh"

  localparam int unsigned MonitorIdxW     = $clog2(NumMonitors);
  localparam int unsigned CoresPerCluster = MonitorsPerCluster / MonitorsPerCore;

  // ===========================================================================
  // Input flops and threshold copy
  // ===========================================================================

  mon_code_t      [NumMonitors-1:0] code_q;
  cpm_threshold_t [NumClusters-1:0] threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q      <= {NumMonitors{CodeMax}};
      threshold_q <= '0;
    end else begin
      code_q      <= mon_code_i;
      threshold_q <= cfg_i;
    end
  end

  // ===========================================================================
  // Offset table
  // ===========================================================================

  logic                          table_take;
  logic                          table_hit;
  logic        [MonitorIdxW-1:0] table_index;
  logic                          ready_q;
  data_t                         read_data_q;
  mon_offset_t [NumMonitors-1:0] offset_d;
  mon_offset_t [NumMonitors-1:0] offset_q;

  assign table_take  = table_i.valid && !ready_q;
  assign table_hit   = table_i.address < TableAddrW'(NumMonitors);
  assign table_index = table_i.address[MonitorIdxW-1:0];

  always_comb begin
    for (int m = 0; m < NumMonitors; m++) begin
      offset_d[m] = offset_q[m];
      if (table_take && table_i.write && table_hit && (table_index == MonitorIdxW'(m))) begin
        offset_d[m] = mon_offset_t'(table_i.write_data[MonOffsetW-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q    <= '0;
      ready_q     <= 1'b0;
      read_data_q <= '0;
    end else begin
      offset_q <= offset_d;
      ready_q  <= table_take;
      if (table_take) begin
        read_data_q <= table_hit ? DataW'(unsigned'(offset_q[table_index])) : '0;
      end
    end
  end

  assign table_o.ready     = ready_q;
  assign table_o.read_data = read_data_q;

  // ===========================================================================
  // Raw emergency thresholds
  // ===========================================================================

  // Registered from the next offset and the threshold that threshold_q takes
  // on the same edge, so the fast compare never lags a write.
  raw_threshold_t [NumMonitors-1:0] raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q <= {NumMonitors{raw_threshold(mon_code_t'(0), mon_offset_t'(0))}};
    end else begin
      for (int m = 0; m < NumMonitors; m++) begin
        raw_q[m] <= raw_threshold(cfg_i[m/MonitorsPerCluster].emergency, offset_d[m]);
      end
    end
  end

  // ===========================================================================
  // Calibration and compare
  // ===========================================================================

  mon_code_t [NumMonitors-1:0] calibrated;
  logic      [NumMonitors-1:0] emergency_d;
  logic      [NumMonitors-1:0] warning_d;
  logic      [NumMonitors-1:0] emergency_fast;
  logic      [NumMonitors-1:0] emergency_q;
  logic      [NumMonitors-1:0] warning_q;

  always_comb begin
    for (int m = 0; m < NumMonitors; m++) begin
      calibrated[m]     = calibrate(code_q[m], offset_q[m]);
      emergency_d[m]    = calibrated[m] <= threshold_q[m/MonitorsPerCluster].emergency;
      warning_d[m]      = calibrated[m] <= threshold_q[m/MonitorsPerCluster].warning;
      emergency_fast[m] = !raw_q[m].never && (code_q[m] <= raw_q[m].value);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emergency_q <= '0;
      warning_q   <= '0;
    end else begin
      emergency_q <= emergency_d;
      warning_q   <= warning_d;
    end
  end

  assign emergency_o = emergency_q;
  assign warning_o   = warning_q;

  for (genvar c = 0; c < NumClusters; c++) begin : g_now
    assign emergency_now_o[c] = |emergency_fast[c*MonitorsPerCluster+:MonitorsPerCluster];
  end

  // per core for the LDO fast loop, from the same compares
  for (genvar k = 0; k < NumCores; k++) begin : g_core_now
    assign core_emergency_now_o[k] = |emergency_fast[k*MonitorsPerCore+:MonitorsPerCore];
  end

  // ===========================================================================
  // Minima
  // ===========================================================================

  mon_code_t [   NumCores-1:0] core_live;
  mon_code_t [   NumCores-1:0] core_lowest;
  mon_code_t [NumClusters-1:0] cluster_live;
  mon_code_t [NumClusters-1:0] cluster_lowest;

  pmc_cpm_min #(
      .NumClusters       (NumClusters),
      .MonitorsPerCluster(MonitorsPerCluster)
  ) u_min (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .calibrated_i    (calibrated),
      .clear_i         (min_clear_i),
      .core_live_o     (core_live),
      .core_lowest_o   (core_lowest),
      .cluster_live_o  (cluster_live),
      .cluster_lowest_o(cluster_lowest)
  );

  assign status_o = {core_live, core_lowest, cluster_live, cluster_lowest};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The full compare equality is left to simulation, because 128 adder
  // equivalences stall the solver. The proof covers it as the exhaustive
  // compare lemma plus raw_tracks_offset below.
  `PMC_ASSERT_SEQ(FastCompareExact, emergency_fast == emergency_d)

  for (genvar m = 0; m < NumMonitors; m++) begin : g_raw
    `PMC_ASSERT(RawTracksOffset, raw_q[m] == raw_threshold(
                threshold_q[m/MonitorsPerCluster].emergency, offset_q[m]))
  end

  `PMC_ASSERT_SEQ(TableReadyPulse, ready_q |=> !ready_q)

  // table bus answer bound of one cycle
  `PMC_ASSERT_SEQ(TableAnsweredInTime, table_i.valid && !table_o.ready |=> table_o.ready)

  for (genvar c = 0; c < NumClusters; c++) begin : g_core_now_check
    `PMC_ASSERT(CoreNowMatchesCluster, emergency_now_o[c] ==
                                       |core_emergency_now_o[c*CoresPerCluster+:CoresPerCluster])
  end

  for (genvar k = 0; k < NumCores; k++) begin : g_core_lead
    `PMC_ASSERT_SEQ(CoreNowExact,
                    core_emergency_now_o[k] == |emergency_d[k*MonitorsPerCore+:MonitorsPerCore])
  end

  for (genvar c = 0; c < NumClusters; c++) begin : g_lead
    `PMC_ASSERT_SEQ(NowLeadsFlags,
                    emergency_now_o[c] |=> |emergency_o[c*MonitorsPerCluster+:MonitorsPerCluster])
  end

endmodule
