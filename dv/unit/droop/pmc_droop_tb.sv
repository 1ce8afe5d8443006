// =============================================================================
// pmc_droop_tb.sv : droop path and predictor wrapper with flat ports
// =============================================================================

module pmc_droop_tb
  import pmc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumMonitors*MonCodeW-1:0] mon_code_i,
    input logic [NumClusters*MonCodeW-1:0] warning_threshold_i,
    input logic [NumClusters*MonCodeW-1:0] emergency_threshold_i,

    input logic [    SkipW-1:0] emergency_level_i,
    input logic [   CycleW-1:0] hold_i,
    input logic [    SkipW-1:0] release_step_i,
    input logic [   CycleW-1:0] dwell_i,
    input logic [    SkipW-1:0] escalate_step_i,
    input logic [ThrottleW-1:0] emergency_throttle_i,
    input logic [ThrottleW-1:0] warning_throttle_i,
    input logic [    SkipW-1:0] fallback_i,
    input logic [ThrottleW-1:0] throttle_step_i,

    input  logic                  table_valid_i,
    input  logic                  table_write_i,
    input  logic [TableAddrW-1:0] table_address_i,
    input  logic [     DataW-1:0] table_write_data_i,
    output logic                  table_ready_o,
    output logic [     DataW-1:0] table_read_data_o,

    input logic                   min_clear_i,
    input logic [NumClusters-1:0] div_failed_i,

    input logic [   NumCores*HintW-1:0] issue_hint_i,
    input logic [        NumClusters-1:0] ddt_enable_i,
    input logic [NumClusters*WindowW-1:0] ddt_window_i,
    input logic [NumClusters*HintSumW-1:0] ddt_rise_i,
    input logic [NumClusters*HintSumW-1:0] ddt_level_i,
    input logic [NumClusters*ThrottleW-1:0] ddt_throttle_i,
    input logic [  NumClusters*SkipW-1:0] ddt_skip_i,
    input logic [ NumClusters*CycleW-1:0] ddt_hold_i,
    input logic [ NumClusters*CycleW-1:0] ddt_dwell_i,
    input logic [        NumClusters-1:0] ddt_clear_i,

    output logic [         NumMonitors-1:0] emergency_o,
    output logic [         NumMonitors-1:0] warning_o,
    output logic [         NumClusters-1:0] emergency_now_o,
    output logic [   NumCores*MonCodeW-1:0] core_live_o,
    output logic [   NumCores*MonCodeW-1:0] core_lowest_o,
    output logic [NumClusters*MonCodeW-1:0] cluster_live_o,
    output logic [NumClusters*MonCodeW-1:0] cluster_lowest_o,

    output logic [ NumClusters*SkipW-1:0] skip_ratio_o,
    output logic [NumCores*ThrottleW-1:0] throttle_o,
    output logic [       NumClusters-1:0] busy_o,
    output logic [     NumClusters*2-1:0] state_o,
    output logic [ NumClusters*SkipW-1:0] status_skip_o,
    output logic                          droop_event_o,

    output logic [         NumClusters*2-1:0] ddt_state_o,
    output logic [     NumClusters*SkipW-1:0] ddt_pre_skip_o,
    output logic [ NumClusters*ThrottleW-1:0] ddt_pre_throttle_o,
    output logic [NumClusters*EventCountW-1:0] ddt_events_o,
    output logic [           NumClusters-1:0] ddt_active_o
);

  cfg_cpm_t                                     cfg_cpm;
  cfg_drp_t                                     cfg_drp;
  table_req_t                                   table_req;
  table_rsp_t                                   table_rsp;
  cpm_status_t                                  cpm_status;
  drp_status_t                                  drp_status;

  logic        [NumMonitors-1:0]                mon_emergency;
  logic        [NumMonitors-1:0]                mon_warning;
  logic        [NumClusters-1:0]                cluster_emergency_now;
  logic        [NumClusters-1:0][    SkipW-1:0] skip_ratio;
  logic        [   NumCores-1:0][ThrottleW-1:0] throttle;
  ddt_cluster_t [NumClusters-1:0]               cfg_ddt;
  ddt_status_t                                  ddt_status;
  logic        [NumClusters-1:0][    SkipW-1:0] pre_skip;
  logic        [NumClusters-1:0][ThrottleW-1:0] pre_throttle;
  logic        [NumClusters-1:0][    SkipW-1:0] pre_skip_in_force;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  for (genvar c = 0; c < NumClusters; c++) begin : g_threshold
    assign cfg_cpm.threshold[c].warning   = warning_threshold_i[c*MonCodeW+:MonCodeW];
    assign cfg_cpm.threshold[c].emergency = emergency_threshold_i[c*MonCodeW+:MonCodeW];
  end

  assign cfg_drp.emergency_level    = emergency_level_i;
  assign cfg_drp.hold               = hold_i;
  assign cfg_drp.release_step       = release_step_i;
  assign cfg_drp.dwell              = dwell_i;
  assign cfg_drp.escalate_step      = escalate_step_i;
  assign cfg_drp.emergency_throttle = emergency_throttle_i;
  assign cfg_drp.warning_throttle   = warning_throttle_i;
  assign cfg_drp.fallback           = fallback_i;
  assign cfg_drp.throttle_step      = throttle_step_i;

  for (genvar c = 0; c < NumClusters; c++) begin : g_ddt
    assign cfg_ddt[c].enable   = ddt_enable_i[c];
    assign cfg_ddt[c].window   = ddt_window_i[c*WindowW+:WindowW];
    assign cfg_ddt[c].rise     = ddt_rise_i[c*HintSumW+:HintSumW];
    assign cfg_ddt[c].level    = ddt_level_i[c*HintSumW+:HintSumW];
    assign cfg_ddt[c].throttle = ddt_throttle_i[c*ThrottleW+:ThrottleW];
    assign cfg_ddt[c].skip     = ddt_skip_i[c*SkipW+:SkipW];
    assign cfg_ddt[c].hold     = ddt_hold_i[c*CycleW+:CycleW];
    assign cfg_ddt[c].dwell    = ddt_dwell_i[c*CycleW+:CycleW];
  end

  assign table_req.valid            = table_valid_i;
  assign table_req.write            = table_write_i;
  assign table_req.address          = table_address_i;
  assign table_req.write_data       = table_write_data_i;

  // ===========================================================================
  // Droop pair, wired as in the top level
  // ===========================================================================

  pmc_cpm u_cpm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mon_code_i     (mon_code_i),
      .cfg_i          (cfg_cpm),
      .table_i        (table_req),
      .table_o        (table_rsp),
      .min_clear_i    (min_clear_i),
      .emergency_o    (mon_emergency),
      .warning_o      (mon_warning),
      .emergency_now_o(cluster_emergency_now),
      .status_o       (cpm_status)
  );

  pmc_drp u_drp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_drp),
      .emergency_i        (mon_emergency),
      .warning_i          (mon_warning),
      .emergency_now_i    (cluster_emergency_now),
      .div_failed_i       (div_failed_i),
      .pre_skip_i         (pre_skip),
      .pre_throttle_i     (pre_throttle),
      .pre_skip_in_force_i(pre_skip_in_force),
      .skip_ratio_o       (skip_ratio),
      .throttle_o         (throttle),
      .busy_o             (busy_o),
      .status_o           (drp_status)
  );

  pmc_ddt u_ddt (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .issue_hint_i       (issue_hint_i),
      .cfg_i              (cfg_ddt),
      .emergency_now_i    (cluster_emergency_now),
      .clear_i            (ddt_clear_i),
      .pre_skip_o         (pre_skip),
      .pre_throttle_o     (pre_throttle),
      .active_o           (ddt_active_o),
      .pre_skip_in_force_o(pre_skip_in_force),
      .status_o           (ddt_status)
  );

  // ===========================================================================
  // Flat outputs
  // ===========================================================================

  assign table_ready_o     = table_rsp.ready;
  assign table_read_data_o = table_rsp.read_data;
  assign emergency_o       = mon_emergency;
  assign warning_o         = mon_warning;
  assign emergency_now_o   = cluster_emergency_now;
  assign core_live_o       = cpm_status.core_live;
  assign core_lowest_o     = cpm_status.core_lowest;
  assign cluster_live_o    = cpm_status.cluster_live;
  assign cluster_lowest_o  = cpm_status.cluster_lowest;
  assign skip_ratio_o      = skip_ratio;
  assign throttle_o        = throttle;
  assign state_o           = drp_status.state;
  assign status_skip_o     = drp_status.skip;
  assign droop_event_o     = drp_status.droop_event;
  assign ddt_state_o        = ddt_status.state;
  assign ddt_pre_skip_o     = ddt_status.pre_skip;
  assign ddt_pre_throttle_o = ddt_status.pre_throttle;
  assign ddt_events_o       = ddt_status.events;

endmodule
