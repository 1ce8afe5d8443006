// =============================================================================
// pmc_evt_pwe_tb.sv : telemetry ingest feeding the estimator
// =============================================================================

module pmc_evt_pwe_tb
  import pmc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // telemetry stream
    input  logic                    tlm_tvalid_i,
    output logic                    tlm_tready_o,
    input  logic [            63:0] tlm_tdata_i,
    input  logic                    tlm_tlast_i,
    input  logic [    CoreIdxW-1:0] tlm_tid_i,
    input  logic [IntervalNumW-1:0] tlm_tuser_i,

    // estimator
    input  logic                          enable_i,
    input  cfg_pwe_t                      cfg_i,
    input  oppoint_t    [ NumDomains-1:0] oppoint_i,
    input  thermal_t                      thermal_i,
    input  ldo_core_t   [   NumCores-1:0] ldo_core_i,
    input  leak_table_t                   leak_table_i,
    input  logic                          leak_commit_i,
    output commit_rsp_t                   leak_commit_o,
    input  logic        [NumClusters-1:0] coef_commit_i,
    output commit_rsp_t [NumClusters-1:0] coef_commit_o,
    input  table_req_t                    table_i,
    output table_rsp_t                    table_o,
    output timebase_t                     timebase_o,
    output estimate_t                     estimate_o,
    output pwe_status_t                   status_o,
    output evt_status_t                   evt_status_o
);

  timebase_t timebase;
  record_t   record;
  logic      record_valid;
  logic      record_ready;

  pmc_evt u_evt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tlm_tvalid_i  (tlm_tvalid_i),
      .tlm_tready_o  (tlm_tready_o),
      .tlm_tdata_i   (tlm_tdata_i),
      .tlm_tlast_i   (tlm_tlast_i),
      .tlm_tid_i     (tlm_tid_i),
      .tlm_tuser_i   (tlm_tuser_i),
      .timebase_i    (timebase),
      .record_valid_o(record_valid),
      .record_ready_i(record_ready),
      .record_o      (record),
      .clear_i       (1'b0),
      .status_o      (evt_status_o)
  );

  pmc_pwe u_pwe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .cfg_i         (cfg_i),
      .record_valid_i(record_valid),
      .record_ready_o(record_ready),
      .record_i      (record),
      .oppoint_i     (oppoint_i),
      .thermal_i     (thermal_i),
      .ldo_core_i    (ldo_core_i),
      .leak_table_i  (leak_table_i),
      .leak_commit_i (leak_commit_i),
      .leak_commit_o (leak_commit_o),
      .coef_commit_i (coef_commit_i),
      .coef_commit_o (coef_commit_o),
      .table_i       (table_i),
      .table_o       (table_o),
      .timebase_o    (timebase),
      .estimate_o    (estimate_o),
      .status_o      (status_o)
  );

  assign timebase_o = timebase;

endmodule
