// =============================================================================
// pmc_reg_status.sv : read selection of unit status registers
// =============================================================================

`include "pmc_assert.svh"

module pmc_reg_status
  import pmc_pkg::*;
  import pmc_reg_pkg::*;
  import pmc_reg_map_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  local_index_t   read_index_i,
    output block_data_t    read_data_o,
    input  evt_status_t    evt_status_i,
    input  pwe_status_t    pwe_status_i,
    input  estimate_t      estimate_i,
    input  thermal_t       thermal_i,
    input  tsn_status_t    tsn_status_i,
    input  lim_status_t    lim_status_i,
    input  bud_status_t    bud_status_i,
    input  grants_t        grants_i,
    input  seq_status_t    seq_status_i,
    input  acc_status_t    acc_status_i,
    input  cpm_status_t    cpm_status_i,
    input  drp_status_t    drp_status_i,
    input  ddt_status_t    ddt_status_i,
    input  seq_trim_t      [NumClusters-1:0] seq_trim_i,
    input  vtr_status_t    vtr_status_i,
    input  ldo_status_t    ldo_status_i,
    output ldo_page_data_t ldo_read_o
);

  localparam int unsigned PweNumberLsb = 0;
  localparam int unsigned PweLenLsb = 8;
  localparam int unsigned PwePowerWord = 32;
  localparam int unsigned PwePackageWord = 50;
  localparam int unsigned TsnStatusWord = 4;
  localparam int unsigned TsnBadIndexWord = 5;
  localparam int unsigned TsnTempWord = 8;
  localparam int unsigned TsnCriticalBit = 16;
  localparam int unsigned TsnPredictLsb = 16;
  localparam int unsigned LimStatusWord = 17;
  localparam int unsigned LimFloorBit = 3;
  localparam int unsigned LimAlertBit = 4;
  localparam int unsigned BudStatusWord = 36;
  localparam int unsigned BudFloorSumWord = 37;
  localparam int unsigned BudBudgetWord = 38;
  localparam int unsigned BudGrantWord = 40;
  localparam int unsigned SeqErrorWord = 15;
  localparam int unsigned SeqBadAckWord = 16;
  localparam int unsigned SeqStateWord = 20;
  localparam int unsigned AccResidWord = 32;
  localparam int unsigned CpmClusterWord = 16;
  localparam int unsigned CpmLowestLsb = 8;
  localparam int unsigned DrpStatusWord = 8;
  localparam int unsigned DrpSkipWord = 16;
  localparam int unsigned DdtEventsWord = 32;
  localparam int unsigned DdtStatusWord = 41;
  localparam int unsigned DdtLevelWord = 48;
  localparam int unsigned VtrStatusWord = 32;
  localparam int unsigned VtrLoweredWord = 40;
  localparam int unsigned VtrRaisedWord = 48;
  localparam int unsigned VtrBackoffsWord = 56;
  localparam int unsigned LdoFaultWord = 32;
  localparam int unsigned WordBits = 32;
  localparam int unsigned SeqErrorWidth = 27;

  local_index_t index;

  assign index = read_index_i;

  // ===========================================================================
  // Flat word arrays per block
  // ===========================================================================

  localparam int unsigned BlockWords = 64;

  data_t evt_words [BlockWords];
  data_t pwe_words [BlockWords];
  data_t tsn_words [BlockWords];
  data_t lim_words [BlockWords];
  data_t bud_words [BlockWords];
  data_t seq_words [BlockWords];
  data_t acc_words [BlockWords];
  data_t cpm_words [BlockWords];
  data_t drp_words [BlockWords];
  data_t core_words[BlockWords];
  data_t ddt_words [BlockWords];
  data_t vtr_words [BlockWords];

  data_t ldo_count_words[BlockWords];
  data_t ldo_core_words [BlockWords];
  data_t ldo_fault_words[BlockWords];

  always_comb begin
    for (int w = 0; w < BlockWords; w++) begin
      evt_words[w]  = '0;
      pwe_words[w]  = '0;
      tsn_words[w]  = '0;
      lim_words[w]  = '0;
      bud_words[w]  = '0;
      seq_words[w]  = '0;
      acc_words[w]  = '0;
      cpm_words[w]  = '0;
      drp_words[w]  = '0;
      core_words[w] = '0;
      ddt_words[w]  = '0;
      vtr_words[w]  = '0;

      ldo_count_words[w] = '0;
      ldo_core_words[w]  = '0;
      ldo_fault_words[w] = '0;
    end

    // telemetry ingest
    evt_words[0] = DataW'(evt_status_i.collecting);
    evt_words[1] = evt_status_i.accepted;
    evt_words[2] = evt_status_i.duplicate;
    evt_words[3] = evt_status_i.late;
    evt_words[4] = evt_status_i.gap;
    evt_words[5] = evt_status_i.malformed;
    evt_words[6] = evt_status_i.stale[WordBits-1:0];
    evt_words[7] = evt_status_i.stale[NumCores-1:WordBits];

    // estimator
    pwe_words[5][PweNumberLsb+:IntervalNumW] = pwe_status_i.number;
    pwe_words[5][PweLenLsb+:IntervalLenW]    = pwe_status_i.interval_len;
    for (int d = 0; d < NumDomains; d++) begin
      pwe_words[PwePowerWord+2*d]   = estimate_i.power[d][WordBits-1:0];
      pwe_words[PwePowerWord+2*d+1] = DataW'(estimate_i.power[d][PowerW-1:WordBits]);
    end
    pwe_words[PwePackageWord] = estimate_i.package_power[WordBits-1:0];
    pwe_words[PwePackageWord+1] = DataW'(estimate_i.package_power[PackagePowerW-1:WordBits]);

    // thermal
    tsn_words[TsnStatusWord][NumDomains-1:0] = thermal_i.hot;
    tsn_words[TsnStatusWord][TsnCriticalBit] = tsn_status_i.critical;
    tsn_words[TsnBadIndexWord] = tsn_status_i.bad_index;
    for (int d = 0; d < NumDomains; d++) begin
      tsn_words[TsnTempWord+d][TempW-1:0]            = thermal_i.temp[d];
      tsn_words[TsnTempWord+d][TsnPredictLsb+:TempW] = thermal_i.predicted[d];
    end

    // limiter
    lim_words[LimStatusWord][ReasonW-1:0] = lim_status_i.reason;
    lim_words[LimStatusWord][LimFloorBit] = lim_status_i.floor_bind;
    lim_words[LimStatusWord][LimAlertBit] = lim_status_i.alert_active;
    lim_words[LimStatusWord+1]            = DataW'(lim_status_i.budget);
    lim_words[LimStatusWord+2]            = DataW'(lim_status_i.pl1_average);
    lim_words[LimStatusWord+3]            = DataW'(lim_status_i.pl2_average);
    lim_words[LimStatusWord+4]            = DataW'(lim_status_i.current);

    // allocator
    bud_words[BudStatusWord][0]           = bud_status_i.busy;
    bud_words[BudFloorSumWord]            = DataW'(bud_status_i.floor_sum);
    bud_words[BudBudgetWord]              = DataW'(grants_i.budget);
    for (int d = 0; d < NumDomains; d++) begin
      bud_words[BudGrantWord+d] = DataW'(grants_i.grant[d]);
    end

    // sequencer
    seq_words[SeqErrorWord][SeqErrAckLsb+:NumDomains]   = seq_status_i.ack_timeout;
    seq_words[SeqErrorWord][SeqErrReadyLsb+:NumDomains] = seq_status_i.ready_timeout;
    seq_words[SeqErrorWord][SeqErrDivLsb+:NumDomains]   = seq_status_i.div_timeout;
    seq_words[SeqBadAckWord]                            = seq_status_i.bad_ack;
    for (int d = 0; d < NumDomains; d++) begin
      seq_words[SeqStateWord+d][SeqStateAppliedLsb+:EntryIdxW] = seq_status_i.domain[d].applied;
      seq_words[SeqStateWord+d][SeqStateTargetLsb+:EntryIdxW]  = seq_status_i.domain[d].target;
      seq_words[SeqStateWord+d][SeqStateBusyBit]               = seq_status_i.domain[d].busy;
      seq_words[SeqStateWord+d][SeqStateKnownBit]              = seq_status_i.domain[d].known;
      seq_words[SeqStateWord+d][SeqStateVidLowLsb+:VidW]       = seq_status_i.domain[d].vid_low;
      seq_words[SeqStateWord+d][SeqStateVidHighLsb+:VidW]      = seq_status_i.domain[d].vid_high;
    end

    // accounting
    for (int d = 0; d < NumDomains; d++) begin
      acc_words[2*d]   = acc_status_i.energy[d][WordBits-1:0];
      acc_words[2*d+1] = acc_status_i.energy[d][CounterW-1:WordBits];
    end
    for (int r = 0; r < NumReasons; r++) begin
      acc_words[AccResidWord+2*r]   = acc_status_i.residency[r][WordBits-1:0];
      acc_words[AccResidWord+2*r+1] = acc_status_i.residency[r][CounterW-1:WordBits];
    end

    // monitors
    for (int c = 0; c < NumClusters; c++) begin
      cpm_words[CpmClusterWord+c][MonCodeW-1:0]           = cpm_status_i.cluster_live[c];
      cpm_words[CpmClusterWord+c][CpmLowestLsb+:MonCodeW] = cpm_status_i.cluster_lowest[c];
    end
    for (int k = 0; k < NumCores; k++) begin
      core_words[k][MonCodeW-1:0]           = cpm_status_i.core_live[k];
      core_words[k][CpmLowestLsb+:MonCodeW] = cpm_status_i.core_lowest[k];
    end

    // droop response
    drp_words[DrpStatusWord][2*NumClusters-1:0] = drp_status_i.state;
    for (int c = 0; c < NumClusters; c++) begin
      drp_words[DrpSkipWord+c] = DataW'(drp_status_i.skip[c]);
    end

    // di/dt predictor
    ddt_words[DdtStatusWord][2*NumClusters-1:0] = ddt_status_i.state;
    for (int c = 0; c < NumClusters; c++) begin
      ddt_words[DdtEventsWord+c]                         = ddt_status_i.events[c];
      ddt_words[DdtLevelWord+c][DdtLevelPtLsb+:ThrottleW] = ddt_status_i.pre_throttle[c];
      ddt_words[DdtLevelWord+c][DdtLevelPsLsb+:SkipW]     = ddt_status_i.pre_skip[c];
    end

    // voltage trimming
    for (int c = 0; c < NumClusters; c++) begin
      vtr_words[VtrStatusWord+c][VtrTrimLsb+:TrimW]   = seq_trim_i[c].trim;
      vtr_words[VtrStatusWord+c][VtrImpliedLsb+:VidW] = seq_trim_i[c].implied;
      vtr_words[VtrStatusWord+c][VtrMemoryLsb+:TrimW] = seq_trim_i[c].memory;
      vtr_words[VtrLoweredWord+c]                     = vtr_status_i.lowered[c];
      vtr_words[VtrRaisedWord+c]                      = vtr_status_i.raised[c];
      vtr_words[VtrBackoffsWord+c]                    = vtr_status_i.backoffs[c];
    end

    // LDO counts, core state and faults
    for (int c = 0; c < NumClusters; c++) begin
      ldo_count_words[LdoCountWord+c]               = ldo_status_i.lowered[c];
      ldo_count_words[LdoCountWord+NumClusters+c]   = ldo_status_i.raised[c];
      ldo_count_words[LdoCountWord+2*NumClusters+c] = ldo_status_i.backoffs[c];
      ldo_count_words[LdoCountWord+3*NumClusters+c] = ldo_status_i.transfers[c];
      ldo_count_words[LdoCountWord+4*NumClusters+c] = ldo_status_i.dropout[c];
      ldo_count_words[LdoCountWord+5*NumClusters+c] = ldo_status_i.boosts[c];
      for (int j = 0; j < CoresPerCluster; j++) begin
        ldo_fault_words[LdoFaultWord+c][j] = ldo_status_i.core[c*CoresPerCluster+j].fault;
      end
    end
    for (int k = 0; k < NumCores; k++) begin
      ldo_core_words[k][LdoCoreTrimLsb+:LdoTrimW]  = ldo_status_i.core[k].trim;
      ldo_core_words[k][LdoCoreCountLsb+:LegW]     = ldo_status_i.core[k].count;
      ldo_core_words[k][LdoCoreModeLsb+:LdoModeW]  = ldo_status_i.core[k].mode;
      ldo_core_words[k][LdoCoreFaultBit]           = ldo_status_i.core[k].fault;
    end
  end

  // ===========================================================================
  // First mux level
  // ===========================================================================

  always_comb begin
    read_data_o               = '0;
    read_data_o[BlockEvt]     = evt_words[index];
    read_data_o[BlockPwe]     = pwe_words[index];
    read_data_o[BlockTsn]     = tsn_words[index];
    read_data_o[BlockLim]     = lim_words[index];
    read_data_o[BlockBud]     = bud_words[index];
    read_data_o[BlockSeq]     = seq_words[index];
    read_data_o[BlockAcc]     = acc_words[index];
    read_data_o[BlockCpm]     = cpm_words[index];
    read_data_o[BlockDrp]     = drp_words[index];
    read_data_o[BlockCpmCore] = core_words[index];
    read_data_o[BlockDdt]     = ddt_words[index];
    read_data_o[BlockVtr]     = vtr_words[index];
  end

  // the LDO pages have their own multiplexer, see pmc_reg
  always_comb begin
    ldo_read_o                  = '0;
    ldo_read_o[LdoCountPage]    = ldo_count_words[index];
    ldo_read_o[LdoCorePage]     = ldo_core_words[index];
    ldo_read_o[LdoSettingsPage] = ldo_fault_words[index];
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Events go to the interrupt logic, and the remaining fields have no
  // register.
  logic unused_status;

  assign unused_status = ^{evt_status_i.error_event, evt_status_i.gap_event,
                           evt_status_i.stale_event, pwe_status_i.domain_valid,
                           estimate_i.valid, estimate_i.tick, estimate_i.number,
                           estimate_i.energy, estimate_i.vinv, thermal_i.period,
                           thermal_i.hottest, tsn_status_i.bad_index_event,
                           tsn_status_i.critical_event, tsn_status_i.hot_event,
                           lim_status_i.alert_event, lim_status_i.floor_event,
                           grants_i.valid, grants_i.drop, seq_status_i.timeout_event,
                           seq_status_i.bad_ack_event, seq_status_i.div_timeout_event,
                           drp_status_i.droop_event, ldo_status_i.fault_event};

  // the loop handshake of the sequencer goes to pmc_vtr only
  logic unused_trim;

  always_comb begin
    unused_trim = 1'b0;
    for (int c = 0; c < NumClusters; c++) begin
      unused_trim ^= seq_trim_i[c].settled ^ seq_trim_i[c].backoff_ack ^ seq_trim_i[c].untrimmed ^
                     seq_trim_i[c].deeper;
    end
  end

  `PMC_ASSERT(ReadIndexInRange, int'(index) < BlockWords)
  `PMC_ASSERT_INIT(SeqErrorFits, SeqErrDivLsb + NumDomains <= SeqErrorWidth)
  `PMC_ASSERT_INIT(PackageAfterPowers, PwePowerWord + 2 * NumDomains <= PwePackageWord)
  `PMC_ASSERT_INIT(LdoCountsFit, LdoCountWord + NumLdoCounts * NumClusters <= BlockWords)

endmodule
