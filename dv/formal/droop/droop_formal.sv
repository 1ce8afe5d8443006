// =============================================================================
// droop_formal.sv : proof harness for the monitor state
// =============================================================================

module droop_formal
  import pmc_pkg::*;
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

  // RawTracksOffset and the other checks of pmc_cpm are the properties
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

endmodule
