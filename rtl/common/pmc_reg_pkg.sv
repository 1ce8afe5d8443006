// =============================================================================
// pmc_reg_pkg.sv : register offsets, fields and reset values
// =============================================================================

package pmc_reg_pkg;

  localparam int unsigned AddrW = 16;

  typedef logic [AddrW-1:0] reg_addr_t;

  // ===========================================================================
  // Global block
  // ===========================================================================

  localparam reg_addr_t GlbId           = 16'h0000;
  localparam reg_addr_t GlbCtrl         = 16'h0004;
  localparam reg_addr_t GlbIntStatus    = 16'h0008;
  localparam reg_addr_t GlbIntEnable    = 16'h000C;
  localparam reg_addr_t GlbPstCommit    = 16'h0010;
  localparam reg_addr_t GlbPstDone      = 16'h0014;
  localparam reg_addr_t GlbPstRefused   = 16'h0018;
  localparam reg_addr_t GlbPstFailed    = 16'h001C;
  localparam reg_addr_t GlbCoefCommit   = 16'h0020;
  localparam reg_addr_t GlbCoefDone     = 16'h0024;
  localparam reg_addr_t GlbTblCommit    = 16'h0028;
  localparam reg_addr_t GlbTblDone      = 16'h002C;
  localparam reg_addr_t GlbTblRefused   = 16'h0030;
  localparam reg_addr_t GlbSnapshot     = 16'h0034;
  localparam reg_addr_t GlbTableValid   = 16'h0038;

  localparam logic [31:0] GlbIdValue    = 32'h504D_4301;

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlLockBit   = 1;

  localparam int unsigned TblLeakBit    = 0;
  localparam int unsigned TblBudgetBit  = 1;

  // table valid fields
  localparam int unsigned ValidPstLsb   = 0;
  localparam int unsigned ValidCoefLsb  = 9;
  localparam int unsigned ValidLeakBit  = 17;
  localparam int unsigned ValidBudgetBit = 18;

  // ===========================================================================
  // Interrupt status bits
  // ===========================================================================

  localparam int unsigned IntPstDone         = 0;
  localparam int unsigned IntPstRefused      = 1;
  localparam int unsigned IntPstFailed       = 2;
  localparam int unsigned IntCoefDone        = 3;
  localparam int unsigned IntTblDone         = 4;
  localparam int unsigned IntTblRefused      = 5;
  localparam int unsigned IntTlmError        = 6;
  localparam int unsigned IntTlmGap          = 7;
  localparam int unsigned IntTlmStale        = 8;
  localparam int unsigned IntSensorError     = 9;
  localparam int unsigned IntVrTimeout       = 10;
  localparam int unsigned IntVrBadAck        = 11;
  localparam int unsigned IntDivTimeout      = 12;
  localparam int unsigned IntCritTrip        = 13;
  localparam int unsigned IntHotChange       = 14;
  localparam int unsigned IntDroop           = 15;
  localparam int unsigned IntAlert           = 16;
  localparam int unsigned IntFloorBind       = 17;
  localparam int unsigned IntLdoFault        = 18;
  localparam int unsigned IntSbxLease        = 19;
  localparam int unsigned IntSbxBoardRefused = 20;
  localparam int unsigned IntSbxDrop         = 21;
  localparam int unsigned NumInterrupts      = 22;

  // ===========================================================================
  // Telemetry ingest (pmc_evt)
  // ===========================================================================

  localparam reg_addr_t EvtStatus       = 16'h0100;
  localparam reg_addr_t EvtAccepted     = 16'h0104;
  localparam reg_addr_t EvtDuplicate    = 16'h0108;
  localparam reg_addr_t EvtLate         = 16'h010C;
  localparam reg_addr_t EvtGap          = 16'h0110;
  localparam reg_addr_t EvtMalformed    = 16'h0114;
  localparam reg_addr_t EvtStaleLo      = 16'h0118;
  localparam reg_addr_t EvtStaleHi      = 16'h011C;
  localparam reg_addr_t EvtClear        = 16'h0120;

  // ===========================================================================
  // Power estimator (pmc_pwe)
  // ===========================================================================

  localparam reg_addr_t PweInterval     = 16'h0200;
  localparam reg_addr_t PweTick         = 16'h0204;
  localparam reg_addr_t PweThermal      = 16'h0208;
  localparam reg_addr_t PweUncoreDyn    = 16'h020C;
  localparam reg_addr_t PweLeakAxis     = 16'h0210;
  localparam reg_addr_t PweStatus       = 16'h0214;
  localparam reg_addr_t PweLeakScale    = 16'h0220;
  localparam reg_addr_t PwePowerLo      = 16'h0280;
  localparam reg_addr_t PwePowerHi      = 16'h0284;
  localparam reg_addr_t PwePackageLo    = 16'h02C8;
  localparam reg_addr_t PwePackageHi    = 16'h02CC;

  localparam logic [31:0] PweIntervalReset  = 32'd400;
  localparam logic [31:0] PweTickReset      = 32'd1;
  localparam logic [31:0] PweThermalReset   = 32'd1;
  localparam logic [31:0] PweLeakScaleReset = 32'h0000_1000;

  // leak axis fields
  localparam int unsigned LeakAxisTempBaseLsb  = 0;
  localparam int unsigned LeakAxisTempShiftLsb = 12;
  localparam int unsigned LeakAxisVidBaseLsb   = 16;
  localparam int unsigned LeakAxisVidShiftLsb  = 24;

  // ===========================================================================
  // Thermal sensing (pmc_tsn)
  // ===========================================================================

  localparam reg_addr_t TsnHotSet       = 16'h0300;
  localparam reg_addr_t TsnHotClear     = 16'h0304;
  localparam reg_addr_t TsnCritical     = 16'h0308;
  localparam reg_addr_t TsnSlope        = 16'h030C;
  localparam reg_addr_t TsnStatus       = 16'h0310;
  localparam reg_addr_t TsnBadIndex     = 16'h0314;
  localparam reg_addr_t TsnClear        = 16'h0318;
  localparam reg_addr_t TsnDomainTemp   = 16'h0320;

  // 100, 95 and 120 degC
  localparam logic [31:0] TsnHotSetReset   = 32'h0000_0320;
  localparam logic [31:0] TsnHotClearReset = 32'h0000_02F8;
  localparam logic [31:0] TsnCriticalReset = 32'h0000_03C0;
  localparam logic [31:0] TsnSlopeReset    = 32'h0000_0000;

  // ===========================================================================
  // Limiter (pmc_lim)
  // ===========================================================================

  localparam reg_addr_t LimPl1          = 16'h0400;
  localparam reg_addr_t LimPl2          = 16'h0404;
  localparam reg_addr_t LimCurrent      = 16'h0408;
  localparam reg_addr_t LimTemp         = 16'h040C;
  localparam reg_addr_t LimAlertLevel   = 16'h0410;
  localparam reg_addr_t LimMinBudget    = 16'h0414;
  localparam reg_addr_t LimMaxBudget    = 16'h0418;
  localparam reg_addr_t LimPl1Alpha     = 16'h041C;
  localparam reg_addr_t LimPl2Alpha     = 16'h0420;
  localparam reg_addr_t LimPl1Kp        = 16'h0424;
  localparam reg_addr_t LimPl1Ki        = 16'h0428;
  localparam reg_addr_t LimPl2Kp        = 16'h042C;
  localparam reg_addr_t LimPl2Ki        = 16'h0430;
  localparam reg_addr_t LimCurrentKp    = 16'h0434;
  localparam reg_addr_t LimCurrentKi    = 16'h0438;
  localparam reg_addr_t LimThermalKp    = 16'h043C;
  localparam reg_addr_t LimThermalKi    = 16'h0440;
  localparam reg_addr_t LimStatus       = 16'h0444;
  localparam reg_addr_t LimBudget       = 16'h0448;
  localparam reg_addr_t LimPl1Average   = 16'h044C;
  localparam reg_addr_t LimPl2Average   = 16'h0450;
  localparam reg_addr_t LimCurrentNow   = 16'h0454;

  // 500 W limits and maximum, 5 W minimum, 1000 A, 105 degC
  localparam logic [31:0] LimPowerReset    = 32'h0000_FA00;
  localparam logic [31:0] LimCurrentReset  = 32'h0000_FA00;
  localparam logic [31:0] LimTempReset     = 32'h0000_0348;
  localparam logic [31:0] LimMinReset      = 32'h0000_0280;

  // recommended loop settings, section Loop settings of the limiter
  localparam logic [31:0] LimPl1AlphaReset   = 32'h000B_8000;
  localparam logic [31:0] LimPl2AlphaReset   = 32'h0069_8000;
  localparam logic [31:0] LimPl1KpReset      = 32'h0000_4000;
  localparam logic [31:0] LimPl1KiReset      = 32'h0009_8000;
  localparam logic [31:0] LimPl2KpReset      = 32'h0000_4000;
  localparam logic [31:0] LimPl2KiReset      = 32'h0005_8000;
  localparam logic [31:0] LimCurrentKpReset  = 32'h0005_8000;
  localparam logic [31:0] LimCurrentKiReset  = 32'h0006_8000;
  localparam logic [31:0] LimThermalKpReset  = 32'h0002_8000;
  localparam logic [31:0] LimThermalKiReset  = 32'h0006_8000;

  // LIM_PL2_ALPHA forecast dead time D
  localparam int unsigned LimPl2LeadLsb      = 21;
  localparam logic [31:0] LimPl2LeadMask     = 32'h01E0_0000;
  localparam logic [31:0] LimPl2LeadReset    = 32'h0000_0003;

  // fraction and shift fields
  localparam int unsigned FracLsb  = 0;
  localparam int unsigned ShiftLsb = 16;

  // ===========================================================================
  // Allocator (pmc_bud)
  // ===========================================================================

  // per domain d: weight at +16d, cap at +16d+4, floor at +16d+8
  localparam reg_addr_t BudTable        = 16'h0500;
  localparam reg_addr_t BudStatus       = 16'h0590;
  localparam reg_addr_t BudFloorSum     = 16'h0594;
  localparam reg_addr_t BudBudget       = 16'h0598;
  localparam reg_addr_t BudGrant        = 16'h05A0;

  localparam int unsigned BudStride       = 16;
  localparam int unsigned BudWeightOffset = 0;
  localparam int unsigned BudCapOffset    = 4;
  localparam int unsigned BudFloorOffset  = 8;

  // ===========================================================================
  // Sequencer (pmc_seq)
  // ===========================================================================

  localparam reg_addr_t SeqRequest      = 16'h0600;
  localparam reg_addr_t SeqAckTimeout   = 16'h0630;
  localparam reg_addr_t SeqReadyTimeout = 16'h0634;
  localparam reg_addr_t SeqDivTimeout   = 16'h0638;
  localparam reg_addr_t SeqError        = 16'h063C;
  localparam reg_addr_t SeqBadAck       = 16'h0640;
  localparam reg_addr_t SeqClear        = 16'h0644;
  localparam reg_addr_t SeqHysteresis   = 16'h0648;
  localparam reg_addr_t SeqState        = 16'h0650;

  localparam logic [31:0] SeqTimeoutReset    = 32'h0000_FFFF;
  localparam logic [31:0] SeqHysteresisReset = 32'h0000_0005;

  // error register fields
  localparam int unsigned SeqErrAckLsb   = 0;
  localparam int unsigned SeqErrReadyLsb = 9;
  localparam int unsigned SeqErrDivLsb   = 18;

  // state register fields
  localparam int unsigned SeqStateAppliedLsb = 0;
  localparam int unsigned SeqStateTargetLsb  = 5;
  localparam int unsigned SeqStateBusyBit    = 10;
  localparam int unsigned SeqStateKnownBit   = 11;
  localparam int unsigned SeqStateVidLowLsb  = 16;
  localparam int unsigned SeqStateVidHighLsb = 24;

  // ===========================================================================
  // Accounting (pmc_acc)
  // ===========================================================================

  localparam reg_addr_t AccEnergy       = 16'h0700;
  localparam reg_addr_t AccResidency    = 16'h0780;

  // ===========================================================================
  // Monitors (pmc_cpm)
  // ===========================================================================

  localparam reg_addr_t CpmThreshold    = 16'h0800;
  localparam reg_addr_t CpmMinClear     = 16'h0820;
  localparam reg_addr_t CpmClusterMin   = 16'h0840;
  localparam reg_addr_t CpmCoreMin      = 16'h0A00;

  localparam logic [31:0] CpmThresholdReset = 32'h0000_0000;

  // ===========================================================================
  // Droop response (pmc_drp)
  // ===========================================================================

  localparam reg_addr_t DrpLevel        = 16'h0900;
  localparam reg_addr_t DrpHold         = 16'h0904;
  localparam reg_addr_t DrpRelease      = 16'h0908;
  localparam reg_addr_t DrpDwell        = 16'h090C;
  localparam reg_addr_t DrpEscalate     = 16'h0910;
  localparam reg_addr_t DrpThrottle     = 16'h0914;
  localparam reg_addr_t DrpFallback     = 16'h0918;
  localparam reg_addr_t DrpThrottleStep = 16'h091C;
  localparam reg_addr_t DrpStatus       = 16'h0920;
  localparam reg_addr_t DrpSkip         = 16'h0940;

  localparam logic [31:0] DrpLevelReset        = 32'h0000_0008;
  localparam logic [31:0] DrpHoldReset         = 32'h0000_0040;
  localparam logic [31:0] DrpReleaseReset      = 32'h0000_0001;
  localparam logic [31:0] DrpDwellReset        = 32'h0000_0010;
  localparam logic [31:0] DrpEscalateReset     = 32'h0000_0002;
  localparam logic [31:0] DrpThrottleReset     = 32'h0000_0024;
  localparam logic [31:0] DrpFallbackReset     = 32'h0000_0004;
  localparam logic [31:0] DrpThrottleStepReset = 32'h0000_0001;

  // ===========================================================================
  // Di/dt predictor (pmc_ddt)
  // ===========================================================================

  localparam reg_addr_t DdtCtrl         = 16'h0B00;
  localparam reg_addr_t DdtDetect       = 16'h0B20;
  localparam reg_addr_t DdtResponse     = 16'h0B40;
  localparam reg_addr_t DdtTiming       = 16'h0B60;
  localparam reg_addr_t DdtEvents       = 16'h0B80;
  localparam reg_addr_t DdtClear        = 16'h0BA0;
  localparam reg_addr_t DdtStatus       = 16'h0BA4;
  localparam reg_addr_t DdtLevel        = 16'h0BC0;

  // recommended settings, predictor off
  localparam logic [31:0] DdtCtrlReset      = 32'h0000_0000;
  localparam logic [31:0] DdtDetectReset    = 32'h0020_1804;
  localparam logic [31:0] DdtResponseReset  = 32'h0000_0004;
  localparam logic [31:0] DdtTimingReset    = 32'h0008_0020;

  localparam int unsigned DdtEnableBit      = 0;
  localparam int unsigned DdtWindowLsb      = 0;
  localparam int unsigned DdtRiseLsb        = 8;
  localparam int unsigned DdtLevelLsb       = 16;
  localparam int unsigned DdtThrottleLsb    = 0;
  localparam int unsigned DdtSkipLsb        = 4;
  localparam int unsigned DdtHoldLsb        = 0;
  localparam int unsigned DdtDwellLsb       = 16;
  localparam int unsigned DdtLevelPtLsb     = 0;
  localparam int unsigned DdtLevelPsLsb     = 4;

  // DDT_DETECT writes outside these ranges are refused
  localparam int unsigned DdtWindowMin      = 1;
  localparam int unsigned DdtWindowMax      = 8;
  localparam int unsigned DdtRiseMin        = 1;
  localparam int unsigned DdtRiseMax        = 120;

  // ===========================================================================
  // Voltage trimming (pmc_vtr)
  // ===========================================================================

  localparam reg_addr_t VtrCtrl         = 16'h0C00;
  localparam reg_addr_t VtrLimit        = 16'h0C20;
  localparam reg_addr_t VtrTarget       = 16'h0C40;
  localparam reg_addr_t VtrWindow       = 16'h0C60;
  localparam reg_addr_t VtrStatus       = 16'h0C80;
  localparam reg_addr_t VtrLowered      = 16'h0CA0;
  localparam reg_addr_t VtrRaised       = 16'h0CC0;
  localparam reg_addr_t VtrBackoffs     = 16'h0CE0;
  localparam reg_addr_t VtrClear        = 16'h0D00;

  // trimming off, a band that never moves the trim, recommended window
  localparam logic [31:0] VtrCtrlReset      = 32'h0000_0000;
  localparam logic [31:0] VtrLimitReset     = 32'h0000_0000;
  localparam logic [31:0] VtrTargetReset    = 32'h0000_FF00;
  localparam logic [31:0] VtrWindowReset    = 32'h0402_0004;

  localparam int unsigned VtrEnableBit      = 0;
  localparam int unsigned VtrLimitLsb       = 0;
  localparam int unsigned VtrLowerLsb       = 0;
  localparam int unsigned VtrUpperLsb       = 8;
  localparam int unsigned VtrWindowLsb      = 0;
  localparam int unsigned VtrBackoffLsb     = 16;
  localparam int unsigned VtrHoldoffLsb     = 24;
  localparam int unsigned VtrTrimLsb        = 0;
  localparam int unsigned VtrImpliedLsb     = 8;
  localparam int unsigned VtrMemoryLsb      = 16;

  // VTR_WINDOW writes outside these ranges are refused, and so is a
  // VTR_TARGET write with LOWER above UPPER
  localparam int unsigned VtrWindowMin      = 1;
  localparam int unsigned VtrWindowMax      = 256;
  localparam int unsigned VtrBackoffMin     = 1;
  localparam int unsigned VtrBackoffMax     = 31;

  // ===========================================================================
  // Per-core LDO control (pmc_ldo)
  // ===========================================================================

  localparam reg_addr_t LdoLowered      = 16'h0D40;
  localparam reg_addr_t LdoRaised       = 16'h0D60;
  localparam reg_addr_t LdoBackoffs     = 16'h0D80;
  localparam reg_addr_t LdoTransfers    = 16'h0DA0;
  localparam reg_addr_t LdoDropout      = 16'h0DC0;
  localparam reg_addr_t LdoBoosts       = 16'h0DE0;
  localparam reg_addr_t LdoCore         = 16'h0E00;
  localparam reg_addr_t LdoCtrl         = 16'h0F00;
  localparam reg_addr_t LdoLimit        = 16'h0F20;
  localparam reg_addr_t LdoTarget       = 16'h0F40;
  localparam reg_addr_t LdoLoop         = 16'h0F60;
  localparam reg_addr_t LdoFault        = 16'h0F80;
  localparam reg_addr_t LdoClear        = 16'h0FA0;
  localparam reg_addr_t LdoBoost        = 16'h0FC0;

  // control off with every core unmasked, no core trim, the widest band,
  // recommended loop settings, boost off with its recommended settings
  localparam logic [31:0] LdoCtrlReset      = 32'h0000_FF00;
  localparam logic [31:0] LdoLimitReset     = 32'h0000_0000;
  localparam logic [31:0] LdoTargetReset    = 32'h0000_FF00;
  localparam logic [31:0] LdoLoopReset      = 32'h0420_0804;
  localparam logic [31:0] LdoBoostReset     = 32'h2004_0200;

  localparam int unsigned LdoEnableBit      = 0;
  localparam int unsigned LdoMaskLsb        = 8;
  localparam int unsigned LdoLimitLsb       = 0;
  localparam int unsigned LdoLowerLsb       = 0;
  localparam int unsigned LdoUpperLsb       = 8;
  localparam int unsigned LdoCoarseLsb      = 0;
  localparam int unsigned LdoRampLsb        = 8;
  localparam int unsigned LdoFloorLsb       = 16;
  localparam int unsigned LdoHoldoffLsb     = 24;
  localparam int unsigned LdoCoreTrimLsb    = 0;
  localparam int unsigned LdoCoreCountLsb   = 8;
  localparam int unsigned LdoCoreModeLsb    = 16;
  localparam int unsigned LdoCoreFaultBit   = 24;
  localparam int unsigned LdoBoostEnableBit    = 0;
  localparam int unsigned LdoBoostWindowLsb    = 8;
  localparam int unsigned LdoBoostThresholdLsb = 16;
  localparam int unsigned LdoBoostHoldLsb      = 24;

  // LDO_LOOP writes with COARSE or RAMP below these are refused, and so are
  // an LDO_TARGET write with LOWER above UPPER and an LDO_LIMIT write while
  // the cluster's control is on or a core regulates
  localparam int unsigned LdoCoarseMin      = 1;
  localparam int unsigned LdoRampMin        = 1;

  // LDO_BOOST writes with WINDOW outside these or THRESHOLD below the minimum
  // are refused
  localparam int unsigned LdoBoostWindowMin    = 1;
  localparam int unsigned LdoBoostWindowMax    = 4;
  localparam int unsigned LdoBoostThresholdMin = 1;

  // ===========================================================================
  // Socket budget exchange (pmc_sbx)
  // ===========================================================================

  localparam reg_addr_t SbxCtrl         = 16'h3000;
  localparam reg_addr_t SbxPeriod       = 16'h3004;
  localparam reg_addr_t SbxRetry        = 16'h3008;
  localparam reg_addr_t SbxLease        = 16'h300C;
  localparam reg_addr_t SbxBoard        = 16'h3010;
  localparam reg_addr_t SbxStatus       = 16'h3014;
  localparam reg_addr_t SbxMember       = 16'h3018;
  localparam reg_addr_t SbxNumbers      = 16'h301C;
  localparam reg_addr_t SbxFloor        = 16'h3020;
  localparam reg_addr_t SbxCap          = 16'h3030;
  localparam reg_addr_t SbxGrant        = 16'h3040;
  localparam reg_addr_t SbxOutstanding  = 16'h3050;
  localparam reg_addr_t SbxDemand       = 16'h3060;
  localparam reg_addr_t SbxGrants       = 16'h3070;
  localparam reg_addr_t SbxRetries      = 16'h3074;
  localparam reg_addr_t SbxDropped      = 16'h3078;
  localparam reg_addr_t SbxLeaseLosses  = 16'h307C;
  localparam reg_addr_t SbxClear        = 16'h3080;

  // exchange off, 2^16-cycle period, 500 W board, 5 W floors, 500 W caps
  localparam logic [31:0] SbxCtrlReset   = 32'h0000_0000;
  localparam logic [31:0] SbxPeriodReset = 32'h0000_0010;
  localparam logic [31:0] SbxRetryReset  = 32'h0000_1000;
  localparam logic [31:0] SbxLeaseReset  = 32'h0000_0012;
  localparam logic [31:0] SbxBoardReset  = 32'h0000_FA00;
  localparam logic [31:0] SbxFloorReset  = 32'h0000_0280;
  localparam logic [31:0] SbxCapReset    = 32'h0000_FA00;

  localparam int unsigned SbxEnableBit            = 0;
  localparam int unsigned SbxStatusBoardLsb       = 0;
  localparam int unsigned SbxStatusActiveBit      = 18;
  localparam int unsigned SbxStatusCoordinatorBit = 19;
  localparam int unsigned SbxStatusSocketLsb      = 20;
  localparam int unsigned SbxStatusCountLsb       = 22;
  localparam int unsigned SbxStatusResyncedBit    = 25;
  localparam int unsigned SbxStatusLeaseBit       = 26;
  localparam int unsigned SbxStatusLostBit        = 27;
  localparam int unsigned SbxMemberCeilingLsb     = 0;
  localparam int unsigned SbxMemberFloorLsb       = 16;
  localparam int unsigned SbxNumbersEpochLsb      = 0;
  localparam int unsigned SbxNumbersSeqLsb        = 4;
  localparam int unsigned SbxNumbersReportLsb     = 8;
  localparam int unsigned SbxGrantAckedLsb        = 0;
  localparam int unsigned SbxGrantCountedLsb      = 16;
  localparam int unsigned SbxOutGrantLsb          = 0;
  localparam int unsigned SbxOutValidBit          = 16;
  localparam int unsigned SbxOutStateLsb          = 17;
  localparam int unsigned SbxOutEpochLsb          = 20;
  localparam int unsigned SbxOutSeqLsb            = 24;
  localparam int unsigned SbxDemandLsb            = 0;
  localparam int unsigned SbxAverageLsb           = 16;

  // SBX_PERIOD, SBX_RETRY, SBX_LEASE and SBX_FLOOR writes outside these are
  // refused, and LEASE must stay at least SbxLeaseGap above E
  localparam int unsigned SbxPeriodMin  = 10;
  localparam int unsigned SbxPeriodMax  = 20;
  localparam int unsigned SbxRetryMin   = 2176;
  localparam int unsigned SbxLeaseMax   = 23;
  localparam int unsigned SbxLeaseGap   = 2;
  localparam int unsigned SbxFloorMin   = 640;

  // ===========================================================================
  // Tables
  // ===========================================================================

  localparam reg_addr_t TblLeak         = 16'h1000;
  localparam reg_addr_t TblMonOffset    = 16'h1400;
  localparam reg_addr_t TblSensorCal    = 16'h1800;
  localparam reg_addr_t TblCoef         = 16'h2000;
  localparam reg_addr_t TblPstate       = 16'h4000;

  localparam int unsigned PstateDomainStride = 256;
  localparam int unsigned PstateEntryStride  = 8;

  // sensor calibration word: gain [15:0] U4.12, offset [27:16]
  localparam logic [31:0] SensorCalReset = 32'h0000_1000;

  // P-state word 0: VID [7:0], divider [15:8], nominal power [31:16]
  // P-state word 1: V squared [15:0], 1/V [31:16]

  // table bus wait bound in cycles
  localparam int unsigned TableWaitMax = 96;

endpackage
