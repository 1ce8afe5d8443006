// =============================================================================
// pmc_reg_cfg.sv : unit configuration registers and flop table shadows
// =============================================================================

`include "pmc_assert.svh"

module pmc_reg_cfg
  import pmc_pkg::*;
  import pmc_reg_pkg::*;
  import pmc_reg_map_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  reg_write_t     write_i,
    input  local_index_t   read_index_i,
    output block_data_t    read_data_o,
    output cfg_pwe_t       cfg_pwe_o,
    output cfg_tsn_t       cfg_tsn_o,
    output cfg_lim_t       cfg_lim_o,
    output cfg_seq_t       cfg_seq_o,
    output cfg_cpm_t       cfg_cpm_o,
    output cfg_drp_t       cfg_drp_o,
    output cfg_ddt_t       cfg_ddt_o,
    output cfg_vtr_t       cfg_vtr_o,
    output cfg_ldo_t       cfg_ldo_o,
    output ldo_page_data_t ldo_read_o,
    output leak_table_t    leak_table_o,
    output budget_table_t  budget_table_o
);

  // ===========================================================================
  // Word indices within each block
  // ===========================================================================

  localparam local_index_t PweIntervalWord = 6'd0;
  localparam local_index_t PweTickWord = 6'd1;
  localparam local_index_t PweThermalWord = 6'd2;
  localparam local_index_t PweUncoreWord = 6'd3;
  localparam local_index_t PweLeakAxisWord = 6'd4;
  localparam local_index_t PweLeakScaleWord = 6'd8;

  localparam local_index_t TsnHotSetWord = 6'd0;
  localparam local_index_t TsnHotClearWord = 6'd1;
  localparam local_index_t TsnCriticalWord = 6'd2;
  localparam local_index_t TsnSlopeWord = 6'd3;

  localparam local_index_t SeqAckWord = 6'd12;
  localparam local_index_t SeqReadyWord = 6'd13;
  localparam local_index_t SeqDivWord = 6'd14;
  localparam local_index_t SeqHysteresisWord = 6'd18;

  localparam local_index_t DrpLevelWord = 6'd0;
  localparam local_index_t DrpHoldWord = 6'd1;
  localparam local_index_t DrpReleaseWord = 6'd2;
  localparam local_index_t DrpDwellWord = 6'd3;
  localparam local_index_t DrpEscalateWord = 6'd4;
  localparam local_index_t DrpThrottleWord = 6'd5;
  localparam local_index_t DrpFallbackWord = 6'd6;
  localparam local_index_t DrpThrottleStepWord = 6'd7;

  // predictor words: register in index bits [5:3], cluster in [2:0]
  localparam int unsigned DdtWordSelectLsb = 3;
  localparam logic [2:0] DdtCtrlSelect = 3'd0;
  localparam logic [2:0] DdtDetectSelect = 3'd1;
  localparam logic [2:0] DdtResponseSelect = 3'd2;
  localparam logic [2:0] DdtTimingSelect = 3'd3;
  localparam int unsigned DdtDetectWord = 8;
  localparam int unsigned DdtResponseWord = 16;
  localparam int unsigned DdtTimingWord = 24;

  // trimming settings: register in index bits [4:3], cluster in [2:0]
  localparam int unsigned VtrWordSelectLsb = 3;
  localparam int unsigned VtrSettingsBit = 5;
  localparam logic [1:0] VtrCtrlSelect = 2'd0;
  localparam logic [1:0] VtrLimitSelect = 2'd1;
  localparam logic [1:0] VtrTargetSelect = 2'd2;
  localparam logic [1:0] VtrWindowSelect = 2'd3;
  localparam int unsigned VtrLimitWord = 8;
  localparam int unsigned VtrTargetWord = 16;
  localparam int unsigned VtrWindowWord = 24;

  // LDO settings words
  localparam int unsigned LdoLimitWord = 8;
  localparam int unsigned LdoTargetWord = 16;
  localparam int unsigned LdoLoopWord = 24;
  localparam int unsigned LdoBoostWord = 48;

  localparam int unsigned NumLimWords = 17;
  localparam int unsigned BudWords = 4;

  localparam int unsigned SlopeShiftLsb = 16;
  localparam int unsigned CpmEmergencyLsb = 8;
  localparam int unsigned WarningThrottleLsb = 4;

  // ===========================================================================
  // Write decode
  // ===========================================================================

  logic  pwe_write;
  logic  tsn_write;
  logic  lim_write;
  logic  bud_write;
  logic  seq_write;
  logic  cpm_write;
  logic  drp_write;
  logic  leak_write;
  logic  ddt_write;
  logic  vtr_write;
  logic  ldo_write;
  data_t wdata;

  assign pwe_write  = write_i.valid && write_i.block == BlockPwe;
  assign tsn_write  = write_i.valid && write_i.block == BlockTsn;
  assign lim_write  = write_i.valid && write_i.block == BlockLim;
  assign bud_write  = write_i.valid && write_i.block == BlockBud;
  assign seq_write  = write_i.valid && write_i.block == BlockSeq;
  assign cpm_write  = write_i.valid && write_i.block == BlockCpm;
  assign drp_write  = write_i.valid && write_i.block == BlockDrp;
  assign leak_write = write_i.valid && write_i.block == BlockLeak;
  assign ddt_write  = write_i.valid && write_i.block == BlockDdt;
  assign vtr_write  = write_i.valid && write_i.block == BlockVtr;
  assign ldo_write  = write_i.valid && write_i.block == BlockLdo;
  assign wdata      = write_i.data;

  // ===========================================================================
  // Clamped period registers
  // ===========================================================================

  interval_len_t interval_clamped;
  period_len_t   tick_clamped;
  period_len_t   thermal_clamped;

  function automatic period_len_t clamp_period(data_t value);
    if (value < DataW'(PeriodLenMin)) return PeriodLenMin;
    if (value > DataW'(PeriodLenMax)) return PeriodLenMax;
    return PeriodLenW'(value);
  endfunction

  always_comb begin
    if (wdata < DataW'(IntervalLenMin)) interval_clamped = IntervalLenMin;
    else if (wdata > DataW'(IntervalLenMax)) interval_clamped = IntervalLenMax;
    else interval_clamped = IntervalLenW'(wdata);
  end

  assign tick_clamped    = clamp_period(wdata);
  assign thermal_clamped = clamp_period(wdata);

  // ===========================================================================
  // Estimator
  // ===========================================================================

  cfg_pwe_t pwe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwe_q              <= '0;
      pwe_q.interval_len <= IntervalLenW'(PweIntervalReset);
      pwe_q.tick_len     <= PeriodLenW'(PweTickReset);
      pwe_q.thermal_len  <= PeriodLenW'(PweThermalReset);
      for (int d = 0; d < NumDomains; d++) begin
        pwe_q.leak_scale[d] <= GainW'(PweLeakScaleReset);
      end
    end else if (pwe_write) begin
      unique case (write_i.index)
        PweIntervalWord: pwe_q.interval_len <= interval_clamped;
        PweTickWord:     pwe_q.tick_len <= tick_clamped;
        PweThermalWord:  pwe_q.thermal_len <= thermal_clamped;
        PweUncoreWord:   pwe_q.uncore_dyn <= wdata[UncoreDynW-1:0];
        PweLeakAxisWord: begin
          pwe_q.leak_axis.temp_base  <= wdata[LeakAxisTempBaseLsb+:TempW];
          pwe_q.leak_axis.temp_shift <= wdata[LeakAxisTempShiftLsb+:4];
          pwe_q.leak_axis.vid_base   <= wdata[LeakAxisVidBaseLsb+:VidW];
          pwe_q.leak_axis.vid_shift  <= wdata[LeakAxisVidShiftLsb+:3];
        end
        default: begin
          for (int d = 0; d < NumDomains; d++) begin
            if (write_i.index == PweLeakScaleWord + local_index_t'(d)) begin
              pwe_q.leak_scale[d] <= wdata[GainW-1:0];
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Thermal thresholds
  // ===========================================================================

  cfg_tsn_t tsn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tsn_q.hot_set     <= TempW'(TsnHotSetReset);
      tsn_q.hot_clear   <= TempW'(TsnHotClearReset);
      tsn_q.critical    <= TempW'(TsnCriticalReset);
      tsn_q.slope_gain  <= FracW'(TsnSlopeReset);
      tsn_q.slope_shift <= 4'(TsnSlopeReset >> SlopeShiftLsb);
    end else if (tsn_write) begin
      unique case (write_i.index)
        TsnHotSetWord: tsn_q.hot_set <= wdata[TempW-1:0];
        TsnHotClearWord: tsn_q.hot_clear <= wdata[TempW-1:0];
        TsnCriticalWord: tsn_q.critical <= wdata[TempW-1:0];
        TsnSlopeWord: begin
          tsn_q.slope_gain  <= wdata[FracW-1:0];
          tsn_q.slope_shift <= wdata[SlopeShiftLsb+:4];
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Limiter
  // ===========================================================================

  // One flat word per register, in offset order, so the write and the read
  // share one index.
  localparam data_t PowerMask = 32'h0000_FFFF;
  localparam data_t TempMask = 32'h0000_0FFF;
  localparam data_t FracMask = 32'h001F_FFFF;

  // LIM_PL2_ALPHA also holds the forecast dead time
  localparam data_t LeadMask = FracMask | LimPl2LeadMask;

  // thermal KI down to PL1, in reverse offset order
  localparam logic [NumLimWords-1:0][DataW-1:0] LimReset = {
    LimThermalKiReset,
    LimThermalKpReset,
    LimCurrentKiReset,
    LimCurrentKpReset,
    LimPl2KiReset,
    LimPl2KpReset,
    LimPl1KiReset,
    LimPl1KpReset,
    LimPl2AlphaReset,
    LimPl1AlphaReset,
    LimPowerReset,
    LimMinReset,
    LimMinReset,
    LimTempReset,
    LimCurrentReset,
    LimPowerReset,
    LimPowerReset
  };

  localparam logic [NumLimWords-1:0][DataW-1:0] LimMask = {
    {8{FracMask}}, LeadMask, FracMask, PowerMask, PowerMask, PowerMask, TempMask, PowerMask,
    PowerMask, PowerMask
  };

  logic [NumLimWords-1:0][DataW-1:0] lim_words;
  logic [NumLimWords-1:0][DataW-1:0] lim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lim_q <= LimReset;
    end else if (lim_write && write_i.index < local_index_t'(NumLimWords)) begin
      lim_q[write_i.index] <= wdata & LimMask[write_i.index];
    end
  end

  function automatic frac_shift_t to_frac_shift(logic [ShiftLsb+ShiftW-1:0] word);
    frac_shift_t value;
    value.frac  = word[FracLsb+:FracW];
    value.shift = word[ShiftLsb+:ShiftW];
    return value;
  endfunction

  assign lim_words                 = lim_q;

  assign cfg_lim_o.pl1             = lim_words[0][BudgetW-1:0];
  assign cfg_lim_o.pl2             = lim_words[1][BudgetW-1:0];
  assign cfg_lim_o.current         = lim_words[2][CurrentW-1:0];
  assign cfg_lim_o.temp            = lim_words[3][TempW-1:0];
  assign cfg_lim_o.alert_level     = lim_words[4][BudgetW-1:0];
  assign cfg_lim_o.min_budget      = lim_words[5][BudgetW-1:0];
  assign cfg_lim_o.max_budget      = lim_words[6][BudgetW-1:0];
  assign cfg_lim_o.pl1_alpha       = to_frac_shift(lim_words[7][ShiftLsb+ShiftW-1:0]);
  assign cfg_lim_o.pl2_alpha       = to_frac_shift(lim_words[8][ShiftLsb+ShiftW-1:0]);
  assign cfg_lim_o.pl2_lead        = lim_words[8][LimPl2LeadLsb+:LeadW];
  assign cfg_lim_o.pl1_gain.kp     = to_frac_shift(lim_words[9][ShiftLsb+ShiftW-1:0]);
  assign cfg_lim_o.pl1_gain.ki     = to_frac_shift(lim_words[10][ShiftLsb+ShiftW-1:0]);
  assign cfg_lim_o.pl2_gain.kp     = to_frac_shift(lim_words[11][ShiftLsb+ShiftW-1:0]);
  assign cfg_lim_o.pl2_gain.ki     = to_frac_shift(lim_words[12][ShiftLsb+ShiftW-1:0]);
  assign cfg_lim_o.current_gain.kp = to_frac_shift(lim_words[13][ShiftLsb+ShiftW-1:0]);
  assign cfg_lim_o.current_gain.ki = to_frac_shift(lim_words[14][ShiftLsb+ShiftW-1:0]);
  assign cfg_lim_o.thermal_gain.kp = to_frac_shift(lim_words[15][ShiftLsb+ShiftW-1:0]);
  assign cfg_lim_o.thermal_gain.ki = to_frac_shift(lim_words[16][ShiftLsb+ShiftW-1:0]);

  // ===========================================================================
  // Budget table shadow
  // ===========================================================================

  budget_table_t budget_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
    end else if (bud_write) begin
      for (int d = 0; d < NumDomains; d++) begin
        if (write_i.index == local_index_t'(BudWords * d)) begin
          budget_q.domain[d].weight <= wdata[WeightW-1:0];
        end
        if (write_i.index == local_index_t'(BudWords * d + 1)) begin
          budget_q.domain[d].cap <= wdata[BudgetW-1:0];
        end
        if (write_i.index == local_index_t'(BudWords * d + 2)) begin
          budget_q.domain[d].floor <= wdata[BudgetW-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  cfg_seq_t seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q               <= '0;
      seq_q.ack_timeout   <= TimeoutW'(SeqTimeoutReset);
      seq_q.ready_timeout <= TimeoutW'(SeqTimeoutReset);
      seq_q.div_timeout   <= TimeoutW'(SeqTimeoutReset);
      seq_q.hysteresis    <= HysteresisW'(SeqHysteresisReset);
    end else if (seq_write) begin
      unique case (write_i.index)
        SeqAckWord:        seq_q.ack_timeout <= wdata[TimeoutW-1:0];
        SeqReadyWord:      seq_q.ready_timeout <= wdata[TimeoutW-1:0];
        SeqDivWord:        seq_q.div_timeout <= wdata[TimeoutW-1:0];
        SeqHysteresisWord: seq_q.hysteresis <= wdata[HysteresisW-1:0];
        default: begin
          for (int d = 0; d < NumDomains; d++) begin
            if (write_i.index == local_index_t'(d)) begin
              seq_q.request[d] <= wdata[EntryIdxW-1:0];
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Monitor thresholds
  // ===========================================================================

  cfg_cpm_t cpm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpm_q <= '0;
    end else if (cpm_write) begin
      for (int c = 0; c < NumClusters; c++) begin
        if (write_i.index == local_index_t'(c)) begin
          cpm_q.threshold[c].warning   <= wdata[MonCodeW-1:0];
          cpm_q.threshold[c].emergency <= wdata[CpmEmergencyLsb+:MonCodeW];
        end
      end
    end
  end

  // ===========================================================================
  // Droop response
  // ===========================================================================

  cfg_drp_t drp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drp_q.emergency_level    <= SkipW'(DrpLevelReset);
      drp_q.hold               <= CycleW'(DrpHoldReset);
      drp_q.release_step       <= SkipW'(DrpReleaseReset);
      drp_q.dwell              <= CycleW'(DrpDwellReset);
      drp_q.escalate_step      <= SkipW'(DrpEscalateReset);
      drp_q.emergency_throttle <= ThrottleW'(DrpThrottleReset);
      drp_q.warning_throttle   <= ThrottleW'(DrpThrottleReset >> WarningThrottleLsb);
      drp_q.fallback           <= SkipW'(DrpFallbackReset);
      drp_q.throttle_step      <= ThrottleW'(DrpThrottleStepReset);
    end else if (drp_write) begin
      unique case (write_i.index)
        DrpLevelWord:        drp_q.emergency_level <= wdata[SkipW-1:0];
        DrpHoldWord:         drp_q.hold <= wdata[CycleW-1:0];
        DrpReleaseWord:      drp_q.release_step <= wdata[SkipW-1:0];
        DrpDwellWord:        drp_q.dwell <= wdata[CycleW-1:0];
        DrpEscalateWord:     drp_q.escalate_step <= wdata[SkipW-1:0];
        DrpThrottleWord: begin
          drp_q.emergency_throttle <= wdata[ThrottleW-1:0];
          drp_q.warning_throttle   <= wdata[WarningThrottleLsb+:ThrottleW];
        end
        DrpFallbackWord:     drp_q.fallback <= wdata[SkipW-1:0];
        DrpThrottleStepWord: drp_q.throttle_step <= wdata[ThrottleW-1:0];
        default:             ;
      endcase
    end
  end

  // ===========================================================================
  // Di/dt predictor
  // ===========================================================================

  localparam ddt_cluster_t DdtClusterReset = '{
      enable:   DdtCtrlReset[DdtEnableBit],
      window:   DdtDetectReset[DdtWindowLsb+:WindowW],
      rise:     DdtDetectReset[DdtRiseLsb+:HintSumW],
      level:    DdtDetectReset[DdtLevelLsb+:HintSumW],
      throttle: DdtResponseReset[DdtThrottleLsb+:ThrottleW],
      skip:     DdtResponseReset[DdtSkipLsb+:SkipW],
      hold:     DdtTimingReset[DdtHoldLsb+:CycleW],
      dwell:    DdtTimingReset[DdtDwellLsb+:CycleW]
  };

  cfg_ddt_t   ddt_q;
  logic [2:0] ddt_select;

  assign ddt_select = write_i.index[DdtWordSelectLsb+:3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ddt_q.cluster <= {NumClusters{DdtClusterReset}};
    end else if (ddt_write) begin
      for (int c = 0; c < NumClusters; c++) begin
        if (write_i.index[DdtWordSelectLsb-1:0] == 3'(c)) begin
          unique case (ddt_select)
            DdtCtrlSelect: ddt_q.cluster[c].enable <= wdata[DdtEnableBit];
            DdtDetectSelect: begin
              ddt_q.cluster[c].window <= wdata[DdtWindowLsb+:WindowW];
              ddt_q.cluster[c].rise   <= wdata[DdtRiseLsb+:HintSumW];
              ddt_q.cluster[c].level  <= wdata[DdtLevelLsb+:HintSumW];
            end
            DdtResponseSelect: begin
              ddt_q.cluster[c].throttle <= wdata[DdtThrottleLsb+:ThrottleW];
              ddt_q.cluster[c].skip     <= wdata[DdtSkipLsb+:SkipW];
            end
            DdtTimingSelect: begin
              ddt_q.cluster[c].hold  <= wdata[DdtHoldLsb+:CycleW];
              ddt_q.cluster[c].dwell <= wdata[DdtDwellLsb+:CycleW];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // ===========================================================================
  // Voltage trimming
  // ===========================================================================

  // The write checks in pmc_reg keep WINDOW and BACKOFF in range and LOWER at
  // or below UPPER, so the fields are stored as written.
  localparam vtr_cluster_t VtrClusterReset = '{
      enable:  VtrCtrlReset[VtrEnableBit],
      limit:   VtrLimitReset[VtrLimitLsb+:TrimW],
      lower:   VtrTargetReset[VtrLowerLsb+:MonCodeW],
      upper:   VtrTargetReset[VtrUpperLsb+:MonCodeW],
      window:  VtrWindowReset[VtrWindowLsb+:TrimWindowW],
      backoff: VtrWindowReset[VtrBackoffLsb+:TrimW],
      holdoff: VtrWindowReset[VtrHoldoffLsb+:HoldoffW]
  };

  cfg_vtr_t   vtr_q;
  logic [1:0] vtr_select;

  // only the settings words, 0 to 31, are writable in this block
  assign vtr_select = write_i.index[VtrWordSelectLsb+:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vtr_q.cluster <= {NumClusters{VtrClusterReset}};
    end else if (vtr_write) begin
      for (int c = 0; c < NumClusters; c++) begin
        if (write_i.index[VtrWordSelectLsb-1:0] == 3'(c)) begin
          unique case (vtr_select)
            VtrCtrlSelect:  vtr_q.cluster[c].enable <= wdata[VtrEnableBit];
            VtrLimitSelect: vtr_q.cluster[c].limit <= wdata[VtrLimitLsb+:TrimW];
            VtrTargetSelect: begin
              vtr_q.cluster[c].lower <= wdata[VtrLowerLsb+:MonCodeW];
              vtr_q.cluster[c].upper <= wdata[VtrUpperLsb+:MonCodeW];
            end
            VtrWindowSelect: begin
              vtr_q.cluster[c].window  <= wdata[VtrWindowLsb+:TrimWindowW];
              vtr_q.cluster[c].backoff <= wdata[VtrBackoffLsb+:TrimW];
              vtr_q.cluster[c].holdoff <= wdata[VtrHoldoffLsb+:HoldoffW];
            end
          endcase
        end
      end
    end
  end

  // ===========================================================================
  // LDO settings
  // ===========================================================================

  // The write checks in pmc_reg keep COARSE, RAMP and the boost THRESHOLD
  // above zero, the boost WINDOW at 1 to 4 and LOWER at or below UPPER.
  // LDO_FAULT and LDO_CLEAR only send pulses from pmc_reg.
  localparam ldo_cluster_t LdoClusterReset = '{
      enable:          LdoCtrlReset[LdoEnableBit],
      mask:            LdoCtrlReset[LdoMaskLsb+:CoresPerCluster],
      limit:           LdoLimitReset[LdoLimitLsb+:LdoTrimW],
      lower:           LdoTargetReset[LdoLowerLsb+:MonCodeW],
      upper:           LdoTargetReset[LdoUpperLsb+:MonCodeW],
      coarse:          LdoLoopReset[LdoCoarseLsb+:LdoCoarseW],
      ramp:            LdoLoopReset[LdoRampLsb+:LegW],
      floor:           LdoLoopReset[LdoFloorLsb+:LegW],
      holdoff:         LdoLoopReset[LdoHoldoffLsb+:HoldoffW],
      boost_enable:    LdoBoostReset[LdoBoostEnableBit],
      boost_window:    LdoBoostReset[LdoBoostWindowLsb+:BoostWindowW],
      boost_threshold: LdoBoostReset[LdoBoostThresholdLsb+:HintW],
      boost_hold:      LdoBoostReset[LdoBoostHoldLsb+:BoostHoldW]
  };

  cfg_ldo_t   ldo_q;
  logic [2:0] ldo_select;

  assign ldo_select = write_i.index[LdoWordSelectLsb+:3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldo_q.cluster <= {NumClusters{LdoClusterReset}};
    end else if (ldo_write) begin
      for (int c = 0; c < NumClusters; c++) begin
        if (write_i.index[LdoWordSelectLsb-1:0] == 3'(c)) begin
          unique case (ldo_select)
            LdoCtrlSelect: begin
              ldo_q.cluster[c].enable <= wdata[LdoEnableBit];
              ldo_q.cluster[c].mask   <= wdata[LdoMaskLsb+:CoresPerCluster];
            end
            LdoLimitSelect: ldo_q.cluster[c].limit <= wdata[LdoLimitLsb+:LdoTrimW];
            LdoTargetSelect: begin
              ldo_q.cluster[c].lower <= wdata[LdoLowerLsb+:MonCodeW];
              ldo_q.cluster[c].upper <= wdata[LdoUpperLsb+:MonCodeW];
            end
            LdoLoopSelect: begin
              ldo_q.cluster[c].coarse  <= wdata[LdoCoarseLsb+:LdoCoarseW];
              ldo_q.cluster[c].ramp    <= wdata[LdoRampLsb+:LegW];
              ldo_q.cluster[c].floor   <= wdata[LdoFloorLsb+:LegW];
              ldo_q.cluster[c].holdoff <= wdata[LdoHoldoffLsb+:HoldoffW];
            end
            LdoBoostSelect: begin
              ldo_q.cluster[c].boost_enable    <= wdata[LdoBoostEnableBit];
              ldo_q.cluster[c].boost_window    <= wdata[LdoBoostWindowLsb+:BoostWindowW];
              ldo_q.cluster[c].boost_threshold <= wdata[LdoBoostThresholdLsb+:HintW];
              ldo_q.cluster[c].boost_hold      <= wdata[LdoBoostHoldLsb+:BoostHoldW];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // ===========================================================================
  // Leakage table shadow
  // ===========================================================================

  leak_table_t leak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_q <= '0;
    end else if (leak_write) begin
      leak_q.entry[write_i.index] <= wdata[LeakW-1:0];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign cfg_pwe_o      = pwe_q;
  assign cfg_tsn_o      = tsn_q;
  assign cfg_seq_o      = seq_q;
  assign cfg_cpm_o      = cpm_q;
  assign cfg_drp_o      = drp_q;
  assign cfg_ddt_o      = ddt_q;
  assign cfg_vtr_o      = vtr_q;
  assign cfg_ldo_o      = ldo_q;
  assign leak_table_o   = leak_q;
  assign budget_table_o = budget_q;

  // ===========================================================================
  // Read data, first mux level
  // ===========================================================================

  // Each block is laid out as a flat array of words, so that the read is one
  // indexed mux per block.
  localparam int unsigned BlockWords = 64;

  data_t pwe_words [BlockWords];
  data_t tsn_words [BlockWords];
  data_t lim_read  [BlockWords];
  data_t bud_words [BlockWords];
  data_t seq_words [BlockWords];
  data_t cpm_words [BlockWords];
  data_t drp_words [BlockWords];
  data_t leak_words[BlockWords];
  data_t ddt_words [BlockWords];
  data_t vtr_words [BlockWords];
  data_t ldo_words [BlockWords];

  always_comb begin
    for (int w = 0; w < BlockWords; w++) begin
      pwe_words[w]  = '0;
      tsn_words[w]  = '0;
      lim_read[w]   = '0;
      bud_words[w]  = '0;
      seq_words[w]  = '0;
      cpm_words[w]  = '0;
      drp_words[w]  = '0;
      leak_words[w] = DataW'(leak_q.entry[w]);
      ddt_words[w]  = '0;
      vtr_words[w]  = '0;
      ldo_words[w]  = '0;
    end

    // estimator
    pwe_words[PweIntervalWord]                             = DataW'(pwe_q.interval_len);
    pwe_words[PweTickWord]                                 = DataW'(pwe_q.tick_len);
    pwe_words[PweThermalWord]                              = DataW'(pwe_q.thermal_len);
    pwe_words[PweUncoreWord]                               = DataW'(pwe_q.uncore_dyn);
    pwe_words[PweLeakAxisWord][LeakAxisTempBaseLsb+:TempW] = pwe_q.leak_axis.temp_base;
    pwe_words[PweLeakAxisWord][LeakAxisTempShiftLsb+:4]    = pwe_q.leak_axis.temp_shift;
    pwe_words[PweLeakAxisWord][LeakAxisVidBaseLsb+:VidW]   = pwe_q.leak_axis.vid_base;
    pwe_words[PweLeakAxisWord][LeakAxisVidShiftLsb+:3]     = pwe_q.leak_axis.vid_shift;
    for (int d = 0; d < NumDomains; d++) begin
      pwe_words[int'(PweLeakScaleWord)+d] = DataW'(pwe_q.leak_scale[d]);
    end

    // thermal
    tsn_words[TsnHotSetWord]                  = DataW'(unsigned'(tsn_q.hot_set));
    tsn_words[TsnHotClearWord]                = DataW'(unsigned'(tsn_q.hot_clear));
    tsn_words[TsnCriticalWord]                = DataW'(unsigned'(tsn_q.critical));
    tsn_words[TsnSlopeWord][FracW-1:0]        = tsn_q.slope_gain;
    tsn_words[TsnSlopeWord][SlopeShiftLsb+:4] = tsn_q.slope_shift;

    // limiter
    for (int w = 0; w < NumLimWords; w++) begin
      lim_read[w] = lim_q[w];
    end

    // budget table
    for (int d = 0; d < NumDomains; d++) begin
      bud_words[BudWords*d]   = DataW'(budget_q.domain[d].weight);
      bud_words[BudWords*d+1] = DataW'(budget_q.domain[d].cap);
      bud_words[BudWords*d+2] = DataW'(budget_q.domain[d].floor);
    end

    // sequencer
    for (int d = 0; d < NumDomains; d++) begin
      seq_words[d] = DataW'(seq_q.request[d]);
    end
    seq_words[SeqAckWord]        = DataW'(seq_q.ack_timeout);
    seq_words[SeqReadyWord]      = DataW'(seq_q.ready_timeout);
    seq_words[SeqDivWord]        = DataW'(seq_q.div_timeout);
    seq_words[SeqHysteresisWord] = DataW'(seq_q.hysteresis);

    // monitor thresholds
    for (int c = 0; c < NumClusters; c++) begin
      cpm_words[c][MonCodeW-1:0]              = cpm_q.threshold[c].warning;
      cpm_words[c][CpmEmergencyLsb+:MonCodeW] = cpm_q.threshold[c].emergency;
    end

    // droop response
    drp_words[DrpLevelWord]                                   = DataW'(drp_q.emergency_level);
    drp_words[DrpHoldWord]                                    = DataW'(drp_q.hold);
    drp_words[DrpReleaseWord]                                 = DataW'(drp_q.release_step);
    drp_words[DrpDwellWord]                                   = DataW'(drp_q.dwell);
    drp_words[DrpEscalateWord]                                = DataW'(drp_q.escalate_step);
    drp_words[DrpThrottleWord][ThrottleW-1:0]                 = drp_q.emergency_throttle;
    drp_words[DrpThrottleWord][WarningThrottleLsb+:ThrottleW] = drp_q.warning_throttle;
    drp_words[DrpFallbackWord]                                = DataW'(drp_q.fallback);
    drp_words[DrpThrottleStepWord]                            = DataW'(drp_q.throttle_step);

    // di/dt predictor
    for (int c = 0; c < NumClusters; c++) begin
      ddt_words[c][DdtEnableBit]                              = ddt_q.cluster[c].enable;
      ddt_words[DdtDetectWord+c][DdtWindowLsb+:WindowW]       = ddt_q.cluster[c].window;
      ddt_words[DdtDetectWord+c][DdtRiseLsb+:HintSumW]        = ddt_q.cluster[c].rise;
      ddt_words[DdtDetectWord+c][DdtLevelLsb+:HintSumW]       = ddt_q.cluster[c].level;
      ddt_words[DdtResponseWord+c][DdtThrottleLsb+:ThrottleW] = ddt_q.cluster[c].throttle;
      ddt_words[DdtResponseWord+c][DdtSkipLsb+:SkipW]         = ddt_q.cluster[c].skip;
      ddt_words[DdtTimingWord+c][DdtHoldLsb+:CycleW]          = ddt_q.cluster[c].hold;
      ddt_words[DdtTimingWord+c][DdtDwellLsb+:CycleW]         = ddt_q.cluster[c].dwell;
    end

    // voltage trimming
    for (int c = 0; c < NumClusters; c++) begin
      vtr_words[c][VtrEnableBit]                            = vtr_q.cluster[c].enable;
      vtr_words[VtrLimitWord+c][VtrLimitLsb+:TrimW]         = vtr_q.cluster[c].limit;
      vtr_words[VtrTargetWord+c][VtrLowerLsb+:MonCodeW]     = vtr_q.cluster[c].lower;
      vtr_words[VtrTargetWord+c][VtrUpperLsb+:MonCodeW]     = vtr_q.cluster[c].upper;
      vtr_words[VtrWindowWord+c][VtrWindowLsb+:TrimWindowW] = vtr_q.cluster[c].window;
      vtr_words[VtrWindowWord+c][VtrBackoffLsb+:TrimW]      = vtr_q.cluster[c].backoff;
      vtr_words[VtrWindowWord+c][VtrHoldoffLsb+:HoldoffW]   = vtr_q.cluster[c].holdoff;
    end

    // LDO settings
    for (int c = 0; c < NumClusters; c++) begin
      ldo_words[c][LdoEnableBit]                         = ldo_q.cluster[c].enable;
      ldo_words[c][LdoMaskLsb+:CoresPerCluster]          = ldo_q.cluster[c].mask;
      ldo_words[LdoLimitWord+c][LdoLimitLsb+:LdoTrimW]   = ldo_q.cluster[c].limit;
      ldo_words[LdoTargetWord+c][LdoLowerLsb+:MonCodeW]  = ldo_q.cluster[c].lower;
      ldo_words[LdoTargetWord+c][LdoUpperLsb+:MonCodeW]  = ldo_q.cluster[c].upper;
      ldo_words[LdoLoopWord+c][LdoCoarseLsb+:LdoCoarseW] = ldo_q.cluster[c].coarse;
      ldo_words[LdoLoopWord+c][LdoRampLsb+:LegW]         = ldo_q.cluster[c].ramp;
      ldo_words[LdoLoopWord+c][LdoFloorLsb+:LegW]        = ldo_q.cluster[c].floor;
      ldo_words[LdoLoopWord+c][LdoHoldoffLsb+:HoldoffW]  = ldo_q.cluster[c].holdoff;

      ldo_words[LdoBoostWord+c][LdoBoostEnableBit]               = ldo_q.cluster[c].boost_enable;
      ldo_words[LdoBoostWord+c][LdoBoostWindowLsb+:BoostWindowW] = ldo_q.cluster[c].boost_window;
      ldo_words[LdoBoostWord+c][LdoBoostThresholdLsb+:HintW]     = ldo_q.cluster[c].boost_threshold;
      ldo_words[LdoBoostWord+c][LdoBoostHoldLsb+:BoostHoldW]     = ldo_q.cluster[c].boost_hold;
    end
  end

  always_comb begin
    read_data_o            = '0;
    read_data_o[BlockPwe]  = pwe_words[read_index_i];
    read_data_o[BlockTsn]  = tsn_words[read_index_i];
    read_data_o[BlockLim]  = lim_read[read_index_i];
    read_data_o[BlockBud]  = bud_words[read_index_i];
    read_data_o[BlockSeq]  = seq_words[read_index_i];
    read_data_o[BlockCpm]  = cpm_words[read_index_i];
    read_data_o[BlockDrp]  = drp_words[read_index_i];
    read_data_o[BlockLeak] = leak_words[read_index_i];
    read_data_o[BlockDdt]  = ddt_words[read_index_i];
    read_data_o[BlockVtr]  = vtr_words[read_index_i];
  end

  // the LDO settings page has its own multiplexer, see pmc_reg
  always_comb begin
    ldo_read_o                  = '0;
    ldo_read_o[LdoSettingsPage] = ldo_words[read_index_i];
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(IntervalInRange,
              pwe_q.interval_len >= IntervalLenMin && pwe_q.interval_len <= IntervalLenMax)
  `PMC_ASSERT(TickInRange, pwe_q.tick_len >= PeriodLenMin && pwe_q.tick_len <= PeriodLenMax)
  `PMC_ASSERT(ThermalInRange,
              pwe_q.thermal_len >= PeriodLenMin && pwe_q.thermal_len <= PeriodLenMax)
  `PMC_ASSERT(WriteLocal, !write_i.valid || write_i.block < block_e'(NumLocalBlocks) ||
                          write_i.block inside {BlockLdo, BlockSbx})

  `PMC_ASSERT(VtrWriteSettings, !vtr_write || !write_i.index[VtrSettingsBit])

  for (genvar c = 0; c < NumClusters; c++) begin : g_vtr_check
    `PMC_ASSERT(VtrWindowInRange, vtr_q.cluster[c].window >= TrimWindowW'(VtrWindowMin) &&
                                  vtr_q.cluster[c].window <= TrimWindowW'(VtrWindowMax))
    `PMC_ASSERT(VtrBackoffInRange, vtr_q.cluster[c].backoff >= TrimW'(VtrBackoffMin))
    `PMC_ASSERT(VtrTargetOrdered, vtr_q.cluster[c].lower <= vtr_q.cluster[c].upper)
  end

  for (genvar c = 0; c < NumClusters; c++) begin : g_ldo_check
    `PMC_ASSERT(LdoCoarseInRange, ldo_q.cluster[c].coarse >= LdoCoarseW'(LdoCoarseMin))
    `PMC_ASSERT(LdoRampInRange, ldo_q.cluster[c].ramp >= LegW'(LdoRampMin))
    `PMC_ASSERT(LdoTargetOrdered, ldo_q.cluster[c].lower <= ldo_q.cluster[c].upper)
    `PMC_ASSERT(LdoBoostInRange,
                ldo_q.cluster[c].boost_window >= BoostWindowW'(LdoBoostWindowMin) &&
                ldo_q.cluster[c].boost_window <= BoostWindowW'(LdoBoostWindowMax) &&
                ldo_q.cluster[c].boost_threshold >= HintW'(LdoBoostThresholdMin))
  end

endmodule
