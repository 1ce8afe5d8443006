// =============================================================================
// droop_formal.sv : proof harness for the monitor compare
// =============================================================================

module droop_formal
  import pmc_pkg::*;
  import pmc_cpm_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic       [NumMonitors-1:0][MonCodeW-1:0] mon_code_i,
    input cfg_cpm_t                                   cfg_i,
    input table_req_t                                 table_i,
    input logic                                       min_clear_i
);

  table_rsp_t                    table_rsp;
  cpm_status_t                   status;
  logic        [NumMonitors-1:0] emergency;
  logic        [NumMonitors-1:0] warning;
  logic        [NumClusters-1:0] emergency_now;

  pmc_cpm u_cpm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mon_code_i     (mon_code_i),
      .cfg_i          (cfg_i),
      .table_i        (table_i),
      .table_o        (table_rsp),
      .min_clear_i    (min_clear_i),
      .emergency_o    (emergency),
      .warning_o      (warning),
      .emergency_now_o(emergency_now),
      .status_o       (status)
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
        emergency_threshold_q[c] <= cfg_i.threshold[c].emergency;
      end
      for (int m = 0; m < NumMonitors; m++) begin
        if (take && table_i.write && (table_i.address == TableAddrW'(m))) begin
          offset_q[m] <= table_i.write_data[MonOffsetW-1:0];
        end
      end
    end
  end

  // The saturating compare and the raw threshold compare are the same
  // function of code, offset and threshold by the compare lemma
  // (droop_compare.sv, proved for every input). Each property uses the form
  // built like the logic it checks, because asking the solver to equate 128
  // differently built adders stalls it.
  logic [NumMonitors-1:0] crossing;
  logic [NumClusters-1:0] crossing_fast;

  always_comb begin
    crossing_fast = '0;
    for (int m = 0; m < NumMonitors; m++) begin
      raw_threshold_t raw;
      raw = raw_threshold(emergency_threshold_q[m/MonitorsPerCluster], offset_q[m]);
      crossing[m] = calibrate(code_q[m], offset_q[m]) <=
          emergency_threshold_q[m/MonitorsPerCluster];
      if (!raw.never && (code_q[m] <= raw.value)) begin
        crossing_fast[m/MonitorsPerCluster] = 1'b1;
      end
    end
  end

  logic [NumMonitors-1:0] crossing_q1;
  logic [NumClusters-1:0] now_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_q1 <= '0;
      now_q1      <= '0;
    end else begin
      crossing_q1 <= crossing;
      now_q1      <= emergency_now;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      table_answer : assert (table_rsp.ready == ready_q);
      flags_follow_compare : assert (emergency == crossing_q1);
    end
  end

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        same_cycle_exact : assert (emergency_now[c] == crossing_fast[c]);
        flags_follow_now :
        assert (!now_q1[c] || (|emergency[c*MonitorsPerCluster+:MonitorsPerCluster]));
      end
    end
  end

endmodule
