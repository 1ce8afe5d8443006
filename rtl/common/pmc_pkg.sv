// =============================================================================
// pmc_pkg.sv : shared counts, formats and inter-unit types
// =============================================================================

package pmc_pkg;

  // ===========================================================================
  // Counts and index rules
  // ===========================================================================

  localparam int unsigned NumDomains         = 9;
  localparam int unsigned NumClusters        = 8;
  localparam int unsigned UncoreDomain       = 8;
  localparam int unsigned CoresPerCluster    = 8;
  localparam int unsigned NumCores           = 64;
  localparam int unsigned MonitorsPerCore    = 2;
  localparam int unsigned MonitorsPerCluster = 16;
  localparam int unsigned NumMonitors        = 128;
  localparam int unsigned SensorsPerDomain   = 16;
  localparam int unsigned NumSensors         = 144;
  localparam int unsigned NumEvents          = 16;
  localparam int unsigned BeatsPerRecord     = 3;
  localparam int unsigned PstateEntries      = 32;
  localparam int unsigned LeakPoints         = 8;
  localparam int unsigned LeakEntries        = 64;
  localparam int unsigned NumCoefs           = 1024;
  localparam int unsigned NumReasons         = 9;
  localparam int unsigned NumRails           = 9;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned DomainIdxW   = 4;
  localparam int unsigned ClusterIdxW  = 3;
  localparam int unsigned CoreIdxW     = 6;
  localparam int unsigned MonitorIdxW  = 7;
  localparam int unsigned SensorIdxW   = 8;
  localparam int unsigned EntryIdxW    = 5;
  localparam int unsigned IntervalNumW = 8;
  localparam int unsigned IntervalLenW = 17;
  localparam int unsigned PeriodLenW   = 9;
  localparam int unsigned EventW       = 12;
  localparam int unsigned CoefW        = 16;
  localparam int unsigned MonCodeW     = 8;
  localparam int unsigned MonOffsetW   = 8;
  localparam int unsigned SkipW        = 4;
  localparam int unsigned ThrottleW    = 3;
  localparam int unsigned VidW         = 8;
  localparam int unsigned DivW         = 8;
  localparam int unsigned TagW         = 4;
  localparam int unsigned RailW        = 4;
  localparam int unsigned VsqW         = 16;
  localparam int unsigned VinvW        = 16;
  localparam int unsigned BudgetW      = 16;
  localparam int unsigned BudgetSumW   = 20;
  localparam int unsigned WeightW      = 16;
  localparam int unsigned CurrentW     = 16;
  localparam int unsigned TempW        = 12;
  localparam int unsigned RawTempW     = 12;
  localparam int unsigned GainW        = 16;
  localparam int unsigned FracW        = 16;
  localparam int unsigned ShiftW       = 5;
  localparam int unsigned LeadW        = 4;
  localparam int unsigned PowerW       = 52;
  localparam int unsigned PackagePowerW = 56;
  localparam int unsigned EnergyW      = 40;
  localparam int unsigned CounterW     = 64;
  localparam int unsigned TimeoutW     = 24;
  localparam int unsigned HysteresisW  = 4;
  localparam int unsigned CycleW       = 16;
  localparam int unsigned LeakW        = 16;
  localparam int unsigned UncoreDynW   = 24;
  localparam int unsigned ReasonW      = 3;
  localparam int unsigned TableAddrW   = 12;
  localparam int unsigned DataW        = 32;

  // di/dt predictor
  localparam int unsigned HintW        = 4;
  localparam int unsigned HintSumW     = 7;
  localparam int unsigned WindowW      = 4;
  localparam int unsigned DdtDepth     = 8;
  localparam int unsigned DdtStepW     = 4;
  localparam int unsigned EventCountW  = 32;

  // voltage trimming
  localparam int unsigned TrimW        = 5;
  localparam int unsigned TrimWindowW  = 9;
  localparam int unsigned HoldoffW     = 8;

  // per-core digital LDO control
  localparam int unsigned LdoCmpW      = 4;
  localparam int unsigned LegW         = 8;
  localparam int unsigned LdoTrimW     = 4;
  localparam int unsigned LdoCoarseW   = 4;
  localparam int unsigned LdoModeW     = 2;
  localparam int unsigned BoostWindowW = 3;
  localparam int unsigned BoostHoldW   = 8;
  // comparator thresholds in VID steps, for the charged supply
  localparam int unsigned LdoNearSteps = 1;
  localparam int unsigned LdoFarSteps  = 4;

  // ===========================================================================
  // Number formats
  // ===========================================================================

  // VID: V = 0.45 V + 5 mV x VID, valid codes 0 to 150
  localparam int unsigned VidMax        = 150;
  // V squared U1.15, 1/V U2.14
  localparam int unsigned VsqFracBits   = 15;
  localparam int unsigned VinvFracBits  = 14;
  // budgets, grants, caps, floors, nominal power: U9.7 W
  localparam int unsigned BudgetFracBits = 7;
  // weights U0.16, gains and alphas U0.16 with a right shift
  // temperatures two's complement, 0.125 degC per LSB
  localparam int unsigned TempFracBits  = 3;
  // sensor gain U4.12, leakage scale U4.12
  localparam int unsigned GainFracBits  = 12;
  // estimated power U12.40 W, package power U16.40 W
  localparam int unsigned PowerFracBits = 40;
  // coefficient LSB 2^-40 J per event at V squared of one
  localparam int unsigned CoefFracBits  = 40;
  // interval energy U8.32 J, accumulated energy U32.32 J
  localparam int unsigned EnergyFracBits = 32;
  // leakage table LSB 2^-10 W
  localparam int unsigned LeakFracBits  = 10;
  // current U10.6 A
  localparam int unsigned CurrentFracBits = 6;

  localparam logic [IntervalLenW-1:0] IntervalLenMin   = 17'd256;
  localparam logic [IntervalLenW-1:0] IntervalLenMax   = 17'd65536;
  localparam logic [IntervalLenW-1:0] IntervalLenReset = 17'd400;
  localparam logic [PeriodLenW-1:0]   PeriodLenMin     = 9'd1;
  localparam logic [PeriodLenW-1:0]   PeriodLenMax     = 9'd256;

  // ===========================================================================
  // Scalar types
  // ===========================================================================

  typedef logic [VidW-1:0]          vid_t;
  typedef logic [DivW-1:0]          div_t;
  typedef logic [TagW-1:0]          tag_t;
  typedef logic [RailW-1:0]         rail_t;
  typedef logic [VsqW-1:0]          vsq_t;
  typedef logic [VinvW-1:0]         vinv_t;
  typedef logic [BudgetW-1:0]       budget_t;
  typedef logic [BudgetSumW-1:0]    budget_sum_t;
  typedef logic [WeightW-1:0]       weight_t;
  typedef logic [CurrentW-1:0]      current_t;
  typedef logic signed [TempW-1:0]  temp_t;
  typedef logic [PowerW-1:0]        power_t;
  typedef logic [PackagePowerW-1:0] package_power_t;
  typedef logic [EnergyW-1:0]       energy_t;
  typedef logic [CounterW-1:0]      counter_t;
  typedef logic [TimeoutW-1:0]      timeout_t;
  typedef logic [HysteresisW-1:0]   hysteresis_t;
  typedef logic [CycleW-1:0]        cycles_t;
  typedef logic [EntryIdxW-1:0]     entry_idx_t;
  typedef logic [IntervalNumW-1:0]  interval_num_t;
  typedef logic [IntervalLenW-1:0]  interval_len_t;
  typedef logic [PeriodLenW-1:0]    period_len_t;
  typedef logic [MonCodeW-1:0]      mon_code_t;
  typedef logic signed [MonOffsetW-1:0] mon_offset_t;
  typedef logic [SkipW-1:0]         skip_t;
  typedef logic [ThrottleW-1:0]     throttle_t;
  typedef logic [CoefW-1:0]         coef_t;
  typedef logic [EventW-1:0]        event_delta_t;
  typedef logic [LeakW-1:0]         leak_t;
  typedef logic [DataW-1:0]         data_t;
  typedef logic [HintW-1:0]         hint_t;
  typedef logic [HintSumW-1:0]      hint_sum_t;
  typedef logic [TrimW-1:0]         trim_t;
  typedef logic [LdoCmpW-1:0]       ldo_cmp_t;
  typedef logic [LegW-1:0]          legs_t;
  typedef logic [LdoTrimW-1:0]      ldo_trim_t;

  // fraction and shift pair, value = frac / 2^16 / 2^shift
  typedef struct packed {
    logic [ShiftW-1:0] shift;
    logic [FracW-1:0]  frac;
  } frac_shift_t;

  // ===========================================================================
  // Enums
  // ===========================================================================

  // limiter reason, ties resolve toward the higher code
  typedef enum logic [ReasonW-1:0] {
    ReasonNone    = 3'd0,
    ReasonPl1     = 3'd1,
    ReasonPl2     = 3'd2,
    ReasonCurrent = 3'd3,
    ReasonThermal = 3'd4,
    ReasonAlert   = 3'd5,
    ReasonFloor   = 3'd6
  } reason_e;

  // residency counter index
  typedef enum logic [3:0] {
    ResidencyPl1     = 4'd0,
    ResidencyPl2     = 4'd1,
    ResidencyCurrent = 4'd2,
    ResidencyThermal = 4'd3,
    ResidencyAlert   = 4'd4,
    ResidencyDroop   = 4'd5,
    ResidencyHot     = 4'd6,
    ResidencyFloor   = 4'd7,
    ResidencyPredict = 4'd8
  } residency_e;

  typedef enum logic [1:0] {
    DroopIdle    = 2'd0,
    DroopHold    = 2'd1,
    DroopRelease = 2'd2
  } droop_state_e;

  typedef enum logic [1:0] {
    DdtIdle    = 2'd0,
    DdtHold    = 2'd1,
    DdtRelease = 2'd2
  } ddt_state_e;

  // Trim decision of one cluster, named by the rail's direction. The code is
  // one-hot and TrimKeep sets no bit, so that the back-off and clear decodes
  // of pmc_seq read their own bits and never wait for the window decision.
  localparam int unsigned TrimCmdW       = 4;
  localparam int unsigned TrimLowerBit   = 0;
  localparam int unsigned TrimRaiseBit   = 1;
  localparam int unsigned TrimBackoffBit = 2;
  localparam int unsigned TrimClearBit   = 3;

  typedef enum logic [TrimCmdW-1:0] {
    TrimKeep    = 4'b0000,
    TrimLower   = 4'b0001,
    TrimRaise   = 4'b0010,
    TrimBackoff = 4'b0100,
    TrimClear   = 4'b1000
  } trim_cmd_e;

  // ===========================================================================
  // Time base and estimate
  // ===========================================================================

  typedef struct packed {
    logic          boundary;
    logic          tick;
    logic          thermal;
    interval_num_t number;
  } timebase_t;

  typedef struct packed {
    logic [CoreIdxW-1:0]                   core;
    interval_num_t                         number;
    logic [NumEvents-1:0][EventW-1:0]      delta;
  } record_t;

  typedef struct packed {
    logic                                  known;
    vid_t                                  vid_low;
    vsq_t                                  vsq_low;
    vinv_t                                 vinv_low;
    vid_t                                  vid_high;
    vsq_t                                  vsq_high;
    vinv_t                                 vinv_high;
  } oppoint_t;

  typedef struct packed {
    logic                                  valid;
    logic                                  tick;
    interval_num_t                         number;
    logic [NumDomains-1:0][PowerW-1:0]     power;
    logic [NumDomains-1:0][EnergyW-1:0]    energy;
    logic [NumDomains-1:0][VinvW-1:0]      vinv;
    package_power_t                        package_power;
  } estimate_t;

  // ===========================================================================
  // Thermal, limiter, allocator
  // ===========================================================================

  typedef struct packed {
    logic                                  period;
    logic [NumDomains-1:0]                 hot;
    logic [NumDomains-1:0][TempW-1:0]      temp;
    logic [NumDomains-1:0][TempW-1:0]      predicted;
    temp_t                                 hottest;
  } thermal_t;

  typedef struct packed {
    logic                                  start;
    logic                                  alert;
    budget_t                               budget;
    reason_e                               reason;
  } budget_req_t;

  typedef struct packed {
    logic                                  valid;
    logic                                  drop;
    budget_t                               budget;
    logic [NumDomains-1:0][BudgetW-1:0]    grant;
  } grants_t;

  // ===========================================================================
  // Table bus and commits
  // ===========================================================================

  typedef struct packed {
    logic                                  valid;
    logic                                  write;
    logic [TableAddrW-1:0]                 address;
    data_t                                 write_data;
  } table_req_t;

  typedef struct packed {
    logic                                  ready;
    data_t                                 read_data;
  } table_rsp_t;

  typedef struct packed {
    logic                                  done;
    logic                                  refused;
    logic                                  failed;
  } commit_rsp_t;

  // leakage table: entry index = temperature point x 8 + VID point
  typedef struct packed {
    logic [LeakEntries-1:0][LeakW-1:0]     entry;
  } leak_table_t;

  typedef struct packed {
    weight_t                               weight;
    budget_t                               cap;
    budget_t                               floor;
  } budget_entry_t;

  typedef struct packed {
    budget_entry_t [NumDomains-1:0]        domain;
  } budget_table_t;

  // ===========================================================================
  // Configuration from the register block
  // ===========================================================================

  typedef struct packed {
    temp_t                                 temp_base;
    logic [3:0]                            temp_shift;
    vid_t                                  vid_base;
    logic [2:0]                            vid_shift;
  } leak_axis_t;

  typedef struct packed {
    interval_len_t                         interval_len;
    period_len_t                           tick_len;
    period_len_t                           thermal_len;
    logic [UncoreDynW-1:0]                 uncore_dyn;
    leak_axis_t                            leak_axis;
    logic [NumDomains-1:0][GainW-1:0]      leak_scale;
  } cfg_pwe_t;

  typedef struct packed {
    temp_t                                 hot_set;
    temp_t                                 hot_clear;
    temp_t                                 critical;
    logic [FracW-1:0]                      slope_gain;
    logic [3:0]                            slope_shift;
  } cfg_tsn_t;

  typedef struct packed {
    frac_shift_t                           kp;
    frac_shift_t                           ki;
  } pi_gain_t;

  typedef struct packed {
    budget_t                               pl1;
    budget_t                               pl2;
    current_t                              current;
    temp_t                                 temp;
    budget_t                               alert_level;
    budget_t                               min_budget;
    budget_t                               max_budget;
    frac_shift_t                           pl1_alpha;
    frac_shift_t                           pl2_alpha;
    logic [LeadW-1:0]                      pl2_lead;
    pi_gain_t                              pl1_gain;
    pi_gain_t                              pl2_gain;
    pi_gain_t                              current_gain;
    pi_gain_t                              thermal_gain;
  } cfg_lim_t;

  typedef struct packed {
    logic [NumDomains-1:0][EntryIdxW-1:0]  request;
    timeout_t                              ack_timeout;
    timeout_t                              ready_timeout;
    timeout_t                              div_timeout;
    hysteresis_t                           hysteresis;
  } cfg_seq_t;

  typedef struct packed {
    mon_code_t                             warning;
    mon_code_t                             emergency;
  } cpm_threshold_t;

  typedef struct packed {
    cpm_threshold_t [NumClusters-1:0]      threshold;
  } cfg_cpm_t;

  typedef struct packed {
    skip_t                                 emergency_level;
    cycles_t                               hold;
    skip_t                                 release_step;
    cycles_t                               dwell;
    skip_t                                 escalate_step;
    throttle_t                             emergency_throttle;
    throttle_t                             warning_throttle;
    skip_t                                 fallback;
    throttle_t                             throttle_step;
  } cfg_drp_t;

  // predictor settings of one cluster
  typedef struct packed {
    logic                                  enable;
    logic [WindowW-1:0]                    window;
    hint_sum_t                             rise;
    hint_sum_t                             level;
    throttle_t                             throttle;
    skip_t                                 skip;
    cycles_t                               hold;
    cycles_t                               dwell;
  } ddt_cluster_t;

  typedef struct packed {
    ddt_cluster_t [NumClusters-1:0]        cluster;
  } cfg_ddt_t;

  // trim settings of one cluster
  typedef struct packed {
    logic                                  enable;
    trim_t                                 limit;
    mon_code_t                             lower;
    mon_code_t                             upper;
    logic [TrimWindowW-1:0]                window;
    trim_t                                 backoff;
    logic [HoldoffW-1:0]                   holdoff;
  } vtr_cluster_t;

  typedef struct packed {
    vtr_cluster_t [NumClusters-1:0]        cluster;
  } cfg_vtr_t;

  // window of one cluster as pmc_vtr counts it, for pmc_ldo
  typedef struct packed {
    logic                                  restart;   // window restarts this cycle
    logic                                  take;      // window takes this cycle's minimum
    logic                                  last;      // counted window ends this cycle
    logic                                  lower;     // TrimLower issued this cycle
    logic                                  transfer;  // that TrimLower is a transfer
  } vtr_window_t;

  // LDO settings of one cluster
  typedef struct packed {
    logic                                  enable;
    logic [CoresPerCluster-1:0]            mask;
    ldo_trim_t                             limit;
    mon_code_t                             lower;
    mon_code_t                             upper;
    logic [LdoCoarseW-1:0]                 coarse;
    legs_t                                 ramp;
    legs_t                                 floor;
    logic [HoldoffW-1:0]                   holdoff;
    logic                                  boost_enable;
    logic [BoostWindowW-1:0]               boost_window;
    hint_t                                 boost_threshold;
    logic [BoostHoldW-1:0]                 boost_hold;
  } ldo_cluster_t;

  typedef struct packed {
    ldo_cluster_t [NumClusters-1:0]        cluster;
  } cfg_ldo_t;

  // LDO modes
  typedef enum logic [LdoModeW-1:0] {
    LdoBypass   = 2'd0,
    LdoRegulate = 2'd1,
    LdoRamp     = 2'd2
  } ldo_mode_e;

  // supply of one core, to pmc_pwe
  typedef struct packed {
    logic                                  regulating;
    vid_t                                  vid;
    vid_t                                  charge;    // charged supply of the cycle before
  } ldo_core_t;

  // sequencer state of one domain for the trim loop
  typedef struct packed {
    logic                                  settled;
    logic                                  backoff_ack;
    trim_t                                 trim;
    vid_t                                  implied;
    logic                                  untrimmed;
    logic                                  deeper;
    trim_t                                 memory;
  } seq_trim_t;

  // ===========================================================================
  // Status toward the register block
  // ===========================================================================

  typedef logic [31:0] status_count_t;

  typedef struct packed {
    interval_num_t                         collecting;
    status_count_t                         accepted;
    status_count_t                         duplicate;
    status_count_t                         late;
    status_count_t                         gap;
    status_count_t                         malformed;
    logic [NumCores-1:0]                   stale;
    logic                                  error_event;
    logic                                  gap_event;
    logic                                  stale_event;
  } evt_status_t;

  typedef struct packed {
    interval_len_t                         interval_len;
    interval_num_t                         number;
    logic [NumDomains-1:0]                 domain_valid;
  } pwe_status_t;

  typedef struct packed {
    status_count_t                         bad_index;
    logic                                  critical;
    logic                                  bad_index_event;
    logic                                  critical_event;
    logic                                  hot_event;
  } tsn_status_t;

  typedef struct packed {
    reason_e                               reason;
    logic                                  floor_bind;
    logic                                  alert_active;
    budget_t                               budget;
    budget_t                               pl1_average;
    budget_t                               pl2_average;
    current_t                              current;
    logic                                  alert_event;
    logic                                  floor_event;
  } lim_status_t;

  typedef struct packed {
    logic                                  busy;
    budget_sum_t                           floor_sum;
  } bud_status_t;

  typedef struct packed {
    entry_idx_t                            applied;
    entry_idx_t                            target;
    logic                                  busy;
    logic                                  known;
    vid_t                                  vid_low;
    vid_t                                  vid_high;
  } seq_domain_status_t;

  typedef struct packed {
    seq_domain_status_t [NumDomains-1:0]   domain;
    logic [NumDomains-1:0]                 ack_timeout;
    logic [NumDomains-1:0]                 ready_timeout;
    logic [NumDomains-1:0]                 div_timeout;
    status_count_t                         bad_ack;
    logic                                  timeout_event;
    logic                                  bad_ack_event;
    logic                                  div_timeout_event;
  } seq_status_t;

  typedef struct packed {
    logic [NumDomains-1:0][CounterW-1:0]   energy;
    logic [NumReasons-1:0][CounterW-1:0]   residency;
  } acc_status_t;

  typedef struct packed {
    logic [NumCores-1:0][MonCodeW-1:0]     core_live;
    logic [NumCores-1:0][MonCodeW-1:0]     core_lowest;
    logic [NumClusters-1:0][MonCodeW-1:0]  cluster_live;
    logic [NumClusters-1:0][MonCodeW-1:0]  cluster_lowest;
  } cpm_status_t;

  typedef struct packed {
    logic [NumClusters-1:0][1:0]           state;
    logic [NumClusters-1:0][SkipW-1:0]     skip;
    logic                                  droop_event;
  } drp_status_t;

  typedef struct packed {
    logic [NumClusters-1:0][1:0]           state;
    logic [NumClusters-1:0][SkipW-1:0]     pre_skip;
    logic [NumClusters-1:0][ThrottleW-1:0] pre_throttle;
    logic [NumClusters-1:0][EventCountW-1:0] events;
  } ddt_status_t;

  typedef struct packed {
    logic [NumClusters-1:0][31:0]          lowered;
    logic [NumClusters-1:0][31:0]          raised;
    logic [NumClusters-1:0][31:0]          backoffs;
  } vtr_status_t;

  typedef struct packed {
    ldo_trim_t                             trim;
    legs_t                                 count;
    ldo_mode_e                             mode;
    logic                                  fault;
  } ldo_core_status_t;

  typedef struct packed {
    ldo_core_status_t [NumCores-1:0]       core;
    logic [NumClusters-1:0][31:0]          lowered;
    logic [NumClusters-1:0][31:0]          raised;
    logic [NumClusters-1:0][31:0]          backoffs;
    logic [NumClusters-1:0][31:0]          transfers;
    logic [NumClusters-1:0][31:0]          dropout;
    logic [NumClusters-1:0][31:0]          boosts;
    logic                                  fault_event;
  } ldo_status_t;

endpackage
