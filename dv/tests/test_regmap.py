# =============================================================================
# test_regmap.py : register package and C header agreement
# =============================================================================

from __future__ import annotations

import re
import sys
from dataclasses import dataclass
from pathlib import Path

import pytest

REPO_ROOT = Path(__file__).resolve().parents[2]
PACKAGE = REPO_ROOT / "rtl" / "common" / "pmc_reg_pkg.sv"
sys.path.insert(0, str(REPO_ROOT / "dv" / "common"))

import regmap  # noqa: E402

# =============================================================================
# Package parser
# =============================================================================

_SV_LITERAL = re.compile(r"^(?:(\d+)?'([hdbo]))?([0-9A-Fa-f_]+)$")
_SV_PARAM = re.compile(r"^localparam\s+(.+?)\s+(\w+)\s*=\s*(.+?)\s*;$")


def _sv_value(text: str, where: str) -> int:
    match = _SV_LITERAL.match(text.strip())
    if not match:
        raise ValueError(f"{where}: unparsed value {text!r}")
    width, base, digits = match.groups()
    radix = {"h": 16, "d": 10, "b": 2, "o": 8, None: 10}[base]
    value = int(digits.replace("_", ""), radix)
    if width is not None and value >= 1 << int(width):
        raise ValueError(f"{where}: {text!r} overflows its width")
    return value


def parse_package(path: Path = PACKAGE) -> dict[str, int]:
    """Return every localparam of the package; any other statement raises."""
    text = re.sub(r"//[^\n]*", "", path.read_text())
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    params: dict[str, int] = {}
    inside = False
    for number, raw in enumerate(text.splitlines(), start=1):
        line = raw.strip()
        where = f"{path.name}:{number}"
        if not line:
            continue
        if re.match(r"^package\s+\w+\s*;$", line):
            inside = True
            continue
        if re.match(r"^endpackage\b", line):
            inside = False
            continue
        if not inside:
            raise ValueError(f"{where}: statement outside the package {line!r}")
        if re.match(r"^typedef\s+logic\s*\[\s*AddrW\s*-\s*1\s*:\s*0\s*\]\s+\w+\s*;$", line):
            continue
        match = _SV_PARAM.match(line)
        if not match:
            raise ValueError(f"{where}: unparsed line {line!r}")
        _, name, value = match.groups()
        params[name] = _sv_value(value, where)
    if not params:
        raise ValueError(f"{path}: no localparam found")
    return params


# =============================================================================
# Pairing table
# =============================================================================


def bit(mask: int) -> int:
    if mask <= 0 or mask & (mask - 1):
        raise ValueError(f"0x{mask:X} is not a single-bit mask")
    return mask.bit_length() - 1


# SV name -> C expression over the header's names
PAIRS = {
    "GlbId":              "PMC_GLB_ID",
    "GlbCtrl":            "PMC_GLB_CTRL",
    "GlbIntStatus":       "PMC_GLB_INT_STATUS",
    "GlbIntEnable":       "PMC_GLB_INT_ENABLE",
    "GlbPstCommit":       "PMC_GLB_PST_COMMIT",
    "GlbPstDone":         "PMC_GLB_PST_DONE",
    "GlbPstRefused":      "PMC_GLB_PST_REFUSED",
    "GlbPstFailed":       "PMC_GLB_PST_FAILED",
    "GlbCoefCommit":      "PMC_GLB_COEF_COMMIT",
    "GlbCoefDone":        "PMC_GLB_COEF_DONE",
    "GlbTblCommit":       "PMC_GLB_TBL_COMMIT",
    "GlbTblDone":         "PMC_GLB_TBL_DONE",
    "GlbTblRefused":      "PMC_GLB_TBL_REFUSED",
    "GlbSnapshot":        "PMC_GLB_SNAPSHOT",
    "GlbTableValid":      "PMC_GLB_TABLE_VALID",
    "GlbIdValue":         "PMC_GLB_ID_VALUE",
    "CtrlEnableBit":      "bit(PMC_CTRL_ENABLE)",
    "CtrlLockBit":        "bit(PMC_CTRL_LOCK)",
    "TblLeakBit":         "bit(PMC_TBL_LEAK)",
    "TblBudgetBit":       "bit(PMC_TBL_BUDGET)",
    "ValidPstLsb":        "PMC_VALID_PST_LSB",
    "ValidCoefLsb":       "PMC_VALID_COEF_LSB",
    "ValidLeakBit":       "bit(PMC_VALID_LEAK)",
    "ValidBudgetBit":     "bit(PMC_VALID_BUDGET)",
    "IntPstDone":         "bit(PMC_INT_PST_DONE)",
    "IntPstRefused":      "bit(PMC_INT_PST_REFUSED)",
    "IntPstFailed":       "bit(PMC_INT_PST_FAILED)",
    "IntCoefDone":        "bit(PMC_INT_COEF_DONE)",
    "IntTblDone":         "bit(PMC_INT_TBL_DONE)",
    "IntTblRefused":      "bit(PMC_INT_TBL_REFUSED)",
    "IntTlmError":        "bit(PMC_INT_TLM_ERROR)",
    "IntTlmGap":          "bit(PMC_INT_TLM_GAP)",
    "IntTlmStale":        "bit(PMC_INT_TLM_STALE)",
    "IntSensorError":     "bit(PMC_INT_SENSOR_ERROR)",
    "IntVrTimeout":       "bit(PMC_INT_VR_TIMEOUT)",
    "IntVrBadAck":        "bit(PMC_INT_VR_BAD_ACK)",
    "IntDivTimeout":      "bit(PMC_INT_DIV_TIMEOUT)",
    "IntCritTrip":        "bit(PMC_INT_CRIT_TRIP)",
    "IntHotChange":       "bit(PMC_INT_HOT_CHANGE)",
    "IntDroop":           "bit(PMC_INT_DROOP)",
    "IntAlert":           "bit(PMC_INT_ALERT)",
    "IntFloorBind":       "bit(PMC_INT_FLOOR_BIND)",
    "IntLdoFault":        "bit(PMC_INT_LDO_FAULT)",
    "IntSbxLease":        "bit(PMC_INT_SBX_LEASE)",
    "IntSbxBoardRefused": "bit(PMC_INT_SBX_BOARD_REFUSED)",
    "IntSbxDrop":         "bit(PMC_INT_SBX_DROP)",
    "NumInterrupts":      "PMC_NUM_INTERRUPTS",
    "EvtStatus":          "PMC_EVT_STATUS",
    "EvtAccepted":        "PMC_EVT_ACCEPTED",
    "EvtDuplicate":       "PMC_EVT_DUPLICATE",
    "EvtLate":            "PMC_EVT_LATE",
    "EvtGap":             "PMC_EVT_GAP",
    "EvtMalformed":       "PMC_EVT_MALFORMED",
    "EvtStaleLo":         "PMC_EVT_STALE_LO",
    "EvtStaleHi":         "PMC_EVT_STALE_HI",
    "EvtClear":           "PMC_EVT_CLEAR",
    "PweInterval":        "PMC_PWE_INTERVAL",
    "PweTick":            "PMC_PWE_TICK",
    "PweThermal":         "PMC_PWE_THERMAL",
    "PweUncoreDyn":       "PMC_PWE_UNCORE_DYN",
    "PweLeakAxis":        "PMC_PWE_LEAK_AXIS",
    "PweStatus":          "PMC_PWE_STATUS",
    "PweLeakScale":       "PMC_PWE_LEAK_SCALE(0)",
    "PwePowerLo":         "PMC_PWE_POWER_LO(0)",
    "PwePowerHi":         "PMC_PWE_POWER_HI(0)",
    "PwePackageLo":       "PMC_PWE_PACKAGE_LO",
    "PwePackageHi":       "PMC_PWE_PACKAGE_HI",
    "PweIntervalReset":   "PMC_PWE_INTERVAL_RESET",
    "PweTickReset":       "PMC_PWE_TICK_RESET",
    "PweThermalReset":    "PMC_PWE_THERMAL_RESET",
    "PweLeakScaleReset":  "PMC_PWE_LEAK_SCALE_RESET",
    "LeakAxisTempBaseLsb":  "PMC_LEAK_AXIS_TEMP_BASE_LSB",
    "LeakAxisTempShiftLsb": "PMC_LEAK_AXIS_TEMP_SHIFT_LSB",
    "LeakAxisVidBaseLsb":   "PMC_LEAK_AXIS_VID_BASE_LSB",
    "LeakAxisVidShiftLsb":  "PMC_LEAK_AXIS_VID_SHIFT_LSB",
    "TsnHotSet":          "PMC_TSN_HOT_SET",
    "TsnHotClear":        "PMC_TSN_HOT_CLEAR",
    "TsnCritical":        "PMC_TSN_CRITICAL",
    "TsnSlope":           "PMC_TSN_SLOPE",
    "TsnStatus":          "PMC_TSN_STATUS",
    "TsnBadIndex":        "PMC_TSN_BAD_INDEX",
    "TsnClear":           "PMC_TSN_CLEAR",
    "TsnDomainTemp":      "PMC_TSN_DOMAIN_TEMP(0)",
    "TsnHotSetReset":     "PMC_TSN_HOT_SET_RESET",
    "TsnHotClearReset":   "PMC_TSN_HOT_CLEAR_RESET",
    "TsnCriticalReset":   "PMC_TSN_CRITICAL_RESET",
    "TsnSlopeReset":      "PMC_TSN_SLOPE_RESET",
    "LimPl1":             "PMC_LIM_PL1",
    "LimPl2":             "PMC_LIM_PL2",
    "LimCurrent":         "PMC_LIM_CURRENT",
    "LimTemp":            "PMC_LIM_TEMP",
    "LimAlertLevel":      "PMC_LIM_ALERT_LEVEL",
    "LimMinBudget":       "PMC_LIM_MIN_BUDGET",
    "LimMaxBudget":       "PMC_LIM_MAX_BUDGET",
    "LimPl1Alpha":        "PMC_LIM_PL1_ALPHA",
    "LimPl2Alpha":        "PMC_LIM_PL2_ALPHA",
    "LimPl1Kp":           "PMC_LIM_PL1_KP",
    "LimPl1Ki":           "PMC_LIM_PL1_KI",
    "LimPl2Kp":           "PMC_LIM_PL2_KP",
    "LimPl2Ki":           "PMC_LIM_PL2_KI",
    "LimCurrentKp":       "PMC_LIM_CURRENT_KP",
    "LimCurrentKi":       "PMC_LIM_CURRENT_KI",
    "LimThermalKp":       "PMC_LIM_THERMAL_KP",
    "LimThermalKi":       "PMC_LIM_THERMAL_KI",
    "LimStatus":          "PMC_LIM_STATUS",
    "LimBudget":          "PMC_LIM_BUDGET",
    "LimPl1Average":      "PMC_LIM_PL1_AVERAGE",
    "LimPl2Average":      "PMC_LIM_PL2_AVERAGE",
    "LimCurrentNow":      "PMC_LIM_CURRENT_NOW",
    "LimPowerReset":      "PMC_LIM_POWER_RESET",
    "LimCurrentReset":    "PMC_LIM_CURRENT_RESET",
    "LimTempReset":       "PMC_LIM_TEMP_RESET",
    "LimMinReset":        "PMC_LIM_MIN_RESET",
    "LimPl1AlphaReset":   "PMC_LIM_PL1_ALPHA_RESET",
    "LimPl2AlphaReset":   "PMC_LIM_PL2_ALPHA_RESET",
    "LimPl1KpReset":      "PMC_LIM_PL1_KP_RESET",
    "LimPl1KiReset":      "PMC_LIM_PL1_KI_RESET",
    "LimPl2KpReset":      "PMC_LIM_PL2_KP_RESET",
    "LimPl2KiReset":      "PMC_LIM_PL2_KI_RESET",
    "LimCurrentKpReset":  "PMC_LIM_CURRENT_KP_RESET",
    "LimCurrentKiReset":  "PMC_LIM_CURRENT_KI_RESET",
    "LimThermalKpReset":  "PMC_LIM_THERMAL_KP_RESET",
    "LimThermalKiReset":  "PMC_LIM_THERMAL_KI_RESET",
    "LimPl2LeadLsb":      "PMC_LIM_PL2_LEAD_LSB",
    "LimPl2LeadMask":     "PMC_LIM_PL2_LEAD_MASK",
    "LimPl2LeadReset":    "PMC_LIM_PL2_LEAD_RESET",
    "FracLsb":            "PMC_FRAC_LSB",
    "ShiftLsb":           "PMC_SHIFT_LSB",
    "BudTable":           "PMC_BUD_WEIGHT(0)",
    "BudStatus":          "PMC_BUD_STATUS",
    "BudFloorSum":        "PMC_BUD_FLOOR_SUM",
    "BudBudget":          "PMC_BUD_BUDGET",
    "BudGrant":           "PMC_BUD_GRANT(0)",
    "BudStride":          "PMC_BUD_WEIGHT(1) - PMC_BUD_WEIGHT(0)",
    "BudWeightOffset":    "PMC_BUD_WEIGHT(0) - PMC_BUD_WEIGHT(0)",
    "BudCapOffset":       "PMC_BUD_CAP(0) - PMC_BUD_WEIGHT(0)",
    "BudFloorOffset":     "PMC_BUD_FLOOR(0) - PMC_BUD_WEIGHT(0)",
    "SeqRequest":         "PMC_SEQ_REQUEST(0)",
    "SeqAckTimeout":      "PMC_SEQ_ACK_TIMEOUT",
    "SeqReadyTimeout":    "PMC_SEQ_READY_TIMEOUT",
    "SeqDivTimeout":      "PMC_SEQ_DIV_TIMEOUT",
    "SeqError":           "PMC_SEQ_ERROR",
    "SeqBadAck":          "PMC_SEQ_BAD_ACK",
    "SeqClear":           "PMC_SEQ_CLEAR",
    "SeqHysteresis":      "PMC_SEQ_HYSTERESIS",
    "SeqState":           "PMC_SEQ_STATE(0)",
    "SeqTimeoutReset":    "PMC_SEQ_TIMEOUT_RESET",
    "SeqHysteresisReset": "PMC_SEQ_HYSTERESIS_RESET",
    "SeqErrAckLsb":       "PMC_SEQ_ERR_ACK_LSB",
    "SeqErrReadyLsb":     "PMC_SEQ_ERR_READY_LSB",
    "SeqErrDivLsb":       "PMC_SEQ_ERR_DIV_LSB",
    "SeqStateAppliedLsb": "PMC_SEQ_STATE_APPLIED_LSB",
    "SeqStateTargetLsb":  "PMC_SEQ_STATE_TARGET_LSB",
    "SeqStateBusyBit":    "bit(PMC_SEQ_STATE_BUSY)",
    "SeqStateKnownBit":   "bit(PMC_SEQ_STATE_KNOWN)",
    "SeqStateVidLowLsb":  "PMC_SEQ_STATE_VID_LOW_LSB",
    "SeqStateVidHighLsb": "PMC_SEQ_STATE_VID_HIGH_LSB",
    "AccEnergy":          "PMC_ACC_ENERGY_LO(0)",
    "AccResidency":       "PMC_ACC_RESIDENCY_LO(0)",
    "CpmThreshold":       "PMC_CPM_THRESHOLD(0)",
    "CpmMinClear":        "PMC_CPM_MIN_CLEAR",
    "CpmClusterMin":      "PMC_CPM_CLUSTER_MIN(0)",
    "CpmCoreMin":         "PMC_CPM_CORE_MIN(0)",
    "CpmThresholdReset":  "PMC_CPM_THRESHOLD_RESET",
    "DrpLevel":           "PMC_DRP_LEVEL",
    "DrpHold":            "PMC_DRP_HOLD",
    "DrpRelease":         "PMC_DRP_RELEASE",
    "DrpDwell":           "PMC_DRP_DWELL",
    "DrpEscalate":        "PMC_DRP_ESCALATE",
    "DrpThrottle":        "PMC_DRP_THROTTLE",
    "DrpFallback":        "PMC_DRP_FALLBACK",
    "DrpThrottleStep":    "PMC_DRP_THROTTLE_STEP",
    "DrpStatus":          "PMC_DRP_STATUS",
    "DrpSkip":            "PMC_DRP_SKIP(0)",
    "DrpLevelReset":      "PMC_DRP_LEVEL_RESET",
    "DrpHoldReset":       "PMC_DRP_HOLD_RESET",
    "DrpReleaseReset":    "PMC_DRP_RELEASE_RESET",
    "DrpDwellReset":      "PMC_DRP_DWELL_RESET",
    "DrpEscalateReset":   "PMC_DRP_ESCALATE_RESET",
    "DrpThrottleReset":   "PMC_DRP_THROTTLE_RESET",
    "DrpFallbackReset":   "PMC_DRP_FALLBACK_RESET",
    "DrpThrottleStepReset": "PMC_DRP_THROTTLE_STEP_RESET",
    "DdtCtrl":            "PMC_DDT_CTRL(0)",
    "DdtDetect":          "PMC_DDT_DETECT(0)",
    "DdtResponse":        "PMC_DDT_RESPONSE(0)",
    "DdtTiming":          "PMC_DDT_TIMING(0)",
    "DdtEvents":          "PMC_DDT_EVENTS(0)",
    "DdtClear":           "PMC_DDT_CLEAR",
    "DdtStatus":          "PMC_DDT_STATUS",
    "DdtLevel":           "PMC_DDT_LEVEL(0)",
    "DdtCtrlReset":       "PMC_DDT_CTRL_RESET",
    "DdtDetectReset":     "PMC_DDT_DETECT_RESET",
    "DdtResponseReset":   "PMC_DDT_RESPONSE_RESET",
    "DdtTimingReset":     "PMC_DDT_TIMING_RESET",
    "DdtEnableBit":       "bit(PMC_DDT_CTRL_ENABLE)",
    "DdtWindowLsb":       "PMC_DDT_WINDOW_LSB",
    "DdtRiseLsb":         "PMC_DDT_RISE_LSB",
    "DdtLevelLsb":        "PMC_DDT_LEVEL_LSB",
    "DdtThrottleLsb":     "PMC_DDT_THROTTLE_LSB",
    "DdtSkipLsb":         "PMC_DDT_SKIP_LSB",
    "DdtHoldLsb":         "PMC_DDT_HOLD_LSB",
    "DdtDwellLsb":        "PMC_DDT_DWELL_LSB",
    "DdtLevelPtLsb":      "PMC_DDT_LEVEL_PT_LSB",
    "DdtLevelPsLsb":      "PMC_DDT_LEVEL_PS_LSB",
    "DdtWindowMin":       "PMC_DDT_WINDOW_MIN",
    "DdtWindowMax":       "PMC_DDT_WINDOW_MAX",
    "DdtRiseMin":         "PMC_DDT_RISE_MIN",
    "DdtRiseMax":         "PMC_DDT_RISE_MAX",
    "VtrCtrl":            "PMC_VTR_CTRL(0)",
    "VtrLimit":           "PMC_VTR_LIMIT(0)",
    "VtrTarget":          "PMC_VTR_TARGET(0)",
    "VtrWindow":          "PMC_VTR_WINDOW(0)",
    "VtrStatus":          "PMC_VTR_STATUS(0)",
    "VtrLowered":         "PMC_VTR_LOWERED(0)",
    "VtrRaised":          "PMC_VTR_RAISED(0)",
    "VtrBackoffs":        "PMC_VTR_BACKOFFS(0)",
    "VtrClear":           "PMC_VTR_CLEAR",
    "VtrCtrlReset":       "PMC_VTR_CTRL_RESET",
    "VtrLimitReset":      "PMC_VTR_LIMIT_RESET",
    "VtrTargetReset":     "PMC_VTR_TARGET_RESET",
    "VtrWindowReset":     "PMC_VTR_WINDOW_RESET",
    "VtrEnableBit":       "bit(PMC_VTR_CTRL_ENABLE)",
    "VtrLimitLsb":        "PMC_VTR_LIMIT_LSB",
    "VtrLowerLsb":        "PMC_VTR_LOWER_LSB",
    "VtrUpperLsb":        "PMC_VTR_UPPER_LSB",
    "VtrWindowLsb":       "PMC_VTR_WINDOW_LSB",
    "VtrBackoffLsb":      "PMC_VTR_BACKOFF_LSB",
    "VtrHoldoffLsb":      "PMC_VTR_HOLDOFF_LSB",
    "VtrTrimLsb":         "PMC_VTR_TRIM_LSB",
    "VtrImpliedLsb":      "PMC_VTR_IMPLIED_LSB",
    "VtrMemoryLsb":       "PMC_VTR_MEMORY_LSB",
    "VtrWindowMin":       "PMC_VTR_WINDOW_MIN",
    "VtrWindowMax":       "PMC_VTR_WINDOW_MAX",
    "VtrBackoffMin":      "PMC_VTR_BACKOFF_MIN",
    "VtrBackoffMax":      "PMC_VTR_BACKOFF_MAX",
    "LdoLowered":         "PMC_LDO_LOWERED(0)",
    "LdoRaised":          "PMC_LDO_RAISED(0)",
    "LdoBackoffs":        "PMC_LDO_BACKOFFS(0)",
    "LdoTransfers":       "PMC_LDO_TRANSFERS(0)",
    "LdoDropout":         "PMC_LDO_DROPOUT(0)",
    "LdoCore":            "PMC_LDO_CORE(0)",
    "LdoCtrl":            "PMC_LDO_CTRL(0)",
    "LdoLimit":           "PMC_LDO_LIMIT(0)",
    "LdoTarget":          "PMC_LDO_TARGET(0)",
    "LdoLoop":            "PMC_LDO_LOOP(0)",
    "LdoFault":           "PMC_LDO_FAULT(0)",
    "LdoClear":           "PMC_LDO_CLEAR",
    "LdoCtrlReset":       "PMC_LDO_CTRL_RESET",
    "LdoLimitReset":      "PMC_LDO_LIMIT_RESET",
    "LdoTargetReset":     "PMC_LDO_TARGET_RESET",
    "LdoLoopReset":       "PMC_LDO_LOOP_RESET",
    "LdoEnableBit":       "bit(PMC_LDO_CTRL_ENABLE)",
    "LdoMaskLsb":         "PMC_LDO_MASK_LSB",
    "LdoLimitLsb":        "PMC_LDO_LIMIT_LSB",
    "LdoLowerLsb":        "PMC_LDO_LOWER_LSB",
    "LdoUpperLsb":        "PMC_LDO_UPPER_LSB",
    "LdoCoarseLsb":       "PMC_LDO_COARSE_LSB",
    "LdoRampLsb":         "PMC_LDO_RAMP_LSB",
    "LdoFloorLsb":        "PMC_LDO_FLOOR_LSB",
    "LdoHoldoffLsb":      "PMC_LDO_HOLDOFF_LSB",
    "LdoCoreTrimLsb":     "PMC_LDO_CORE_U_LSB",
    "LdoCoreCountLsb":    "PMC_LDO_CORE_COUNT_LSB",
    "LdoCoreModeLsb":     "PMC_LDO_CORE_MODE_LSB",
    "LdoCoreFaultBit":    "bit(PMC_LDO_CORE_FAULT)",
    "LdoCoarseMin":       "PMC_LDO_COARSE_MIN",
    "LdoRampMin":         "PMC_LDO_RAMP_MIN",
    "LdoBoosts":            "PMC_LDO_BOOSTS(0)",
    "LdoBoost":             "PMC_LDO_BOOST(0)",
    "LdoBoostReset":        "PMC_LDO_BOOST_RESET",
    "LdoBoostEnableBit":    "bit(PMC_LDO_BOOST_ENABLE)",
    "LdoBoostWindowLsb":    "PMC_LDO_BOOST_WINDOW_LSB",
    "LdoBoostThresholdLsb": "PMC_LDO_BOOST_THRESHOLD_LSB",
    "LdoBoostHoldLsb":      "PMC_LDO_BOOST_HOLD_LSB",
    "LdoBoostWindowMin":    "PMC_LDO_BOOST_WINDOW_MIN",
    "LdoBoostWindowMax":    "PMC_LDO_BOOST_WINDOW_MAX",
    "LdoBoostThresholdMin": "PMC_LDO_BOOST_THRESHOLD_MIN",
    "SbxCtrl":            "PMC_SBX_CTRL",
    "SbxPeriod":          "PMC_SBX_PERIOD",
    "SbxRetry":           "PMC_SBX_RETRY",
    "SbxLease":           "PMC_SBX_LEASE",
    "SbxBoard":           "PMC_SBX_BOARD",
    "SbxStatus":          "PMC_SBX_STATUS",
    "SbxMember":          "PMC_SBX_MEMBER",
    "SbxNumbers":         "PMC_SBX_NUMBERS",
    "SbxFloor":           "PMC_SBX_FLOOR(0)",
    "SbxCap":             "PMC_SBX_CAP(0)",
    "SbxGrant":           "PMC_SBX_GRANT(0)",
    "SbxOutstanding":     "PMC_SBX_OUTSTANDING(0)",
    "SbxDemand":          "PMC_SBX_DEMAND(0)",
    "SbxGrants":          "PMC_SBX_GRANTS",
    "SbxRetries":         "PMC_SBX_RETRIES",
    "SbxDropped":         "PMC_SBX_DROPPED",
    "SbxLeaseLosses":     "PMC_SBX_LEASE_LOSSES",
    "SbxClear":           "PMC_SBX_CLEAR",
    "SbxCtrlReset":       "PMC_SBX_CTRL_RESET",
    "SbxPeriodReset":     "PMC_SBX_PERIOD_RESET",
    "SbxRetryReset":      "PMC_SBX_RETRY_RESET",
    "SbxLeaseReset":      "PMC_SBX_LEASE_RESET",
    "SbxBoardReset":      "PMC_SBX_BOARD_RESET",
    "SbxFloorReset":      "PMC_SBX_FLOOR_RESET",
    "SbxCapReset":        "PMC_SBX_CAP_RESET",
    "SbxEnableBit":       "bit(PMC_SBX_CTRL_ENABLE)",
    "SbxStatusBoardLsb":  "PMC_SBX_STATUS_BOARD_LSB",
    "SbxStatusActiveBit": "bit(PMC_SBX_STATUS_ACTIVE)",
    "SbxStatusCoordinatorBit": "bit(PMC_SBX_STATUS_COORDINATOR)",
    "SbxStatusSocketLsb": "PMC_SBX_STATUS_SOCKET_LSB",
    "SbxStatusCountLsb":  "PMC_SBX_STATUS_COUNT_LSB",
    "SbxStatusResyncedBit": "bit(PMC_SBX_STATUS_RESYNCED)",
    "SbxStatusLeaseBit":  "bit(PMC_SBX_STATUS_LEASE_LIVE)",
    "SbxStatusLostBit":   "bit(PMC_SBX_STATUS_LOST)",
    "SbxMemberCeilingLsb": "PMC_SBX_MEMBER_CEILING_LSB",
    "SbxMemberFloorLsb":  "PMC_SBX_MEMBER_FLOOR_LSB",
    "SbxNumbersEpochLsb": "PMC_SBX_NUMBERS_EPOCH_LSB",
    "SbxNumbersSeqLsb":   "PMC_SBX_NUMBERS_SEQ_LSB",
    "SbxNumbersReportLsb": "PMC_SBX_NUMBERS_REPORT_LSB",
    "SbxGrantAckedLsb":   "PMC_SBX_GRANT_ACKED_LSB",
    "SbxGrantCountedLsb": "PMC_SBX_GRANT_COUNTED_LSB",
    "SbxOutGrantLsb":     "PMC_SBX_OUTSTANDING_GRANT_LSB",
    "SbxOutValidBit":     "bit(PMC_SBX_OUTSTANDING_VALID)",
    "SbxOutStateLsb":     "PMC_SBX_OUTSTANDING_STATE_LSB",
    "SbxOutEpochLsb":     "PMC_SBX_OUTSTANDING_EPOCH_LSB",
    "SbxOutSeqLsb":       "PMC_SBX_OUTSTANDING_SEQ_LSB",
    "SbxDemandLsb":       "PMC_SBX_DEMAND_LSB",
    "SbxAverageLsb":      "PMC_SBX_AVERAGE_LSB",
    "SbxPeriodMin":       "PMC_SBX_PERIOD_MIN",
    "SbxPeriodMax":       "PMC_SBX_PERIOD_MAX",
    "SbxRetryMin":        "PMC_SBX_RETRY_MIN",
    "SbxLeaseMax":        "PMC_SBX_LEASE_MAX",
    "SbxLeaseGap":        "PMC_SBX_LEASE_GAP",
    "SbxFloorMin":        "PMC_SBX_FLOOR_MIN",
    "TblLeak":            "PMC_TBL_LEAK_BASE",
    "TblMonOffset":       "PMC_TBL_MON_OFFSET_BASE",
    "TblSensorCal":       "PMC_TBL_SENSOR_CAL_BASE",
    "TblCoef":            "PMC_TBL_COEF_BASE",
    "TblPstate":          "PMC_TBL_PSTATE_BASE",
    "PstateDomainStride": "PMC_PSTATE_W0(1, 0) - PMC_PSTATE_W0(0, 0)",
    "PstateEntryStride":  "PMC_PSTATE_W0(0, 1) - PMC_PSTATE_W0(0, 0)",
    "SensorCalReset":     "PMC_SENSOR_CAL_RESET",
    "TableWaitMax":       "PMC_TABLE_WAIT_MAX",
}

# Names with no counterpart on the other side
SV_ONLY = {
    "AddrW": "APB address width, a port width rather than a register field",
}
C_ONLY_PATTERNS = {
    r"^PMC_REASON_\w+$":    "reason codes are decoded by software only",
    r"^PMC_RESIDENCY_\w+$": "residency indices are decoded by software only",
    r"^PMC_LDO_MODE_\w+$":  "LDO_CORE mode codes are decoded by software only",
    r"^PMC_SBX_STATE_\w+$": "exchange member state codes are decoded by software only",
    r"^PMC_LEAK$":          "table word macro, checked against the base",
    r"^PMC_MON_OFFSET$":    "table word macro, checked against the base",
    r"^PMC_SENSOR_CAL$":    "table word macro, checked against the base",
    r"^PMC_COEF$":          "table word macro, checked against the base",
    r"^PMC_PSTATE_W1$":     "word 1 of a P-state entry, fixed at word 0 plus 4",
    r"^PMC_\w+_HI$":        "high word of a LO/HI pair, fixed at LO plus 4",
    r"^PMC_BUD_(CAP|FLOOR)$": "covered by the allocator field offsets",
}

# Per-index macros whose whole range follows the package's base and stride
STRIDES = [
    ("PMC_PWE_LEAK_SCALE",  "PweLeakScale",  4, 9),
    ("PMC_PWE_POWER_LO",    "PwePowerLo",    8, 9),
    ("PMC_PWE_POWER_HI",    "PwePowerHi",    8, 9),
    ("PMC_TSN_DOMAIN_TEMP", "TsnDomainTemp", 4, 9),
    ("PMC_BUD_GRANT",       "BudGrant",      4, 9),
    ("PMC_SEQ_REQUEST",     "SeqRequest",    4, 9),
    ("PMC_SEQ_STATE",       "SeqState",      4, 9),
    ("PMC_ACC_ENERGY_LO",   "AccEnergy",     8, 9),
    ("PMC_ACC_RESIDENCY_LO", "AccResidency", 8, 9),
    ("PMC_CPM_THRESHOLD",   "CpmThreshold",  4, 8),
    ("PMC_CPM_CLUSTER_MIN", "CpmClusterMin", 4, 8),
    ("PMC_CPM_CORE_MIN",    "CpmCoreMin",    4, 64),
    ("PMC_DRP_SKIP",        "DrpSkip",       4, 8),
    ("PMC_DDT_CTRL",        "DdtCtrl",       4, 8),
    ("PMC_DDT_DETECT",      "DdtDetect",     4, 8),
    ("PMC_DDT_RESPONSE",    "DdtResponse",   4, 8),
    ("PMC_DDT_TIMING",      "DdtTiming",     4, 8),
    ("PMC_DDT_EVENTS",      "DdtEvents",     4, 8),
    ("PMC_DDT_LEVEL",       "DdtLevel",      4, 8),
    ("PMC_VTR_CTRL",        "VtrCtrl",       4, 8),
    ("PMC_VTR_LIMIT",       "VtrLimit",      4, 8),
    ("PMC_VTR_TARGET",      "VtrTarget",     4, 8),
    ("PMC_VTR_WINDOW",      "VtrWindow",     4, 8),
    ("PMC_VTR_STATUS",      "VtrStatus",     4, 8),
    ("PMC_VTR_LOWERED",     "VtrLowered",    4, 8),
    ("PMC_VTR_RAISED",      "VtrRaised",     4, 8),
    ("PMC_VTR_BACKOFFS",    "VtrBackoffs",   4, 8),
    ("PMC_LDO_LOWERED",     "LdoLowered",    4, 8),
    ("PMC_LDO_RAISED",      "LdoRaised",     4, 8),
    ("PMC_LDO_BACKOFFS",    "LdoBackoffs",   4, 8),
    ("PMC_LDO_TRANSFERS",   "LdoTransfers",  4, 8),
    ("PMC_LDO_DROPOUT",     "LdoDropout",    4, 8),
    ("PMC_LDO_CORE",        "LdoCore",       4, 64),
    ("PMC_LDO_CTRL",        "LdoCtrl",       4, 8),
    ("PMC_LDO_LIMIT",       "LdoLimit",      4, 8),
    ("PMC_LDO_TARGET",      "LdoTarget",     4, 8),
    ("PMC_LDO_LOOP",        "LdoLoop",       4, 8),
    ("PMC_LDO_FAULT",       "LdoFault",      4, 8),
    ("PMC_LDO_BOOSTS",      "LdoBoosts",     4, 8),
    ("PMC_LDO_BOOST",       "LdoBoost",      4, 8),
    ("PMC_SBX_FLOOR",       "SbxFloor",      4, 4),
    ("PMC_SBX_CAP",         "SbxCap",        4, 4),
    ("PMC_SBX_GRANT",       "SbxGrant",      4, 4),
    ("PMC_SBX_OUTSTANDING", "SbxOutstanding", 4, 4),
    ("PMC_SBX_DEMAND",      "SbxDemand",     4, 4),
    ("PMC_LEAK",            "TblLeak",       4, 64),
    ("PMC_MON_OFFSET",      "TblMonOffset",  4, 128),
    ("PMC_SENSOR_CAL",      "TblSensorCal",  4, 144),
]


# =============================================================================
# Tests
# =============================================================================


@pytest.fixture(scope="module")
def package() -> dict[str, int]:
    return parse_package()


def _c_value(expression: str) -> int:
    scope = dict(regmap.CONSTANTS)
    scope.update(regmap.FUNCTIONS)
    scope["bit"] = bit
    return int(eval(expression, {"__builtins__": {}}, scope))


def _c_names(expression: str) -> set[str]:
    return {word for word in re.findall(r"\bPMC_\w+", expression)}


def test_header_parses():
    constants, functions = regmap.parse_header()
    assert len(constants) > 100 and len(functions) > 20


def test_package_parses(package):
    assert len(package) > 100


def test_every_package_name_is_paired(package):
    missing = sorted(set(package) - set(PAIRS) - set(SV_ONLY))
    assert not missing, f"package names without a pairing: {missing}"
    stale = sorted(set(PAIRS) - set(package))
    assert not stale, f"pairings for names the package lacks: {stale}"


def test_every_header_name_is_paired():
    used = set().union(*(_c_names(expression) for expression in PAIRS.values()))
    used |= {name for name, _, _, _ in STRIDES}
    unpaired = []
    for name in list(regmap.CONSTANTS) + list(regmap.FUNCTIONS):
        if name in used or any(re.match(p, name) for p in C_ONLY_PATTERNS):
            continue
        unpaired.append(name)
    assert not unpaired, f"header names without a pairing: {sorted(unpaired)}"


@pytest.mark.parametrize("sv_name", sorted(PAIRS))
def test_pair_agrees(package, sv_name):
    assert sv_name in package, f"{sv_name} is not in {PACKAGE.name}"
    expected = package[sv_name]
    seen = _c_value(PAIRS[sv_name])
    assert seen == expected, f"{sv_name} = 0x{expected:X} but {PAIRS[sv_name]} = 0x{seen:X}"


@pytest.mark.parametrize("c_name, sv_name, stride, count", STRIDES)
def test_indexed_range_agrees(package, c_name, sv_name, stride, count):
    macro = regmap.FUNCTIONS[c_name]
    base = package[sv_name]
    for index in range(count):
        assert macro(index) == base + stride * index, f"{c_name}({index})"


def test_table_words_agree(package):
    for domain in range(regmap.NUM_DOMAINS):
        for entry in range(regmap.NUM_PSTATES):
            word0 = package["TblPstate"] + package["PstateDomainStride"] * domain + package["PstateEntryStride"] * entry
            assert regmap.PMC_PSTATE_W0(domain, entry) == word0
            assert regmap.PMC_PSTATE_W1(domain, entry) == word0 + 4
    for core in range(regmap.NUM_CORES):
        for event in range(regmap.NUM_EVENTS):
            assert regmap.PMC_COEF(core, event) == package["TblCoef"] + 4 * (16 * core + event)
    for domain in range(regmap.NUM_DOMAINS):
        row = package["BudTable"] + package["BudStride"] * domain
        assert regmap.PMC_BUD_WEIGHT(domain) == row + package["BudWeightOffset"]
        assert regmap.PMC_BUD_CAP(domain) == row + package["BudCapOffset"]
        assert regmap.PMC_BUD_FLOOR(domain) == row + package["BudFloorOffset"]


def test_parsers_reject_unknown_lines(tmp_path):
    header = tmp_path / "bad.h"
    header.write_text("#define PMC_A 0x10u\nint stray;\n")
    with pytest.raises(regmap.HeaderError):
        regmap.parse_header(header)
    package_file = tmp_path / "bad_pkg.sv"
    package_file.write_text("package p;\n  localparam int A = 1;\n  function f; endfunction\nendpackage\n")
    with pytest.raises(ValueError):
        parse_package(package_file)


# =============================================================================
# Register tables of the specification
# =============================================================================

SPECIFICATION = REPO_ROOT / "doc" / "spec" / "registers.rst"
REGISTER_COLUMNS = ["Offset", "Name", "Type", "Lock", "Reset", "Fields"]
TABLE_COLUMNS = ["Offset", "Name", "Type", "Lock", "Layout"]

# index letters of the tables and the ranges the specification gives them
INDEX_COUNTS = {"d": regmap.NUM_DOMAINS, "c": regmap.NUM_CLUSTERS, "k": regmap.NUM_CORES, "r": 9, "s": 4}

_OFFSET = re.compile(r"^0x([0-9A-F]+)(?:\s*\+\s*(\d*)([a-z]))?$")
_NAME = re.compile(r"^([A-Z][A-Z0-9_]*)(?:\[([a-z])\])?$")


@dataclass
class SpecRegister:
    name: str
    offset: int
    access: str
    lock: bool
    reset: int | None


def list_tables(path: Path = SPECIFICATION) -> list[list[list[str]]]:
    """Rows of every list-table, each row a list of cell texts."""
    tables: list[list[list[str]]] = []
    rows: list[list[str]] | None = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        if line.startswith("   * - "):
            rows.append([line[len("   * - "):].strip()])
        elif line.startswith("     - "):
            if not rows:
                raise ValueError(f"{path.name}:{number}: cell before the first row")
            rows[-1].append(line[len("     - "):].strip())
        elif line.rstrip() == "     -":
            rows[-1].append("")
        elif line.startswith("       ") and rows:
            rows[-1][-1] = f"{rows[-1][-1]} {line.strip()}"
        elif line and not line.startswith("   :"):
            rows = None
    return tables


def _spec_number(text: str, where: str) -> int | None:
    if not text:
        return None
    if re.fullmatch(r"0x[0-9A-Fa-f_]+", text):
        return int(text.replace("_", ""), 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(f"{where}: unparsed reset {text!r}")


def spec_registers(path: Path = SPECIFICATION) -> dict[str, SpecRegister]:
    """Every register of the specification's register tables, indexed names expanded."""
    registers: dict[str, SpecRegister] = {}
    for rows in list_tables(path):
        if not rows or rows[0] != REGISTER_COLUMNS:
            continue
        for row in rows[1:]:
            if len(row) != len(REGISTER_COLUMNS):
                raise ValueError(f"row {row} has {len(row)} cells")
            offset_text, name_text, access, lock, reset_text, _ = row
            offset_match = _OFFSET.match(offset_text)
            name_match = _NAME.match(name_text)
            if not offset_match or not name_match:
                raise ValueError(f"unparsed offset or name {offset_text!r} {name_text!r}")
            if access not in ("RW", "RO", "W1C", "W1S", "WO") or lock not in ("yes", ""):
                raise ValueError(f"{name_text}: unparsed type {access!r} or lock {lock!r}")
            base, stride, letter = offset_match.groups()
            base_name, name_letter = name_match.groups()
            if letter != name_letter:
                raise ValueError(f"{name_text}: index {name_letter!r} but offset {offset_text!r}")
            reset = _spec_number(reset_text, name_text)
            indices = range(INDEX_COUNTS[letter]) if letter else [None]
            for index in indices:
                name = base_name if index is None else f"{base_name}[{index}]"
                offset = int(base, 16) + (int(stride or 1) * index if index is not None else 0)
                if name in registers:
                    raise ValueError(f"{name} is listed twice")
                registers[name] = SpecRegister(name, offset, access, lock == "yes", reset)
    if not registers:
        raise ValueError(f"{path}: no register table found")
    return registers


def spec_table_ranges(path: Path = SPECIFICATION) -> list[tuple[int, int]]:
    """The mapped table ranges as the text of the Tables section lists them."""
    text = " ".join(path.read_text().split())
    match = re.search(r"The mapped table ranges are (.+?)\. Every other address", text)
    if not match:
        raise ValueError("sentence with the mapped table ranges not found")
    ranges = re.findall(r"0x([0-9A-F]+) to 0x([0-9A-F]+)", match.group(1))
    if not ranges:
        raise ValueError(f"unparsed table ranges {match.group(1)!r}")
    return [(int(low, 16), int(high, 16)) for low, high in ranges]


def spec_table_resets(path: Path = SPECIFICATION) -> dict[str, int]:
    """Reset value of each table that gives one in its layout column, by table name."""
    resets = {}
    for rows in list_tables(path):
        if not rows or rows[0] != TABLE_COLUMNS:
            continue
        for row in rows[1:]:
            match = re.search(r"\breset (0x[0-9A-Fa-f_]+|\d+)\b", row[-1])
            if match:
                resets[row[1].partition("[")[0]] = _spec_number(match.group(1), row[1])
    if not resets:
        raise ValueError(f"{path}: no table reset found")
    return resets


@pytest.fixture(scope="module")
def specification() -> dict[str, SpecRegister]:
    return spec_registers()


@pytest.fixture(scope="module")
def register_model():
    sys.path.insert(0, str(REPO_ROOT / "dv" / "model"))
    import pmc_model

    return pmc_model


def test_specification_parses(specification):
    assert len(specification) > 200
    # the predictor group and residency reason 8 are mapped
    assert specification["DDT_CTRL[0]"].offset == 0xB00 and specification["DDT_LEVEL[7]"].offset == 0xBDC
    assert specification["ACC_RESIDENCY_LO[8]"].offset == 0x7C0
    assert specification["ACC_RESIDENCY_HI[8]"].offset == 0x7C4


def test_parser_rejects_unknown_rows(tmp_path):
    bad = tmp_path / "bad.rst"
    bad.write_text(".. list-table::\n   :header-rows: 1\n\n" + "".join(
        f"   * - {cell}\n" if i == 0 else f"     - {cell}\n" for i, cell in enumerate(REGISTER_COLUMNS)) +
        "   * - 0x100\n     - GOOD\n     - RW\n     - yes\n     - 0x1O\n     - [0] x\n")
    with pytest.raises(ValueError):
        spec_registers(bad)


def test_model_map_is_the_specification(specification, register_model):
    registers = {reg.name: reg for reg in register_model.REGISTERS if reg.table is None}
    missing = sorted(set(specification) - set(registers))
    extra = sorted(set(registers) - set(specification))
    assert not missing and not extra, f"in the specification only: {missing}; in the model only: {extra}"
    wrong = []
    for name, spec in specification.items():
        reg = registers[name]
        seen = (reg.offset, reg.access, reg.lock, reg.reset if reg.access != "WO" else None)
        expected = (spec.offset, spec.access, spec.lock, spec.reset)
        if seen != expected:
            wrong.append(f"{name}: model {seen}, specification {expected}")
    assert not wrong, "\n".join(wrong)


def test_model_tables_are_the_specification(register_model):
    words = sorted(reg.offset for reg in register_model.REGISTERS if reg.table is not None)
    expected = sorted(offset for low, high in spec_table_ranges() for offset in range(low, high + 1, 4))
    assert words == expected


# The header's reset constants against the reset column of the specification
SPEC_RESETS = {
    "PMC_GLB_ID_VALUE":         "ID",
    "PMC_PWE_INTERVAL_RESET":   "PWE_INTERVAL",
    "PMC_PWE_TICK_RESET":       "PWE_TICK",
    "PMC_PWE_THERMAL_RESET":    "PWE_THERMAL",
    "PMC_PWE_LEAK_SCALE_RESET": "PWE_LEAK_SCALE[0]",
    "PMC_TSN_HOT_SET_RESET":    "TSN_HOT_SET",
    "PMC_TSN_HOT_CLEAR_RESET":  "TSN_HOT_CLEAR",
    "PMC_TSN_CRITICAL_RESET":   "TSN_CRITICAL",
    "PMC_TSN_SLOPE_RESET":      "TSN_SLOPE",
    "PMC_LIM_POWER_RESET":      "LIM_PL1",
    "PMC_LIM_CURRENT_RESET":    "LIM_CURRENT",
    "PMC_LIM_TEMP_RESET":       "LIM_TEMP",
    "PMC_LIM_MIN_RESET":        "LIM_MIN_BUDGET",
    "PMC_SEQ_TIMEOUT_RESET":    "SEQ_ACK_TIMEOUT",
    "PMC_SEQ_HYSTERESIS_RESET": "SEQ_HYSTERESIS",
    "PMC_CPM_THRESHOLD_RESET":  "CPM_THRESHOLD[0]",
    "PMC_DRP_LEVEL_RESET":      "DRP_LEVEL",
    "PMC_DRP_HOLD_RESET":       "DRP_HOLD",
    "PMC_DRP_RELEASE_RESET":    "DRP_RELEASE",
    "PMC_DRP_DWELL_RESET":      "DRP_DWELL",
    "PMC_DRP_ESCALATE_RESET":   "DRP_ESCALATE",
    "PMC_DRP_THROTTLE_RESET":   "DRP_THROTTLE",
    "PMC_DRP_FALLBACK_RESET":   "DRP_FALLBACK",
    "PMC_DRP_THROTTLE_STEP_RESET": "DRP_THROTTLE_STEP",
    "PMC_DDT_CTRL_RESET":       "DDT_CTRL[0]",
    "PMC_DDT_DETECT_RESET":     "DDT_DETECT[0]",
    "PMC_DDT_RESPONSE_RESET":   "DDT_RESPONSE[0]",
    "PMC_DDT_TIMING_RESET":     "DDT_TIMING[0]",
    "PMC_LDO_CTRL_RESET":       "LDO_CTRL[0]",
    "PMC_LDO_LIMIT_RESET":      "LDO_LIMIT[0]",
    "PMC_LDO_TARGET_RESET":     "LDO_TARGET[0]",
    "PMC_LDO_LOOP_RESET":       "LDO_LOOP[0]",
    "PMC_SBX_CTRL_RESET":       "SBX_CTRL",
    "PMC_SBX_PERIOD_RESET":     "SBX_PERIOD",
    "PMC_SBX_RETRY_RESET":      "SBX_RETRY",
    "PMC_SBX_LEASE_RESET":      "SBX_LEASE",
    "PMC_SBX_BOARD_RESET":      "SBX_BOARD",
    "PMC_SBX_FLOOR_RESET":      "SBX_FLOOR[0]",
    "PMC_SBX_CAP_RESET":        "SBX_CAP[0]",
}



@pytest.mark.parametrize("c_name, register", sorted(SPEC_RESETS.items()))
def test_header_reset_matches_specification(specification, register_model, c_name, register):
    if register in specification:
        expected = specification[register].reset
    else:
        expected = spec_table_resets()[register.partition("[")[0]]
    assert regmap.CONSTANTS[c_name] == expected
    assert register_model.BY_NAME[register].reset == expected


# Interrupt status bits in the order of the specification's table
SPEC_INTERRUPTS = [
    "PST_DONE", "PST_REFUSED", "PST_FAILED", "COEF_DONE", "TBL_DONE", "TBL_REFUSED",
    "TLM_ERROR", "TLM_GAP", "TLM_STALE", "SENSOR_ERROR", "VR_TIMEOUT", "VR_BAD_ACK",
    "DIV_TIMEOUT", "CRIT_TRIP", "HOT_CHANGE", "DROOP", "ALERT", "FLOOR_BIND", "LDO_FAULT",
    "SBX_LEASE", "SBX_BOARD_REFUSED", "SBX_DROP",
]


def test_header_interrupts_match_specification():
    for position, name in enumerate(SPEC_INTERRUPTS):
        assert regmap.CONSTANTS[f"PMC_INT_{name}"] == 1 << position, name
    assert regmap.PMC_NUM_INTERRUPTS == len(SPEC_INTERRUPTS)
    assert (regmap.PMC_VALID_PST_LSB, regmap.PMC_VALID_COEF_LSB) == (0, 9)
    assert (regmap.PMC_VALID_LEAK, regmap.PMC_VALID_BUDGET) == (1 << 17, 1 << 18)


# =============================================================================
# LDO fields and write checks
# =============================================================================

# (register, field of the specification's Fields column) -> header expression of the field's low bit
LDO_FIELDS = {
    ("LDO_CTRL", "ENABLE"):   "bit(PMC_LDO_CTRL_ENABLE)",
    ("LDO_CTRL", "MASK"):     "PMC_LDO_MASK_LSB",
    ("LDO_LIMIT", "LIMIT"):   "PMC_LDO_LIMIT_LSB",
    ("LDO_TARGET", "LOWER"):  "PMC_LDO_LOWER_LSB",
    ("LDO_TARGET", "UPPER"):  "PMC_LDO_UPPER_LSB",
    ("LDO_LOOP", "COARSE"):   "PMC_LDO_COARSE_LSB",
    ("LDO_LOOP", "RAMP"):     "PMC_LDO_RAMP_LSB",
    ("LDO_LOOP", "FLOOR"):    "PMC_LDO_FLOOR_LSB",
    ("LDO_LOOP", "HOLDOFF"):  "PMC_LDO_HOLDOFF_LSB",
    ("LDO_CORE", "U"):        "PMC_LDO_CORE_U_LSB",
    ("LDO_CORE", "COUNT"):    "PMC_LDO_CORE_COUNT_LSB",
    ("LDO_CORE", "MODE"):     "PMC_LDO_CORE_MODE_LSB",
    ("LDO_CORE", "FAULT"):    "bit(PMC_LDO_CORE_FAULT)",
}

_FIELD = re.compile(r"\[(\d+)(?::(\d+))?\]\s+([A-Z][A-Z_]*)\b")


def spec_fields(path: Path = SPECIFICATION) -> dict[str, dict[str, tuple[int, int]]]:
    """Named bit fields of every register row, as {register: {field: (high, low)}}."""
    fields: dict[str, dict[str, tuple[int, int]]] = {}
    for rows in list_tables(path):
        if not rows or rows[0] != REGISTER_COLUMNS:
            continue
        for row in rows[1:]:
            name = _NAME.match(row[1]).group(1)
            for high, low, field in _FIELD.findall(row[-1]):
                fields.setdefault(name, {})[field] = (int(high), int(low or high))
    return fields


@pytest.mark.parametrize("register, field", sorted(LDO_FIELDS))
def test_ldo_field_matches_specification(register, field):
    high, low = spec_fields()[register][field]
    assert _c_value(LDO_FIELDS[(register, field)]) == low, f"{register}.{field} at [{high}:{low}]"


@pytest.mark.parametrize("register", sorted({register for register, _ in LDO_FIELDS}))
def test_ldo_model_mask_is_the_fields(register_model, register):
    fields = spec_fields()[register]
    mask = 0
    for high, low in fields.values():
        mask |= ((1 << (high - low + 1)) - 1) << low
    index = 0 if register != "LDO_CORE" else 63
    assert register_model.BY_NAME[f"{register}[{index}]"].mask == mask


def test_ldo_mode_codes_match_specification():
    text = " ".join(SPECIFICATION.read_text().split())
    match = re.search(r"its mode \((\d) bypass, (\d) regulation, (\d) ramp\)", text)
    assert match, "mode codes of LDO_CORE not found in the specification"
    assert (regmap.PMC_LDO_MODE_BYPASS, regmap.PMC_LDO_MODE_REGULATE, regmap.PMC_LDO_MODE_RAMP) == \
        tuple(int(code) for code in match.groups())


def _ldo_loop(coarse: int, ramp: int, floor: int = 32, holdoff: int = 4) -> int:
    return (coarse << regmap.PMC_LDO_COARSE_LSB | ramp << regmap.PMC_LDO_RAMP_LSB
            | floor << regmap.PMC_LDO_FLOOR_LSB | holdoff << regmap.PMC_LDO_HOLDOFF_LSB)


def _ldo_target(lower: int, upper: int) -> int:
    return lower << regmap.PMC_LDO_LOWER_LSB | upper << regmap.PMC_LDO_UPPER_LSB


# writes that the access rules refuse or take, with the control off and every core in bypass
LDO_WRITES = [
    ("LDO_TARGET", _ldo_target(0x81, 0x80), True),
    ("LDO_TARGET", _ldo_target(0xFF, 0x00), True),
    ("LDO_TARGET", _ldo_target(0x80, 0x80), False),
    ("LDO_TARGET", _ldo_target(0x00, 0xFF), False),
    ("LDO_LOOP", _ldo_loop(0, 8), True),
    ("LDO_LOOP", _ldo_loop(4, 0), True),
    ("LDO_LOOP", _ldo_loop(0, 0, 0, 0), True),
    ("LDO_LOOP", _ldo_loop(regmap.PMC_LDO_COARSE_MIN, regmap.PMC_LDO_RAMP_MIN, 0, 0), False),
    ("LDO_LOOP", _ldo_loop(15, 255, 255, 255), False),
    ("LDO_LIMIT", 15, False),
    ("LDO_CTRL", 0xFFFF_FFFF, False),
    ("LDO_FAULT", 0xFFFF_FFFF, False),
]


@pytest.mark.parametrize("kind, data, refused", LDO_WRITES)
def test_model_ldo_write_rules(register_model, kind, data, refused):
    registers = register_model.RegisterModel()
    for cluster in (0, 7):
        reason = registers.write_error(register_model.BY_NAME[f"{kind}[{cluster}]"].offset, 0xF, data)
        assert (reason is not None) == refused, f"{kind}[{cluster}] = 0x{data:08X}: {reason}"


def test_model_ldo_limit_rule(register_model):
    registers = register_model.RegisterModel()
    limit = register_model.BY_NAME["LDO_LIMIT[3]"].offset
    assert registers.write_error(limit, 0xF, 5) is None

    # a core of the cluster out of bypass, then the cluster's control on
    registers.ldo_bypass[3] = False
    assert registers.write_error(limit, 0xF, 5) is not None
    assert registers.write_error(register_model.BY_NAME["LDO_LIMIT[4]"].offset, 0xF, 5) is None
    registers.ldo_bypass[3] = True
    registers.write(register_model.BY_NAME["LDO_CTRL[3]"].offset, regmap.PMC_LDO_CTRL_ENABLE)
    assert registers.write_error(limit, 0xF, 5) is not None

    # the lock covers the settings but not LDO_FAULT and LDO_CLEAR
    registers.write(register_model.BY_NAME["LDO_CTRL[3]"].offset, 0)
    registers.write(regmap.PMC_GLB_CTRL, regmap.PMC_CTRL_LOCK)
    for name in ("LDO_CTRL[3]", "LDO_LIMIT[3]", "LDO_TARGET[3]", "LDO_LOOP[3]"):
        assert registers.write_error(register_model.BY_NAME[name].offset, 0xF, 0x0101) == "locked", name
    for name in ("LDO_FAULT[3]", "LDO_CLEAR"):
        assert registers.write_error(register_model.BY_NAME[name].offset, 0xF, 0xFF) is None, name


# =============================================================================
# Exchange fields and write checks
# =============================================================================

SBX_FIELDS = {
    ("SBX_CTRL", "ENABLE"):        "bit(PMC_SBX_CTRL_ENABLE)",
    ("SBX_PERIOD", "E"):           "0",
    ("SBX_LEASE", "LEASE"):        "0",
    ("SBX_STATUS", "ACTIVE"):      "bit(PMC_SBX_STATUS_ACTIVE)",
    ("SBX_STATUS", "COORDINATOR"): "bit(PMC_SBX_STATUS_COORDINATOR)",
    ("SBX_STATUS", "SOCKET"):      "PMC_SBX_STATUS_SOCKET_LSB",
    ("SBX_STATUS", "COUNT"):       "PMC_SBX_STATUS_COUNT_LSB",
    ("SBX_STATUS", "RESYNCED"):    "bit(PMC_SBX_STATUS_RESYNCED)",
    ("SBX_STATUS", "LEASE_LIVE"):  "bit(PMC_SBX_STATUS_LEASE_LIVE)",
    ("SBX_STATUS", "LOST"):        "bit(PMC_SBX_STATUS_LOST)",
    ("SBX_MEMBER", "CEILING"):     "PMC_SBX_MEMBER_CEILING_LSB",
    ("SBX_MEMBER", "FLOOR"):       "PMC_SBX_MEMBER_FLOOR_LSB",
    ("SBX_NUMBERS", "EPOCH"):      "PMC_SBX_NUMBERS_EPOCH_LSB",
    ("SBX_NUMBERS", "SEQ"):        "PMC_SBX_NUMBERS_SEQ_LSB",
    ("SBX_NUMBERS", "REPORT"):     "PMC_SBX_NUMBERS_REPORT_LSB",
    ("SBX_GRANT", "ACKED"):        "PMC_SBX_GRANT_ACKED_LSB",
    ("SBX_GRANT", "COUNTED"):      "PMC_SBX_GRANT_COUNTED_LSB",
    ("SBX_OUTSTANDING", "GRANT"):  "PMC_SBX_OUTSTANDING_GRANT_LSB",
    ("SBX_OUTSTANDING", "VALID"):  "bit(PMC_SBX_OUTSTANDING_VALID)",
    ("SBX_OUTSTANDING", "STATE"):  "PMC_SBX_OUTSTANDING_STATE_LSB",
    ("SBX_OUTSTANDING", "EPOCH"):  "PMC_SBX_OUTSTANDING_EPOCH_LSB",
    ("SBX_OUTSTANDING", "SEQ"):    "PMC_SBX_OUTSTANDING_SEQ_LSB",
    ("SBX_DEMAND", "DEMAND"):      "PMC_SBX_DEMAND_LSB",
    ("SBX_DEMAND", "AVERAGE"):     "PMC_SBX_AVERAGE_LSB",
}


@pytest.mark.parametrize("register, field", sorted(SBX_FIELDS))
def test_sbx_field_matches_specification(register, field):
    high, low = spec_fields()[register][field]
    assert _c_value(SBX_FIELDS[(register, field)]) == low, f"{register}.{field} at [{high}:{low}]"


# SBX_STATUS is left out: its board field is named in prose, which the field pattern does not read
@pytest.mark.parametrize("register", ["SBX_CTRL", "SBX_PERIOD", "SBX_LEASE", "SBX_MEMBER",
                                      "SBX_NUMBERS", "SBX_GRANT", "SBX_OUTSTANDING", "SBX_DEMAND"])
def test_sbx_model_mask_is_the_fields(register_model, register):
    mask = 0
    for high, low in spec_fields()[register].values():
        mask |= ((1 << (high - low + 1)) - 1) << low
    name = register if register in register_model.BY_NAME else f"{register}[3]"
    assert register_model.BY_NAME[name].mask == mask


def test_sbx_state_codes_match_specification():
    text = " ".join(SPECIFICATION.read_text().split())
    match = re.search(r"STATE reads (\d) for ABSENT, (\d) for SYNCING, (\d) for ACTIVE and (\d) for EXPIRED", text)
    assert match, "state codes of the exchange not found in the specification"
    assert (regmap.PMC_SBX_STATE_ABSENT, regmap.PMC_SBX_STATE_SYNCING, regmap.PMC_SBX_STATE_ACTIVE,
            regmap.PMC_SBX_STATE_EXPIRED) == tuple(int(code) for code in match.groups())


# writes from reset settings (E 16, LEASE 18, 500 W board, 5 W floors, 500 W caps), count 2
SBX_WRITES = [
    ("SBX_PERIOD", 9, True),
    ("SBX_PERIOD", 10, False),
    ("SBX_PERIOD", 16, False),
    ("SBX_PERIOD", 17, True),
    ("SBX_PERIOD", 21, True),
    ("SBX_PERIOD", 0xFFFF_FFE0 | 12, False),
    ("SBX_RETRY", 2175, True),
    ("SBX_RETRY", 2176, False),
    ("SBX_RETRY", 0xFFFF, False),
    ("SBX_RETRY", 0x1_0000, True),
    ("SBX_LEASE", 17, True),
    ("SBX_LEASE", 18, False),
    ("SBX_LEASE", 23, False),
    ("SBX_LEASE", 24, True),
    ("SBX_BOARD", 2 * 0x280 - 1, True),
    ("SBX_BOARD", 2 * 0x280, False),
    ("SBX_BOARD", 0x3FFFF, False),
    ("SBX_BOARD", 0x4_0000 | 0x100, True),
    ("SBX_FLOOR[0]", 0x27F, True),
    ("SBX_FLOOR[1]", 0x280, False),
    ("SBX_FLOOR[1]", 0xFA00 - 0x280, False),
    ("SBX_FLOOR[1]", 0xFA00 - 0x27F, True),
    ("SBX_FLOOR[1]", 0xFA01, True),
    ("SBX_FLOOR[2]", 0xFA00, False),
    ("SBX_CAP[0]", 0x27F, True),
    ("SBX_CAP[3]", 0x280, False),
    ("SBX_CAP[3]", 0xFFFF, False),
    ("SBX_CTRL", 0xFFFF_FFFF, False),
    ("SBX_CLEAR", 0xFFFF_FFFF, False),
]


@pytest.mark.parametrize("name, data, refused", SBX_WRITES)
def test_model_sbx_write_rules(register_model, name, data, refused):
    registers = register_model.RegisterModel()
    registers.sbx_count = 2
    reason = registers.write_error(register_model.BY_NAME[name].offset, 0xF, data)
    assert (reason is not None) == refused, f"{name} = 0x{data:08X}: {reason}"


def test_model_sbx_floor_sum_rules(register_model):
    registers = register_model.RegisterModel()
    registers.sbx_count = 3
    offset = {name: register_model.BY_NAME[name].offset for name in
              ("SBX_BOARD", "SBX_FLOOR[0]", "SBX_FLOOR[1]", "SBX_FLOOR[2]", "SBX_FLOOR[3]")}

    # a 30 W board holds floors of 10 W, 10 W and 10 W, and socket 3 is not in use
    assert not registers.write(offset["SBX_BOARD"], 30 << 7).error
    for socket in range(3):
        assert not registers.write(offset[f"SBX_FLOOR[{socket}]"], 10 << 7).error
    assert registers.write(offset["SBX_FLOOR[2]"], (10 << 7) + 1).error
    assert not registers.write(offset["SBX_FLOOR[3]"], 400 << 7).error
    assert registers.write(offset["SBX_BOARD"], (30 << 7) - 1).error

    # the refused board write raised its interrupt, under the lock as well
    bit = 1 << register_model.INT["SBX_BOARD_REFUSED"]
    assert registers.get("INT_STATUS") & bit
    registers.write(regmap.PMC_GLB_INT_STATUS, bit)
    registers.write(regmap.PMC_GLB_CTRL, regmap.PMC_CTRL_LOCK)
    assert registers.write(offset["SBX_BOARD"], 100 << 7).error
    assert registers.get("INT_STATUS") & bit

    # the lock covers the settings but not SBX_CLEAR
    for name in ("SBX_CTRL", "SBX_PERIOD", "SBX_RETRY", "SBX_LEASE", "SBX_BOARD", "SBX_FLOOR[1]", "SBX_CAP[2]"):
        assert registers.write_error(register_model.BY_NAME[name].offset, 0xF, 0x3000) == "locked", name
    assert registers.write_error(register_model.BY_NAME["SBX_CLEAR"].offset, 0xF, 1) is None
