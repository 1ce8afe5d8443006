# =============================================================================
# __init__.py : transaction-level reference model of pmc_top
# =============================================================================

from __future__ import annotations

import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

import regmap  # noqa: E402

from . import ddt, ldo, vtr  # noqa: E402
from .sequencer import HYSTERESIS_RESET  # noqa: E402

RW, RO, W1C, W1S, WO = "RW", "RO", "W1C", "W1S", "WO"
FULL_STROBE = 0xF
MASK32 = 0xFFFF_FFFF

NUM_DOMAINS = regmap.NUM_DOMAINS
NUM_CLUSTERS = regmap.NUM_CLUSTERS
SBX_SOCKETS = 4

# interrupt status bits
INT = {
    name[len("PMC_INT_"):]: value.bit_length() - 1
    for name, value in regmap.CONSTANTS.items()
    if name.startswith("PMC_INT_")
}
INT_MASK = (1 << regmap.PMC_NUM_INTERRUPTS) - 1


# =============================================================================
# Register description
# =============================================================================


@dataclass
class Register:
    name: str
    offset: int
    access: str
    lock: bool
    reset: int | None
    mask: int
    clamp: tuple[int, int] | None = None
    live: bool = False
    shadow: tuple[str, int] | None = None
    table: str | None = None


def _bits(high: int, low: int = 0) -> int:
    return ((1 << (high - low + 1)) - 1) << low


def _build_map() -> list[Register]:
    r = regmap
    regs: list[Register] = []

    def add(name, offset, access, lock, reset, mask, **extra):
        regs.append(Register(name, offset, access, lock, reset, mask, **extra))

    # global
    add("ID",          r.PMC_GLB_ID,          RO,  False, 0x504D4301, MASK32)
    add("CTRL",        r.PMC_GLB_CTRL,        RW,  True,  0, 0x3)
    add("INT_STATUS",  r.PMC_GLB_INT_STATUS,  W1C, False, 0, INT_MASK)
    add("INT_ENABLE",  r.PMC_GLB_INT_ENABLE,  RW,  False, 0, INT_MASK)
    add("PST_COMMIT",  r.PMC_GLB_PST_COMMIT,  W1S, True,  0, _bits(8))
    add("PST_DONE",    r.PMC_GLB_PST_DONE,    W1C, False, 0, _bits(8))
    add("PST_REFUSED", r.PMC_GLB_PST_REFUSED, W1C, False, 0, _bits(8))
    add("PST_FAILED",  r.PMC_GLB_PST_FAILED,  W1C, False, 0, _bits(8))
    add("COEF_COMMIT", r.PMC_GLB_COEF_COMMIT, W1S, True,  0, _bits(7))
    add("COEF_DONE",   r.PMC_GLB_COEF_DONE,   W1C, False, 0, _bits(7))
    add("TBL_COMMIT",  r.PMC_GLB_TBL_COMMIT,  W1S, True,  0, _bits(1))
    add("TBL_DONE",    r.PMC_GLB_TBL_DONE,    W1C, False, 0, _bits(1))
    add("TBL_REFUSED", r.PMC_GLB_TBL_REFUSED, W1C, False, 0, r.PMC_TBL_BUDGET)
    add("SNAPSHOT",    r.PMC_GLB_SNAPSHOT,    WO,  False, 0, 0x1)
    add("TABLE_VALID", r.PMC_GLB_TABLE_VALID, RO,  False, 0, _bits(18))

    # telemetry
    for name in ("STATUS", "ACCEPTED", "DUPLICATE", "LATE", "GAP", "MALFORMED", "STALE_LO", "STALE_HI"):
        mask = _bits(7) if name == "STATUS" else MASK32
        add(f"EVT_{name}", regmap.CONSTANTS[f"PMC_EVT_{name}"], RO, False, 0, mask, live=True)
    add("EVT_CLEAR", r.PMC_EVT_CLEAR, WO, False, 0, 0x1)

    # estimator
    add("PWE_INTERVAL",   r.PMC_PWE_INTERVAL,   RW, True, 400, _bits(16), clamp=(256, 65536))
    add("PWE_TICK",       r.PMC_PWE_TICK,       RW, True, 1,   _bits(8),  clamp=(1, 256))
    add("PWE_THERMAL",    r.PMC_PWE_THERMAL,    RW, True, 1,   _bits(8),  clamp=(1, 256))
    add("PWE_UNCORE_DYN", r.PMC_PWE_UNCORE_DYN, RW, True, 0, _bits(23))
    add("PWE_LEAK_AXIS",  r.PMC_PWE_LEAK_AXIS,  RW, True, 0, _bits(26))
    # Spec question: the table gives reset 0, but [24:8] is N in force, 400 after reset
    add("PWE_STATUS",     r.PMC_PWE_STATUS,     RO, False, 400 << 8, _bits(24), live=True)
    for d in range(NUM_DOMAINS):
        add(f"PWE_LEAK_SCALE[{d}]", r.PMC_PWE_LEAK_SCALE(d), RW, True, 0x1000, _bits(15))
    for d in range(NUM_DOMAINS):
        add(f"PWE_POWER_LO[{d}]", r.PMC_PWE_POWER_LO(d), RO, False, 0, MASK32, live=True)
        add(f"PWE_POWER_HI[{d}]", r.PMC_PWE_POWER_HI(d), RO, False, 0, _bits(19), live=True)
    add("PWE_PACKAGE_LO", r.PMC_PWE_PACKAGE_LO, RO, False, 0, MASK32, live=True)
    add("PWE_PACKAGE_HI", r.PMC_PWE_PACKAGE_HI, RO, False, 0, _bits(23), live=True)

    # thermal
    add("TSN_HOT_SET",   r.PMC_TSN_HOT_SET,   RW, True, 0x320, _bits(11))
    add("TSN_HOT_CLEAR", r.PMC_TSN_HOT_CLEAR, RW, True, 0x2F8, _bits(11))
    add("TSN_CRITICAL",  r.PMC_TSN_CRITICAL,  RW, True, 0x3C0, _bits(11))
    add("TSN_SLOPE",     r.PMC_TSN_SLOPE,     RW, True, 0,     _bits(19))
    add("TSN_STATUS",    r.PMC_TSN_STATUS,    RO, False, 0, _bits(8) | (1 << 16), live=True)
    add("TSN_BAD_INDEX", r.PMC_TSN_BAD_INDEX, RO, False, 0, MASK32, live=True)
    add("TSN_CLEAR",     r.PMC_TSN_CLEAR,     WO, False, 0, 0x1)
    for d in range(NUM_DOMAINS):
        # Spec question: the register table gives reset 0, the thermal unit publishes -2048 in both fields
        add(f"TSN_DOMAIN_TEMP[{d}]", r.PMC_TSN_DOMAIN_TEMP(d), RO, False, 0x0800_0800,
            _bits(11) | _bits(27, 16), live=True)

    # limiter
    limits = [
        ("PL1",          0xFA00,     _bits(15)),
        ("PL2",          0xFA00,     _bits(15)),
        ("CURRENT",      0xFA00,     _bits(15)),
        ("TEMP",         0x348,      _bits(11)),
        ("ALERT_LEVEL",  0x280,      _bits(15)),
        ("MIN_BUDGET",   0x280,      _bits(15)),
        ("MAX_BUDGET",   0xFA00,     _bits(15)),
        ("PL1_ALPHA",    0x000B8000, _bits(20)),
        ("PL2_ALPHA",    0x00698000, _bits(24)),
        ("PL1_KP",       0x00004000, _bits(20)),
        ("PL1_KI",       0x00098000, _bits(20)),
        ("PL2_KP",       0x00004000, _bits(20)),
        ("PL2_KI",       0x00058000, _bits(20)),
        ("CURRENT_KP",   0x00058000, _bits(20)),
        ("CURRENT_KI",   0x00068000, _bits(20)),
        ("THERMAL_KP",   0x00028000, _bits(20)),
        ("THERMAL_KI",   0x00068000, _bits(20)),
    ]
    for name, reset, mask in limits:
        add(f"LIM_{name}", regmap.CONSTANTS[f"PMC_LIM_{name}"], RW, True, reset, mask)
    add("LIM_STATUS",      r.PMC_LIM_STATUS,      RO, False, 0, _bits(4), live=True)
    add("LIM_BUDGET",      r.PMC_LIM_BUDGET,      RO, False, 0, _bits(15), live=True)
    add("LIM_PL1_AVERAGE", r.PMC_LIM_PL1_AVERAGE, RO, False, 0, _bits(15), live=True)
    add("LIM_PL2_AVERAGE", r.PMC_LIM_PL2_AVERAGE, RO, False, 0, _bits(15), live=True)
    add("LIM_CURRENT_NOW", r.PMC_LIM_CURRENT_NOW, RO, False, 0, _bits(15), live=True)

    # allocator, a flop shadow of the budget table
    for d in range(NUM_DOMAINS):
        add(f"BUD_WEIGHT[{d}]", r.PMC_BUD_WEIGHT(d), RW, True, 0, _bits(15), shadow=("TBL", 1))
        add(f"BUD_CAP[{d}]",    r.PMC_BUD_CAP(d),    RW, True, 0, _bits(15), shadow=("TBL", 1))
        add(f"BUD_FLOOR[{d}]",  r.PMC_BUD_FLOOR(d),  RW, True, 0, _bits(15), shadow=("TBL", 1))
    add("BUD_STATUS",    r.PMC_BUD_STATUS,    RO, False, 0, 0x1, live=True)
    add("BUD_FLOOR_SUM", r.PMC_BUD_FLOOR_SUM, RO, False, 0, _bits(19), live=True)
    add("BUD_BUDGET",    r.PMC_BUD_BUDGET,    RO, False, 0, _bits(15), live=True)
    for d in range(NUM_DOMAINS):
        add(f"BUD_GRANT[{d}]", r.PMC_BUD_GRANT(d), RO, False, 0, _bits(15), live=True)

    # sequencer
    for d in range(NUM_DOMAINS):
        add(f"SEQ_REQUEST[{d}]", r.PMC_SEQ_REQUEST(d), RW, False, 0, _bits(4))
    add("SEQ_ACK_TIMEOUT",   r.PMC_SEQ_ACK_TIMEOUT,   RW,  True,  0xFFFF, _bits(23))
    add("SEQ_READY_TIMEOUT", r.PMC_SEQ_READY_TIMEOUT, RW,  True,  0xFFFF, _bits(23))
    add("SEQ_DIV_TIMEOUT",   r.PMC_SEQ_DIV_TIMEOUT,   RW,  True,  0xFFFF, _bits(23))
    add("SEQ_ERROR",         r.PMC_SEQ_ERROR,         W1C, False, 0, _bits(26))
    add("SEQ_BAD_ACK",       r.PMC_SEQ_BAD_ACK,       RO,  False, 0, MASK32, live=True)
    add("SEQ_CLEAR",         r.PMC_SEQ_CLEAR,         WO,  False, 0, 0x1)
    # present once the header defines it, so the rest of the map stays usable without it
    if hasattr(r, "PMC_SEQ_HYSTERESIS"):
        add("SEQ_HYSTERESIS", r.PMC_SEQ_HYSTERESIS, RW, True, HYSTERESIS_RESET, _bits(3))
    for d in range(NUM_DOMAINS):
        # Spec question: the register table gives reset 0, the sequencer resets every range to 0 to 150
        add(f"SEQ_STATE[{d}]", r.PMC_SEQ_STATE(d), RO, False, 150 << r.PMC_SEQ_STATE_VID_HIGH_LSB,
            _bits(11) | _bits(31, 16), live=True)

    # accounting snapshots, which move only on SNAPSHOT
    for d in range(NUM_DOMAINS):
        add(f"ACC_ENERGY_LO[{d}]", r.PMC_ACC_ENERGY_LO(d), RO, False, 0, MASK32, live=True)
        add(f"ACC_ENERGY_HI[{d}]", r.PMC_ACC_ENERGY_HI(d), RO, False, 0, MASK32, live=True)
    for reason in range(regmap.NUM_REASONS):
        add(f"ACC_RESIDENCY_LO[{reason}]", r.PMC_ACC_RESIDENCY_LO(reason), RO, False, 0, MASK32, live=True)
        add(f"ACC_RESIDENCY_HI[{reason}]", r.PMC_ACC_RESIDENCY_HI(reason), RO, False, 0, MASK32, live=True)

    # monitors
    for c in range(NUM_CLUSTERS):
        add(f"CPM_THRESHOLD[{c}]", r.PMC_CPM_THRESHOLD(c), RW, True, 0, _bits(15))
    add("CPM_MIN_CLEAR", r.PMC_CPM_MIN_CLEAR, WO, False, 0, 0x1)
    # Spec question: the register table gives reset 0, the monitor unit resets every minimum to 255
    for c in range(NUM_CLUSTERS):
        add(f"CPM_CLUSTER_MIN[{c}]", r.PMC_CPM_CLUSTER_MIN(c), RO, False, 0xFFFF, _bits(15), live=True)
    for k in range(regmap.NUM_CORES):
        add(f"CPM_CORE_MIN[{k}]", r.PMC_CPM_CORE_MIN(k), RO, False, 0xFFFF, _bits(15), live=True)

    # droop response
    droop = [
        ("LEVEL",         8,    _bits(3)),
        ("HOLD",          64,   _bits(15)),
        ("RELEASE",       1,    _bits(3)),
        ("DWELL",         16,   _bits(15)),
        ("ESCALATE",      2,    _bits(3)),
        ("THROTTLE",      0x24, _bits(2) | _bits(6, 4)),
        ("FALLBACK",      4,    _bits(3)),
        ("THROTTLE_STEP", 1,    _bits(2)),
    ]
    for name, reset, mask in droop:
        add(f"DRP_{name}", regmap.CONSTANTS[f"PMC_DRP_{name}"], RW, True, reset, mask)
    add("DRP_STATUS", r.PMC_DRP_STATUS, RO, False, 0, _bits(15), live=True)
    for c in range(NUM_CLUSTERS):
        add(f"DRP_SKIP[{c}]", r.PMC_DRP_SKIP(c), RO, False, 0, _bits(3), live=True)

    # di/dt predictor
    for c in range(NUM_CLUSTERS):
        add(f"DDT_CTRL[{c}]",     r.PMC_DDT_CTRL(c),     RW, True, r.PMC_DDT_CTRL_RESET, _bits(0))
        add(f"DDT_DETECT[{c}]",   r.PMC_DDT_DETECT(c),   RW, True, r.PMC_DDT_DETECT_RESET,
            _bits(3) | _bits(14, 8) | _bits(22, 16))
        add(f"DDT_RESPONSE[{c}]", r.PMC_DDT_RESPONSE(c), RW, True, r.PMC_DDT_RESPONSE_RESET, _bits(2) | _bits(7, 4))
        add(f"DDT_TIMING[{c}]",   r.PMC_DDT_TIMING(c),   RW, True, r.PMC_DDT_TIMING_RESET, MASK32)
        add(f"DDT_EVENTS[{c}]",   r.PMC_DDT_EVENTS(c),   RO, False, 0, MASK32, live=True)
    add("DDT_CLEAR",  r.PMC_DDT_CLEAR,  WO, False, 0, _bits(NUM_CLUSTERS - 1))
    add("DDT_STATUS", r.PMC_DDT_STATUS, RO, False, 0, _bits(2 * NUM_CLUSTERS - 1), live=True)
    for c in range(NUM_CLUSTERS):
        add(f"DDT_LEVEL[{c}]", r.PMC_DDT_LEVEL(c), RO, False, 0, _bits(2) | _bits(7, 4), live=True)

    # voltage trimming
    if hasattr(r, "PMC_VTR_CLEAR"):
        for c in range(NUM_CLUSTERS):
            add(f"VTR_CTRL[{c}]",     r.PMC_VTR_CTRL(c),     RW, True, r.PMC_VTR_CTRL_RESET, _bits(0))
            add(f"VTR_LIMIT[{c}]",    r.PMC_VTR_LIMIT(c),    RW, True, r.PMC_VTR_LIMIT_RESET, _bits(4))
            add(f"VTR_TARGET[{c}]",   r.PMC_VTR_TARGET(c),   RW, True, r.PMC_VTR_TARGET_RESET, _bits(15))
            add(f"VTR_WINDOW[{c}]",   r.PMC_VTR_WINDOW(c),   RW, True, r.PMC_VTR_WINDOW_RESET,
                _bits(8) | _bits(20, 16) | _bits(31, 24))
            add(f"VTR_STATUS[{c}]",   r.PMC_VTR_STATUS(c),   RO, False, 0, _bits(4) | _bits(15, 8) | _bits(20, 16),
                live=True)
            add(f"VTR_LOWERED[{c}]",  r.PMC_VTR_LOWERED(c),  RO, False, 0, MASK32, live=True)
            add(f"VTR_RAISED[{c}]",   r.PMC_VTR_RAISED(c),   RO, False, 0, MASK32, live=True)
            add(f"VTR_BACKOFFS[{c}]", r.PMC_VTR_BACKOFFS(c), RO, False, 0, MASK32, live=True)
        add("VTR_CLEAR", r.PMC_VTR_CLEAR, WO, False, 0, _bits(NUM_CLUSTERS - 1))

    # LDO control, at the offsets of the specification
    for name, base in (("LOWERED", ldo.LOWERED_BASE), ("RAISED", ldo.RAISED_BASE), ("BACKOFFS", ldo.BACKOFFS_BASE),
                       ("TRANSFERS", ldo.TRANSFERS_BASE), ("DROPOUT", ldo.DROPOUT_BASE),
                       ("BOOSTS", ldo.BOOSTS_BASE)):
        for c in range(NUM_CLUSTERS):
            add(f"LDO_{name}[{c}]", base + 4 * c, RO, False, 0, MASK32, live=True)
    for k in range(regmap.NUM_CORES):
        add(f"LDO_CORE[{k}]", ldo.CORE_BASE + 4 * k, RO, False, ldo.CORE_RESET, _bits(3) | _bits(17, 8) | _bits(24, 24),
            live=True)
    for c in range(NUM_CLUSTERS):
        add(f"LDO_CTRL[{c}]",   ldo.CTRL_BASE + 4 * c,   RW, True, ldo.CTRL_RESET, _bits(0) | _bits(15, 8))
        add(f"LDO_LIMIT[{c}]",  ldo.LIMIT_BASE + 4 * c,  RW, True, ldo.LIMIT_RESET, _bits(3))
        add(f"LDO_TARGET[{c}]", ldo.TARGET_BASE + 4 * c, RW, True, ldo.TARGET_RESET, _bits(15))
        add(f"LDO_LOOP[{c}]",   ldo.LOOP_BASE + 4 * c,   RW, True, ldo.LOOP_RESET, _bits(3) | _bits(31, 8))
    for c in range(NUM_CLUSTERS):
        add(f"LDO_FAULT[{c}]", ldo.FAULT_BASE + 4 * c, W1C, False, 0, _bits(7), live=True)
    add("LDO_CLEAR", ldo.CLEAR_OFFSET, WO, False, 0, _bits(NUM_CLUSTERS - 1))
    for c in range(NUM_CLUSTERS):
        add(f"LDO_BOOST[{c}]", ldo.BOOST_BASE + 4 * c, RW, True, ldo.BOOST_RESET,
            _bits(0) | _bits(10, 8) | _bits(19, 16) | _bits(31, 24))

    # socket budget exchange; the member and coordinator views follow pmc_sbx and have no reset value
    if hasattr(r, "PMC_SBX_CTRL"):
        add("SBX_CTRL",    r.PMC_SBX_CTRL,    RW, True, r.PMC_SBX_CTRL_RESET,   _bits(0))
        add("SBX_PERIOD",  r.PMC_SBX_PERIOD,  RW, True, r.PMC_SBX_PERIOD_RESET, _bits(4))
        add("SBX_RETRY",   r.PMC_SBX_RETRY,   RW, True, r.PMC_SBX_RETRY_RESET,  _bits(15))
        add("SBX_LEASE",   r.PMC_SBX_LEASE,   RW, True, r.PMC_SBX_LEASE_RESET,  _bits(4))
        add("SBX_BOARD",   r.PMC_SBX_BOARD,   RW, True, r.PMC_SBX_BOARD_RESET,  _bits(17))
        add("SBX_STATUS",  r.PMC_SBX_STATUS,  RO, False, None, _bits(27), live=True)
        add("SBX_MEMBER",  r.PMC_SBX_MEMBER,  RO, False, None, MASK32, live=True)
        add("SBX_NUMBERS", r.PMC_SBX_NUMBERS, RO, False, None, _bits(11), live=True)
        for s in range(SBX_SOCKETS):
            add(f"SBX_FLOOR[{s}]", r.PMC_SBX_FLOOR(s), RW, True, r.PMC_SBX_FLOOR_RESET, _bits(15))
        for s in range(SBX_SOCKETS):
            add(f"SBX_CAP[{s}]", r.PMC_SBX_CAP(s), RW, True, r.PMC_SBX_CAP_RESET, _bits(15))
        for s in range(SBX_SOCKETS):
            add(f"SBX_GRANT[{s}]", r.PMC_SBX_GRANT(s), RO, False, None, MASK32, live=True)
        for s in range(SBX_SOCKETS):
            add(f"SBX_OUTSTANDING[{s}]", r.PMC_SBX_OUTSTANDING(s), RO, False, None, _bits(18) | _bits(27, 20),
                live=True)
        for s in range(SBX_SOCKETS):
            add(f"SBX_DEMAND[{s}]", r.PMC_SBX_DEMAND(s), RO, False, None, MASK32, live=True)
        for name in ("GRANTS", "RETRIES", "DROPPED", "LEASE_LOSSES"):
            add(f"SBX_{name}", regmap.CONSTANTS[f"PMC_SBX_{name}"], RO, False, 0, MASK32, live=True)
        add("SBX_CLEAR", r.PMC_SBX_CLEAR, WO, False, 0, _bits(0))

    # tables; RAM shadows and the leakage table have no reset value
    for i in range(regmap.NUM_LEAK_POINTS):
        add(f"LEAK[{i}]", r.PMC_LEAK(i), RW, True, None, _bits(15), shadow=("TBL", 0), table="leak")
    for m in range(regmap.NUM_MONITORS):
        add(f"MON_OFFSET[{m}]", r.PMC_MON_OFFSET(m), RW, True, 0, _bits(7), table="monitor")
    for s in range(regmap.NUM_SENSORS):
        add(f"SENSOR_CAL[{s}]", r.PMC_SENSOR_CAL(s), RW, True, 0x0000_1000,
            _bits(15) | _bits(27, 16), table="sensor")
    for k in range(regmap.NUM_CORES):
        for e in range(regmap.NUM_EVENTS):
            add(f"COEF[{k}][{e}]", r.PMC_COEF(k, e), RW, True, None, _bits(15),
                shadow=("COEF", k // 8), table="coef")
    for d in range(NUM_DOMAINS):
        for e in range(regmap.NUM_PSTATES):
            add(f"PST[{d}][{e}].0", r.PMC_PSTATE_W0(d, e), RW, True, None, MASK32, shadow=("PST", d), table="pstate")
            add(f"PST[{d}][{e}].1", r.PMC_PSTATE_W1(d, e), RW, True, None, MASK32, shadow=("PST", d), table="pstate")
    return regs


REGISTERS = _build_map()
BY_OFFSET = {reg.offset: reg for reg in REGISTERS}
BY_NAME = {reg.name: reg for reg in REGISTERS}
assert len(BY_OFFSET) == len(REGISTERS), "two registers share an offset"

# commit kinds: commit register, answer registers, INT bits, TABLE_VALID position
COMMITS = {
    "PST":  ("PST_COMMIT",  {"done": "PST_DONE", "refused": "PST_REFUSED", "failed": "PST_FAILED"},
             {"done": INT["PST_DONE"], "refused": INT["PST_REFUSED"], "failed": INT["PST_FAILED"]},
             regmap.PMC_VALID_PST_LSB),
    "COEF": ("COEF_COMMIT", {"done": "COEF_DONE"}, {"done": INT["COEF_DONE"]}, regmap.PMC_VALID_COEF_LSB),
    "TBL":  ("TBL_COMMIT",  {"done": "TBL_DONE", "refused": "TBL_REFUSED"},
             {"done": INT["TBL_DONE"], "refused": INT["TBL_REFUSED"]}, None),
}
TABLE_VALID_TBL = {0: regmap.PMC_VALID_LEAK.bit_length() - 1, 1: regmap.PMC_VALID_BUDGET.bit_length() - 1}


def is_mapped(offset: int) -> bool:
    return (offset & ~0x3) in BY_OFFSET


# =============================================================================
# Register block model (pmc_reg)
# =============================================================================


@dataclass
class Access:
    error: bool
    data: int = 0
    pulses: list[str] = field(default_factory=list)


class RegisterModel:
    """Register file, lock, access errors, commits, TABLE_VALID and interrupts."""

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.values = {reg.offset: reg.reset for reg in REGISTERS if reg.access != WO}
        self.irq = False
        self.committed_budget = [(0, 0, 0)] * NUM_DOMAINS
        # seq_trim_t.untrimmed of each cluster in the setup cycle, kept by the bench
        self.untrimmed = [True] * NUM_CLUSTERS
        # bypass_o of pmc_ldo per cluster in the setup cycle, kept by the bench
        self.ldo_bypass = [True] * NUM_CLUSTERS
        # socket count in use (SBX_STATUS.COUNT), from the strap the bench drives
        self.sbx_count = 1

    # ---- helpers ------------------------------------------------------------

    def get(self, name: str) -> int | None:
        return self.values[BY_NAME[name].offset]

    def _set(self, name: str, value: int) -> None:
        reg = BY_NAME[name]
        self.values[reg.offset] = value & reg.mask

    @property
    def locked(self) -> bool:
        return bool(self.get("CTRL") & regmap.PMC_CTRL_LOCK)

    def pending(self, kind: str, index: int) -> bool:
        return bool(self.get(COMMITS[kind][0]) >> index & 1)

    def write_error(self, offset: int, strobe: int = FULL_STROBE, data: int | None = None) -> str | None:
        """Reason the write is refused with PSLVERR, or None; the range check needs data."""
        reg = BY_OFFSET.get(offset & ~0x3)
        if reg is None:
            return "unmapped"
        if strobe != FULL_STROBE:
            return "strobe"
        if reg.access == RO:
            return "read-only"
        if reg.lock and self.locked:
            return "locked"
        if reg.shadow is not None and self.pending(*reg.shadow):
            return "pending"
        if data is not None and reg.name.startswith("DDT_DETECT[") and ddt.detect_refused(data):
            return "range"
        if data is not None and reg.name.startswith("VTR_TARGET[") and vtr.target_refused(data):
            return "range"
        if data is not None and reg.name.startswith("VTR_WINDOW[") and vtr.window_refused(data):
            return "range"
        if reg.name.startswith("VTR_LIMIT["):
            cluster = vtr.split_name(reg.name)[1]
            if self.get(f"VTR_CTRL[{cluster}]") & regmap.PMC_VTR_CTRL_ENABLE:
                return "trimming"
            if not self.untrimmed[cluster]:
                return "trimmed"
        if data is not None and reg.name.startswith("LDO_TARGET[") and ldo.target_refused(data):
            return "range"
        if data is not None and reg.name.startswith("LDO_LOOP[") and ldo.loop_refused(data):
            return "range"
        if data is not None and reg.name.startswith("LDO_BOOST[") and ldo.boost_refused(data):
            return "range"
        if reg.name.startswith("LDO_LIMIT["):
            cluster = ldo.split_name(reg.name)[1]
            if self.get(f"LDO_CTRL[{cluster}]") & 1:
                return "ldo_enabled"
            if not self.ldo_bypass[cluster]:
                return "ldo_regulating"
        if data is not None and reg.name.startswith("SBX_") and self.sbx_refused(reg.name, data):
            return "range"
        return None

    # ---- exchange write rules ----------------------------------------------

    def sbx_floor_sum(self, replace: tuple[int, int] | None = None) -> int:
        """Floors of the sockets in use added up, with socket replace[0] taking replace[1]."""
        total = 0
        for s in range(self.sbx_count):
            floor = self.get(f"SBX_FLOOR[{s}]")
            if replace is not None and replace[0] == s:
                floor = replace[1]
            total += floor
        return total

    def sbx_refused(self, name: str, data: int) -> bool:
        """Range and consistency rules of the exchange settings."""
        if name == "SBX_PERIOD":
            period = data & _bits(4)
            return not regmap.PMC_SBX_PERIOD_MIN <= period <= regmap.PMC_SBX_PERIOD_MAX or \
                period > self.get("SBX_LEASE") - regmap.PMC_SBX_LEASE_GAP
        if name == "SBX_RETRY":
            return data & _bits(15) < regmap.PMC_SBX_RETRY_MIN
        if name == "SBX_LEASE":
            lease = data & _bits(4)
            return lease < self.get("SBX_PERIOD") + regmap.PMC_SBX_LEASE_GAP or lease > regmap.PMC_SBX_LEASE_MAX
        if name == "SBX_BOARD":
            return data & _bits(17) < self.sbx_floor_sum()
        if name.startswith("SBX_FLOOR["):
            socket = int(name[len("SBX_FLOOR["):-1])
            floor = data & _bits(15)
            if floor < regmap.PMC_SBX_FLOOR_MIN or floor > self.get(f"SBX_CAP[{socket}]"):
                return True
            return self.sbx_floor_sum((socket, floor)) > self.get("SBX_BOARD")
        if name.startswith("SBX_CAP["):
            socket = int(name[len("SBX_CAP["):-1])
            return data & _bits(15) < self.get(f"SBX_FLOOR[{socket}]")
        return False

    # ---- APB ---------------------------------------------------------------

    def read(self, offset: int) -> Access:
        reg = BY_OFFSET.get(offset & ~0x3)
        if reg is None:
            return Access(error=True, data=0)
        if reg.access == WO:
            return Access(error=False, data=0)
        return Access(error=False, data=self.values[reg.offset])

    def write(self, offset: int, data: int, strobe: int = FULL_STROBE, hardware_sets: dict[str, int] | None = None) -> Access:
        """Apply one APB write; hardware_sets are status bits set in the same cycle."""
        reason = self.write_error(offset, strobe, data)
        if reason is not None:
            reg = BY_OFFSET.get(offset & ~0x3)
            if reg is not None and reg.name == "SBX_BOARD":
                # every refused board write raises the interrupt, a locked or bad-strobe one too
                self.interrupt("SBX_BOARD_REFUSED")
            self.hardware_set(hardware_sets or {})
            return Access(error=True)

        reg = BY_OFFSET[offset & ~0x3]
        data &= MASK32
        pulses: list[str] = []
        if reg.access == RW:
            value = data & reg.mask
            if reg.clamp is not None:
                # the whole write word is clamped, then kept in the field
                value = min(max(data, reg.clamp[0]), reg.clamp[1]) & reg.mask
            if reg.name == "CTRL":
                # LOCK is W1S inside an RW register
                value = (data & regmap.PMC_CTRL_ENABLE) | (self.values[reg.offset] & regmap.PMC_CTRL_LOCK) | (data & regmap.PMC_CTRL_LOCK)
            self.values[reg.offset] = value
        elif reg.access == W1C:
            self.values[reg.offset] &= ~data & reg.mask
        elif reg.access == W1S:
            self.values[reg.offset] |= data & reg.mask
        elif reg.access == WO:
            if reg.name in ("DDT_CLEAR", "VTR_CLEAR", "LDO_CLEAR"):
                pulses += [f"{reg.name}[{c}]" for c in range(NUM_CLUSTERS) if data >> c & 1]
            elif data & 1:
                pulses.append(reg.name)
        self.hardware_set(hardware_sets or {})
        return Access(error=False, pulses=pulses)

    # ---- hardware side -----------------------------------------------------

    def hardware_set(self, sets: dict[str, int]) -> None:
        """Set status bits; applied after a same-cycle W1C, so the set wins."""
        for name, bits in sets.items():
            reg = BY_NAME[name]
            self.values[reg.offset] |= bits & reg.mask

    def interrupt(self, name: str) -> None:
        self.hardware_set({"INT_STATUS": 1 << INT[name]})

    def answer(self, kind: str, index: int, outcome: str) -> None:
        """A unit answers a pending commit with done, refused or failed."""
        commit_name, answer_names, int_bits, valid_lsb = COMMITS[kind]
        if outcome not in answer_names:
            raise ValueError(f"{kind} commit has no {outcome} answer")
        if not self.pending(kind, index):
            raise AssertionError(f"{kind} commit {index} answered while not pending")
        self._set(commit_name, self.get(commit_name) & ~(1 << index))
        self.hardware_set({answer_names[outcome]: 1 << index, "INT_STATUS": 1 << int_bits[outcome]})
        if outcome == "done":
            bit = TABLE_VALID_TBL[index] if kind == "TBL" else valid_lsb + index
            self.hardware_set({"TABLE_VALID": 1 << bit})
            if kind == "TBL" and index == 1:
                self.committed_budget = [
                    (self.get(f"BUD_WEIGHT[{d}]"), self.get(f"BUD_CAP[{d}]"), self.get(f"BUD_FLOOR[{d}]"))
                    for d in range(NUM_DOMAINS)
                ]

    def committed_floor_sum(self) -> int:
        """BUD_FLOOR_SUM: the committed floors added up, U13.7 in 20 bits."""
        return sum(floor for _, _, floor in self.committed_budget) & _bits(19)

    def irq_next(self) -> bool:
        """Level that irq_o takes one cycle later."""
        return bool(self.get("INT_STATUS") & self.get("INT_ENABLE"))

    # ---- commit decisions owned by other units but given in the spec -------

    def budget_outcome(self) -> str:
        """A budget commit is refused when any floor is above its cap."""
        for d in range(NUM_DOMAINS):
            if self.get(f"BUD_FLOOR[{d}]") > self.get(f"BUD_CAP[{d}]"):
                return "refused"
        return "done"


# =============================================================================
# Unit models not yet written
# =============================================================================


from . import sequencer  # noqa: E402
from .accounting import AccountingModel  # noqa: E402
from .allocator import AllocatorModel  # noqa: E402
from .ddt import PredictorModel  # noqa: E402
from .droop import DroopPathModel, MonitorModel, ResponseModel as DroopModel  # noqa: E402
from .estimator import EstimatorModel  # noqa: E402
from .evt import TelemetryModel  # noqa: E402
from .ldo import LdoModel  # noqa: E402
from .limiter import LimiterModel  # noqa: E402
from .thermal import ThermalModel  # noqa: E402
from .vtr import TrimDecisionModel  # noqa: E402


class TopModel:
    """Every unit model behind one object, as the top-level tests use it."""

    def __init__(self) -> None:
        self.registers = RegisterModel()
        self.telemetry = TelemetryModel()
        self.estimator = EstimatorModel()
        self.thermal = ThermalModel()
        self.limiter = LimiterModel()
        self.allocator = AllocatorModel()
        # selection and voltage-safety rules, as functions
        self.sequencer = sequencer
        self.accounting = AccountingModel()
        self.droop_path = DroopPathModel()
        self.monitor = self.droop_path.monitor
        self.droop = self.droop_path.response
        self.predictor = self.droop_path.predictor
        self.trim = TrimDecisionModel()
        self.ldo = LdoModel()

    def reset(self) -> None:
        self.__init__()
