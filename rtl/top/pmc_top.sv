// =============================================================================
// pmc_top.sv : power-capping and droop-response controller top level
// =============================================================================

module pmc_top
  import pmc_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // APB4 slave
  input  logic                                psel_i,
  input  logic                                penable_i,
  input  logic [pmc_reg_pkg::AddrW-1:0]       paddr_i,
  input  logic                                pwrite_i,
  input  logic [31:0]                         pwdata_i,
  input  logic [3:0]                          pstrb_i,
  input  logic [2:0]                          pprot_i,
  output logic                                pready_o,
  output logic [31:0]                         prdata_o,
  output logic                                pslverr_o,
  output logic                                irq_o,

  // interval broadcast
  output logic                                interval_strobe_o,
  output logic [IntervalNumW-1:0]             interval_number_o,

  // telemetry stream
  input  logic                                tlm_tvalid_i,
  output logic                                tlm_tready_o,
  input  logic [63:0]                         tlm_tdata_i,
  input  logic                                tlm_tlast_i,
  input  logic [CoreIdxW-1:0]                 tlm_tid_i,
  input  logic [IntervalNumW-1:0]             tlm_tuser_i,

  // thermal sensor stream
  input  logic                                ths_tvalid_i,
  output logic                                ths_tready_o,
  input  logic [31:0]                         ths_tdata_i,

  // timing-margin monitors
  input  logic [NumMonitors-1:0][MonCodeW-1:0] mon_code_i,

  // issue-rate hints
  input  logic [NumCores-1:0][HintW-1:0]      issue_hint_i,

  // clock skip and issue throttle
  output logic [NumClusters-1:0][SkipW-1:0]   skip_ratio_o,
  output logic [NumCores-1:0][ThrottleW-1:0]  throttle_o,

  // clock divider handshake
  output logic [NumDomains-1:0]               div_req_o,
  output logic [NumDomains-1:0][DivW-1:0]     div_value_o,
  input  logic [NumDomains-1:0]               div_ack_i,
  input  logic [NumDomains-1:0][DivW-1:0]     div_ack_value_i,

  // regulator request and acknowledge
  output logic                                vr_req_valid_o,
  input  logic                                vr_req_ready_i,
  output logic [RailW-1:0]                    vr_req_rail_o,
  output logic [VidW-1:0]                     vr_req_vid_o,
  output logic [TagW-1:0]                     vr_req_tag_o,
  input  logic                                vr_ack_valid_i,
  input  logic [RailW-1:0]                    vr_ack_rail_i,
  input  logic [TagW-1:0]                     vr_ack_tag_i,

  // regulator alert, asynchronous
  input  logic                                vr_alert_i,

  // critical thermal trip
  output logic                                crit_trip_o,

  // per-core LDO comparators, legs and reference
  input  logic [NumCores-1:0][LdoCmpW-1:0]    ldo_cmp_i,
  output logic [NumCores-1:0][LegW-1:0]       ldo_legs_o,
  output logic [NumCores-1:0][VidW-1:0]       ldo_vref_o,

  // socket budget exchange
  output logic                                sbx_tx_tvalid_o,
  input  logic                                sbx_tx_tready_i,
  output logic [63:0]                         sbx_tx_tdata_o,
  input  logic                                sbx_rx_tvalid_i,
  output logic                                sbx_rx_tready_o,
  input  logic [63:0]                         sbx_rx_tdata_i,
  input  logic [1:0]                          sbx_socket_i,
  input  logic [2:0]                          sbx_count_i
);

  `include "pmc_assert.svh"

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  pmc_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ===========================================================================
  // Inter-unit signals
  // ===========================================================================

  logic                                enable;

  cfg_pwe_t                            cfg_pwe;
  cfg_tsn_t                            cfg_tsn;
  cfg_lim_t                            cfg_lim;
  cfg_seq_t                            cfg_seq;
  cfg_cpm_t                            cfg_cpm;
  cfg_drp_t                            cfg_drp;
  cfg_ddt_t                            cfg_ddt;
  cfg_vtr_t                            cfg_vtr;
  cfg_ldo_t                            cfg_ldo;
  pmc_sbx_pkg::sbx_cfg_t               cfg_sbx;

  leak_table_t                         leak_table;
  logic                                leak_commit;
  commit_rsp_t                         leak_commit_rsp;
  budget_table_t                       budget_table;
  logic                                budget_commit;
  commit_rsp_t                         budget_commit_rsp;
  logic [NumDomains-1:0]               pst_commit;
  commit_rsp_t [NumDomains-1:0]        pst_commit_rsp;
  logic [NumClusters-1:0]              coef_commit;
  commit_rsp_t [NumClusters-1:0]       coef_commit_rsp;

  table_req_t                          coef_table_req;
  table_rsp_t                          coef_table_rsp;
  table_req_t                          pst_table_req;
  table_rsp_t                          pst_table_rsp;
  table_req_t                          cal_table_req;
  table_rsp_t                          cal_table_rsp;
  table_req_t                          offset_table_req;
  table_rsp_t                          offset_table_rsp;

  logic                                evt_clear;
  logic                                tsn_clear;
  logic                                seq_clear;
  logic [3*NumDomains-1:0]             seq_error_clear;
  logic                                cpm_min_clear;
  logic                                snapshot;
  logic [NumClusters-1:0]              ddt_clear;
  logic [NumClusters-1:0]              vtr_clear;
  logic [NumCores-1:0]                 ldo_fault_clear;
  logic [NumClusters-1:0]              ldo_clear;

  timebase_t                           timebase;
  record_t                             record;
  logic                                record_valid;
  logic                                record_ready;
  estimate_t                           estimate;
  thermal_t                            thermal;
  budget_req_t                         budget_req;
  budget_sum_t                         floor_sum;
  grants_t                             grants;
  oppoint_t [NumDomains-1:0]           oppoint;
  budget_t [NumDomains-1:0]            demand;
  // The uncore has no clock skip, so its divider failure is seen by software
  // through SEQ_ERROR only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumDomains-1:0]               div_failed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumClusters-1:0]              droop_busy;
  logic [NumDomains-1:0]               vid_falling;

  logic [NumMonitors-1:0]              mon_emergency;
  logic [NumMonitors-1:0]              mon_warning;
  logic [NumClusters-1:0]              cluster_emergency_now;
  logic [NumCores-1:0]                 core_emergency_now;

  logic [NumClusters-1:0][SkipW-1:0]   pre_skip;
  logic [NumClusters-1:0][SkipW-1:0]   pre_skip_in_force;
  logic [NumClusters-1:0][ThrottleW-1:0] pre_throttle;
  logic [NumClusters-1:0]              predict_active;
  logic [NumCores-1:0][HintW-1:0]      hint_captured;

  evt_status_t                         evt_status;
  pwe_status_t                         pwe_status;
  tsn_status_t                         tsn_status;
  lim_status_t                         lim_status;
  bud_status_t                         bud_status;
  seq_status_t                         seq_status;
  acc_status_t                         acc_status;
  cpm_status_t                         cpm_status;
  drp_status_t                         drp_status;
  ddt_status_t                         ddt_status;
  vtr_status_t                         vtr_status;
  ldo_status_t                         ldo_status;
  pmc_sbx_pkg::sbx_status_t            sbx_status;

  budget_t                             sbx_ceiling;
  logic                                sbx_active;
  budget_t                             socket_demand;

  trim_cmd_e [NumClusters-1:0]         trim_cmd;
  // The uncore entry of the trim state has no reader, because the uncore has
  // no monitors and is never trimmed.
  /* verilator lint_off UNUSEDSIGNAL */
  seq_trim_t [NumDomains-1:0]          seq_trim;
  /* verilator lint_on UNUSEDSIGNAL */

  vtr_window_t [NumClusters-1:0]       vtr_window;
  logic [NumClusters-1:0]              ldo_transfer_ok;
  logic [NumClusters-1:0]              ldo_bypass;
  ldo_core_t [NumCores-1:0]            ldo_core;
  // The uncore has no LDOs, so its hold bit has no reader.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumDomains-1:0]               ldo_hold;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Register block
  // ===========================================================================

  pmc_reg u_reg (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .psel_i              (psel_i),
    .penable_i           (penable_i),
    .paddr_i             (paddr_i),
    .pwrite_i            (pwrite_i),
    .pwdata_i            (pwdata_i),
    .pstrb_i             (pstrb_i),
    .pprot_i             (pprot_i),
    .pready_o            (pready_o),
    .prdata_o            (prdata_o),
    .pslverr_o           (pslverr_o),
    .irq_o               (irq_o),
    .enable_o            (enable),
    .cfg_pwe_o           (cfg_pwe),
    .cfg_tsn_o           (cfg_tsn),
    .cfg_lim_o           (cfg_lim),
    .cfg_seq_o           (cfg_seq),
    .cfg_cpm_o           (cfg_cpm),
    .cfg_drp_o           (cfg_drp),
    .cfg_ddt_o           (cfg_ddt),
    .cfg_vtr_o           (cfg_vtr),
    .cfg_ldo_o           (cfg_ldo),
    .cfg_sbx_o           (cfg_sbx),
    .leak_table_o        (leak_table),
    .leak_commit_o       (leak_commit),
    .leak_commit_i       (leak_commit_rsp),
    .budget_table_o      (budget_table),
    .budget_commit_o     (budget_commit),
    .budget_commit_i     (budget_commit_rsp),
    .pst_commit_o        (pst_commit),
    .pst_commit_i        (pst_commit_rsp),
    .coef_commit_o       (coef_commit),
    .coef_commit_i       (coef_commit_rsp),
    .coef_table_o        (coef_table_req),
    .coef_table_i        (coef_table_rsp),
    .pst_table_o         (pst_table_req),
    .pst_table_i         (pst_table_rsp),
    .cal_table_o         (cal_table_req),
    .cal_table_i         (cal_table_rsp),
    .offset_table_o      (offset_table_req),
    .offset_table_i      (offset_table_rsp),
    .evt_clear_o         (evt_clear),
    .tsn_clear_o         (tsn_clear),
    .seq_clear_o         (seq_clear),
    .seq_error_clear_o   (seq_error_clear),
    .cpm_min_clear_o     (cpm_min_clear),
    .snapshot_o          (snapshot),
    .ddt_clear_o         (ddt_clear),
    .vtr_clear_o         (vtr_clear),
    .ldo_fault_clear_o   (ldo_fault_clear),
    .ldo_clear_o         (ldo_clear),
    .evt_status_i        (evt_status),
    .pwe_status_i        (pwe_status),
    .estimate_i          (estimate),
    .thermal_i           (thermal),
    .tsn_status_i        (tsn_status),
    .lim_status_i        (lim_status),
    .bud_status_i        (bud_status),
    .grants_i            (grants),
    .seq_status_i        (seq_status),
    .acc_status_i        (acc_status),
    .cpm_status_i        (cpm_status),
    .drp_status_i        (drp_status),
    .ddt_status_i        (ddt_status),
    .seq_trim_i          (seq_trim[NumClusters-1:0]),
    .vtr_status_i        (vtr_status),
    .ldo_status_i        (ldo_status),
    .ldo_bypass_i        (ldo_bypass),
    .sbx_status_i        (sbx_status)
  );

  // ===========================================================================
  // Telemetry ingest
  // ===========================================================================

  pmc_evt u_evt (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .tlm_tvalid_i        (tlm_tvalid_i),
    .tlm_tready_o        (tlm_tready_o),
    .tlm_tdata_i         (tlm_tdata_i),
    .tlm_tlast_i         (tlm_tlast_i),
    .tlm_tid_i           (tlm_tid_i),
    .tlm_tuser_i         (tlm_tuser_i),
    .timebase_i          (timebase),
    .record_valid_o      (record_valid),
    .record_ready_i      (record_ready),
    .record_o            (record),
    .clear_i             (evt_clear),
    .status_o            (evt_status)
  );

  // ===========================================================================
  // Power estimator and time base
  // ===========================================================================

  pmc_pwe u_pwe (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .enable_i            (enable),
    .cfg_i               (cfg_pwe),
    .record_valid_i      (record_valid),
    .record_ready_o      (record_ready),
    .record_i            (record),
    .oppoint_i           (oppoint),
    .thermal_i           (thermal),
    .ldo_core_i          (ldo_core),
    .leak_table_i        (leak_table),
    .leak_commit_i       (leak_commit),
    .leak_commit_o       (leak_commit_rsp),
    .coef_commit_i       (coef_commit),
    .coef_commit_o       (coef_commit_rsp),
    .table_i             (coef_table_req),
    .table_o             (coef_table_rsp),
    .timebase_o          (timebase),
    .estimate_o          (estimate),
    .status_o            (pwe_status)
  );

  assign interval_strobe_o = timebase.boundary;
  assign interval_number_o = timebase.number;

  // ===========================================================================
  // Thermal sensing
  // ===========================================================================

  pmc_tsn u_tsn (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .ths_tvalid_i        (ths_tvalid_i),
    .ths_tready_o        (ths_tready_o),
    .ths_tdata_i         (ths_tdata_i),
    .timebase_i          (timebase),
    .cfg_i               (cfg_tsn),
    .table_i             (cal_table_req),
    .table_o             (cal_table_rsp),
    .clear_i             (tsn_clear),
    .thermal_o           (thermal),
    .status_o            (tsn_status),
    .crit_trip_o         (crit_trip_o)
  );

  // ===========================================================================
  // Limiter
  // ===========================================================================

  pmc_lim u_lim (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .enable_i            (enable),
    .cfg_i               (cfg_lim),
    .estimate_i          (estimate),
    .thermal_i           (thermal),
    .alert_i             (vr_alert_i),
    .vid_falling_i       (vid_falling),
    .floor_sum_i         (floor_sum),
    .ceiling_i           (sbx_ceiling),
    .ceiling_active_i    (sbx_active),
    .budget_o            (budget_req),
    .status_o            (lim_status)
  );

  // ===========================================================================
  // Allocator
  // ===========================================================================

  budget_entry_t [NumDomains-1:0] budget_entries;
  budget_t [NumDomains-1:0]       grant;
  logic                           grant_valid;
  logic                           grant_drop;
  budget_t                        grant_budget;
  logic                           bud_busy;

  assign budget_entries = budget_table.domain;

  pmc_bud #(
    .NumDomains          (NumDomains)
  ) u_bud (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .enable_i            (enable),
    .timebase_i          (timebase),
    .budget_i            (budget_req),
    .hot_i               (thermal.hot),
    .demand_i            (demand),
    .table_i             (budget_entries),
    .commit_i            (budget_commit),
    .pl1_i               (cfg_lim.pl1),
    .commit_o            (budget_commit_rsp),
    .floor_sum_o         (floor_sum),
    .busy_o              (bud_busy),
    .grant_valid_o       (grant_valid),
    .grant_drop_o        (grant_drop),
    .budget_o            (grant_budget),
    .grant_o             (grant),
    .socket_demand_o     (socket_demand)
  );

  assign grants.valid        = grant_valid;
  assign grants.drop         = grant_drop;
  assign grants.budget       = grant_budget;
  assign grants.grant        = grant;
  assign bud_status.busy     = bud_busy;
  assign bud_status.floor_sum = floor_sum;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  seq_domain_status_t [NumDomains-1:0] seq_domain_status;
  logic [NumDomains-1:0]               seq_ack_timeout;
  logic [NumDomains-1:0]               seq_ready_timeout;
  logic [NumDomains-1:0]               seq_div_timeout;
  status_count_t                       seq_bad_ack;
  logic                                seq_timeout_event;
  logic                                seq_bad_ack_event;
  logic                                seq_div_timeout_event;

  trim_cmd_e [NumDomains-1:0]          domain_trim_cmd;
  logic [NumDomains-1:0]               domain_trim_enable;
  trim_t [NumDomains-1:0]              domain_trim_limit;
  trim_t [NumDomains-1:0]              domain_trim_backoff;

  // trim settings of clusters 0 to 7
  for (genvar c = 0; c < NumClusters; c++) begin : g_trim
    assign domain_trim_cmd[c]     = trim_cmd[c];
    assign domain_trim_enable[c]  = cfg_vtr.cluster[c].enable;
    assign domain_trim_limit[c]   = cfg_vtr.cluster[c].limit;
    assign domain_trim_backoff[c] = cfg_vtr.cluster[c].backoff;
  end

  // The uncore has no monitors, so it is never trimmed. Its back-off step is
  // the smallest legal one and is never used.
  assign domain_trim_cmd[NumDomains-1]     = TrimClear;
  assign domain_trim_enable[NumDomains-1]  = 1'b0;
  assign domain_trim_limit[NumDomains-1]   = '0;
  assign domain_trim_backoff[NumDomains-1] = trim_t'(1);

  pmc_seq #(
    .NumDomains          (NumDomains)
  ) u_seq (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .enable_i            (enable),
    .request_i           (cfg_seq.request),
    .ack_timeout_i       (cfg_seq.ack_timeout),
    .ready_timeout_i     (cfg_seq.ready_timeout),
    .div_timeout_i       (cfg_seq.div_timeout),
    .hysteresis_i        (cfg_seq.hysteresis),
    .grant_valid_i       (grant_valid),
    .grant_drop_i        (grant_drop),
    .grant_i             (grant),
    .droop_busy_i        ({1'b0, droop_busy}),
    .trim_cmd_i          (domain_trim_cmd),
    .trim_enable_i       (domain_trim_enable),
    .trim_limit_i        (domain_trim_limit),
    .trim_backoff_i      (domain_trim_backoff),
    .trim_o              (seq_trim),
    .ldo_bypass_i        ({1'b1, ldo_bypass}),
    .ldo_hold_o          (ldo_hold),
    .table_i             (pst_table_req),
    .table_o             (pst_table_rsp),
    .commit_i            (pst_commit),
    .commit_o            (pst_commit_rsp),
    .error_clear_i       (seq_error_clear),
    .clear_i             (seq_clear),
    .div_req_o           (div_req_o),
    .div_value_o         (div_value_o),
    .div_ack_i           (div_ack_i),
    .div_ack_value_i     (div_ack_value_i),
    .vr_req_valid_o      (vr_req_valid_o),
    .vr_req_ready_i      (vr_req_ready_i),
    .vr_req_rail_o       (vr_req_rail_o),
    .vr_req_vid_o        (vr_req_vid_o),
    .vr_req_tag_o        (vr_req_tag_o),
    .vr_ack_valid_i      (vr_ack_valid_i),
    .vr_ack_rail_i       (vr_ack_rail_i),
    .vr_ack_tag_i        (vr_ack_tag_i),
    .oppoint_o           (oppoint),
    .demand_o            (demand),
    .vid_falling_o       (vid_falling),
    .div_failed_o        (div_failed),
    .domain_status_o     (seq_domain_status),
    .ack_timeout_o       (seq_ack_timeout),
    .ready_timeout_o     (seq_ready_timeout),
    .div_timeout_o       (seq_div_timeout),
    .bad_ack_o           (seq_bad_ack),
    .timeout_event_o     (seq_timeout_event),
    .bad_ack_event_o     (seq_bad_ack_event),
    .div_timeout_event_o (seq_div_timeout_event)
  );

  assign seq_status.domain            = seq_domain_status;
  assign seq_status.ack_timeout       = seq_ack_timeout;
  assign seq_status.ready_timeout     = seq_ready_timeout;
  assign seq_status.div_timeout       = seq_div_timeout;
  assign seq_status.bad_ack           = seq_bad_ack;
  assign seq_status.timeout_event     = seq_timeout_event;
  assign seq_status.bad_ack_event     = seq_bad_ack_event;
  assign seq_status.div_timeout_event = seq_div_timeout_event;

  // ===========================================================================
  // Accounting
  // ===========================================================================

  pmc_acc u_acc (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .enable_i            (enable),
    .estimate_i          (estimate),
    .reason_i            (lim_status.reason),
    .floor_bind_i        (lim_status.floor_bind),
    .droop_i             (droop_busy),
    .hot_i               (thermal.hot),
    .predict_i           (predict_active),
    .snapshot_i          (snapshot),
    .status_o            (acc_status)
  );

  // ===========================================================================
  // Droop path
  // ===========================================================================

  pmc_cpm u_cpm (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .mon_code_i          (mon_code_i),
    .cfg_i               (cfg_cpm),
    .table_i             (offset_table_req),
    .table_o             (offset_table_rsp),
    .min_clear_i         (cpm_min_clear),
    .emergency_o         (mon_emergency),
    .warning_o           (mon_warning),
    .emergency_now_o     (cluster_emergency_now),
    .core_emergency_now_o(core_emergency_now),
    .status_o            (cpm_status)
  );

  pmc_drp u_drp (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .cfg_i               (cfg_drp),
    .emergency_i         (mon_emergency),
    .warning_i           (mon_warning),
    .emergency_now_i     (cluster_emergency_now),
    .div_failed_i        (div_failed[NumClusters-1:0]),
    .pre_skip_i          (pre_skip),
    .pre_throttle_i      (pre_throttle),
    .pre_skip_in_force_i (pre_skip_in_force),
    .skip_ratio_o        (skip_ratio_o),
    .throttle_o          (throttle_o),
    .busy_o              (droop_busy),
    .status_o            (drp_status)
  );

  // ===========================================================================
  // Di/dt predictor
  // ===========================================================================

  // The predictor takes the same-cycle emergency that blocks the droop
  // step-down, so both hold their levels in the same cycles.
  pmc_ddt u_ddt (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .issue_hint_i        (issue_hint_i),
    .cfg_i               (cfg_ddt.cluster),
    .emergency_now_i     (cluster_emergency_now),
    .clear_i             (ddt_clear),
    .pre_skip_o          (pre_skip),
    .pre_throttle_o      (pre_throttle),
    .active_o            (predict_active),
    .pre_skip_in_force_o (pre_skip_in_force),
    .hint_o              (hint_captured),
    .status_o            (ddt_status)
  );

  // ===========================================================================
  // Voltage trimming
  // ===========================================================================

  pmc_vtr u_vtr (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .cfg_i               (cfg_vtr.cluster),
    .strobe_i            (timebase.boundary),
    .cluster_min_i       (cpm_status.cluster_live),
    .warning_i           (mon_warning),
    .emergency_i         (mon_emergency),
    .droop_busy_i        (droop_busy),
    .seq_i               (seq_trim[NumClusters-1:0]),
    .transfer_ok_i       (ldo_transfer_ok),
    .clear_i             (vtr_clear),
    .cmd_o               (trim_cmd),
    .window_o            (vtr_window),
    .status_o            (vtr_status)
  );

  // ===========================================================================
  // Per-core LDO control
  // ===========================================================================

  // The comparator codes go straight to the unit's input flop, and the legs
  // and references leave from its flops.
  pmc_ldo u_ldo (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .cfg_i               (cfg_ldo.cluster),
    .cmp_i               (ldo_cmp_i),
    .hint_i              (hint_captured),
    .core_min_i          (cpm_status.core_live),
    .warning_i           (mon_warning),
    .emergency_now_i     (core_emergency_now),
    .window_i            (vtr_window),
    .oppoint_i           (oppoint[NumClusters-1:0]),
    .hold_i              (ldo_hold[NumClusters-1:0]),
    .fault_clear_i       (ldo_fault_clear),
    .clear_i             (ldo_clear),
    .legs_o              (ldo_legs_o),
    .vref_o              (ldo_vref_o),
    .transfer_ok_o       (ldo_transfer_ok),
    .bypass_o            (ldo_bypass),
    .core_o              (ldo_core),
    .status_o            (ldo_status)
  );

  // ===========================================================================
  // Socket budget exchange
  // ===========================================================================

  pmc_sbx u_sbx (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .socket_i            (sbx_socket_i),
    .count_i             (sbx_count_i),
    .cfg_i               (cfg_sbx),
    .tx_tvalid_o         (sbx_tx_tvalid_o),
    .tx_tready_i         (sbx_tx_tready_i),
    .tx_tdata_o          (sbx_tx_tdata_o),
    .rx_tvalid_i         (sbx_rx_tvalid_i),
    .rx_tready_o         (sbx_rx_tready_o),
    .rx_tdata_i          (sbx_rx_tdata_i),
    .average_i           (lim_status.pl1_average),
    .demand_i            (socket_demand),
    .ceiling_o           (sbx_ceiling),
    .active_o            (sbx_active),
    .status_o            (sbx_status)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  // predictor levels in force on the outputs
  for (genvar c = 0; c < NumClusters; c++) begin : g_predict_check
    `PMC_ASSERT_CLK(PreSkipInForce, skip_ratio_o[c] >= ddt_status.pre_skip[c], clk_i, rst_n)
    for (genvar k = 0; k < CoresPerCluster; k++) begin : g_core
      `PMC_ASSERT_CLK(PreThrottleInForce,
                      throttle_o[c*CoresPerCluster+k] >= ddt_status.pre_throttle[c], clk_i, rst_n)
    end
  end

  // a cluster reported in bypass has every leg of its cores on
  for (genvar c = 0; c < NumClusters; c++) begin : g_ldo_check
    for (genvar k = 0; k < CoresPerCluster; k++) begin : g_core
      `PMC_ASSERT_CLK(LdoBypassAllLegs,
                      !ldo_bypass[c] || ldo_legs_o[c*CoresPerCluster+k] == '1, clk_i, rst_n)
    end
  end

  // The estimator's table and copy bounds hold for records at least three
  // cycles apart, which the three-beat telemetry frame gives.
  // with one socket the exchange leaves the limiter alone
  `PMC_ASSERT_CLK(SbxIdleAlone, sbx_active || !sbx_tx_tvalid_o, clk_i, rst_n)

  `PMC_ASSERT_SEQ_CLK(RecordsThreeApart, record_valid && record_ready |=> !(record_valid && record_ready) [* 2], clk_i, rst_n)

endmodule
