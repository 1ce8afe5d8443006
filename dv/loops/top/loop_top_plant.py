# =============================================================================
# loop_top_plant.py : plant settings and measurement of the top-level loop
# =============================================================================

from __future__ import annotations

import math
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

LOOPS = Path(__file__).resolve().parents[1]
for folder in (LOOPS, LOOPS.parent / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import plant  # noqa: E402
import scenario  # noqa: E402
from pmc_model.sequencer import Row, make_row  # noqa: E402

DOMAINS = 9
CLUSTERS = 8
CORES_PER_CLUSTER = 8
ENTRIES = 32
EVENTS = 16
UNCORE = 8
CLOCK_HZ = 400e6
BUDGET_LSB_W = 2.0 ** -7
MAX_BUDGET_W = 500.0
COEF_LSB_J = 2.0 ** -40

# ---- Time base and windows ------------------------------------------------------
# The shortest interval and a tick every interval put the estimate's dead time
# (two intervals to the published estimate, one more to the new operating
# point) at a fraction of a percent of the short window, as on the chip. The
# windows are the ones the limiter's recommended settings are given for.

INTERVAL = 256
TICK = 1
THERMAL_PERIOD = 1
PL1_ALPHA = (0x8000, 11)       # 2^-12, window of 4096 intervals
PL2_ALPHA = (0x8000, 9)        # 2^-10, window of 1024 intervals
PL2_LEAD = 3                   # forecast dead time in intervals


def code_value(code: tuple[int, int]) -> float:
    return code[0] / 65536.0 / 2.0 ** code[1]


def code_register(code: tuple[int, int], lead: int = 0) -> int:
    return code[0] | code[1] << 16 | lead << 21


WINDOW_PL1 = round(1.0 / code_value(PL1_ALPHA))
WINDOW_PL2 = round(1.0 / code_value(PL2_ALPHA))

# ---- Loop settings -----------------------------------------------------------------
# The limiter's recommended settings, unchanged

PL1_KP = (0x4000, 0)           # 256 W per W
PL1_KI = (0x8000, 9)           # 1 W per W and tick
PL2_KP = (0x4000, 0)           # 256 W per W
PL2_KI = (0x8000, 5)           # 16 W per W and tick
THERMAL_KP = (0x8000, 2)       # 1 W per degC
THERMAL_KI = (0x8000, 6)       # 0.0625 W per degC and tick
TEMP_LIMIT_C = 95.0
MIN_BUDGET_W = 5.0

# ---- Workload ------------------------------------------------------------------------
# Activity is the switched capacitance relative to the nominal column. Each
# core's activity is redrawn every interval with a common part per cluster.

FULL = 1.2
HALF = 0.6
IDLE = 0.05
CLUSTER_NOISE = 0.02
CORE_NOISE = 0.04

# ---- Power law -------------------------------------------------------------------------
# Events per core cycle at activity one and their energies at V squared of one.
# The estimator gets these coefficients, and the plant charges exactly the
# events it reports with them, so the dynamic estimate is the plant's dynamic
# power whenever the rail is not ramping.

RATES = (1.0, 0.8, 0.35, 0.2, 0.3, 0.12, 0.03, 0.005, 0.1, 0.01, 0.05, 0.02, 0.02, 0.01, 0.005, 0.0)
COEFS = (380, 400, 350, 600, 420, 450, 2400, 9000, 200, 500, 700, 300, 400, 800, 1000, 0)
RATE_CODES = tuple(round(r * 32768) for r in RATES)
CORE_ENERGY_J = sum(code / 32768 * c for code, c in zip(RATE_CODES, COEFS)) * COEF_LSB_J

# uncore energy per controller cycle, 34 W at 1.2 V
UNCORE_DYN = round(34.0 / (1.44 * CLOCK_HZ) / COEF_LSB_J)

# ---- Leakage surface ---------------------------------------------------------------------
# 10 W per cluster at 1.2 V and 70 degC, cubic in voltage, doubling every
# 20 degC. The plant's leakage is the bilinear surface through the 8 x 8 table
# that the estimator holds, at the true temperature and mean VID.

TEMP_BASE_C = 32.0
TEMP_SHIFT = 7                 # 16 degC per point
VID_BASE = 0
VID_SHIFT = 5                  # 32 VID codes per point
LEAK_AXIS = (round(TEMP_BASE_C * 8) & 0xFFF) | TEMP_SHIFT << 12 | VID_BASE << 16 | VID_SHIFT << 24
CLUSTER_LEAK_W = 10.0
UNCORE_LEAK_SCALE = round(0.6 * 4096)
LEAK_SCALE = (0x1000,) * CLUSTERS + (UNCORE_LEAK_SCALE,)


def volts(vid: float) -> float:
    return 0.45 + 0.005 * vid


def leak_table() -> list[int]:
    table = []
    for i in range(8):
        celsius = TEMP_BASE_C + 16.0 * i
        for j in range(8):
            watts = CLUSTER_LEAK_W * (volts(VID_BASE + 32 * j) / 1.2) ** 3 * 2.0 ** ((celsius - 70.0) / 20.0)
            table.append(min(round(watts * 1024), 0xFFFF))
    return table


def leakage_w(table: list[int], celsius: float, vid: float) -> float:
    """Bilinear surface before the domain scale, clamped as the estimator clamps."""
    pt = max(celsius * 8 - TEMP_BASE_C * 8, 0.0) / 2 ** TEMP_SHIFT
    pv = max(vid - VID_BASE, 0.0) / 2 ** VID_SHIFT
    i0, j0 = min(int(pt), 7), min(int(pv), 7)
    i1, j1 = min(i0 + 1, 7), min(j0 + 1, 7)
    wt = pt - i0 if i0 < 7 else 0.0
    wv = pv - j0 if j0 < 7 else 0.0

    def entry(i, j):
        return table[8 * i + j] / 1024

    a0 = entry(i0, j0) * (1 - wv) + entry(i0, j1) * wv
    a1 = entry(i1, j0) * (1 - wv) + entry(i1, j1) * wv
    return a0 * (1 - wt) + a1 * wt


# ---- Thermal plant and handshakes ------------------------------------------------------------
# The die and spreader time constant lies between the two windows, as it does
# on the chip. The regulator slews 5 mV per 4 cycles, which keeps a full-range
# ramp near two intervals.

AMBIENT_C = plant.AMBIENT_C
RESISTANCE_C_PER_W = tuple(float(r) for r in plant.THERMAL_RESISTANCE_C_PER_W)
THERMAL_TAU = 2048
THERMAL_GAIN = round((1.0 - math.exp(-1.0 / THERMAL_TAU)) * 2 ** 32)
STEP_CYCLES = 4
SETTLE_CYCLES = 16
INITIAL_VID = 60
DIVIDER_DELAY = 8
INITIAL_DIVIDER = 16

# ---- Monitor margin and trimming ----------------------------------------------------------------
# A monitor reads MARGIN_BASE at the critical VID of its cluster and
# MARGIN_SLOPE codes more per VID step above it. The critical VID is the table
# VID for the applied divider less MARGIN_STEPS of the cluster, so an
# untrimmed rail reads at least 84 and the trim band of 68 to 76 holds
# cluster c at 2 + 2c steps below the table. The warning sits 4 steps above
# critical.

MARGIN_BASE = 40
MARGIN_SLOPE = 4
MARGIN_NOISE = 0x3
MARGIN_STEPS = tuple(11 + 2 * c for c in range(CLUSTERS))
WARNING_CODE = 56
EMERGENCY_CODE = 44
TRIM_LOWER = 68
TRIM_UPPER = 76
TRIM_LIMIT = 16
TRIM_WINDOW = 4
TRIM_BACKOFF = 2
TRIM_HOLDOFF = 4

# ---- LDO control ------------------------------------------------------------------------------
# With LDO control each core sits on its own regulator. The full conductance of
# 255 legs passes the full-load current of the top entry (activity FULL) at a
# 20 mV drop. The cores of a cluster are ranked 3/4 of a step of margin apart,
# so the weakest sets the rail's trim and the others regulate below it. The
# floor is lowered to 8 legs so that a core at idle activity still regulates
# at the limit of 6 steps. The core band is the trim band.

LDO_FULL_DROP_V = 0.020
LDO_LIMIT = 6
LDO_LOWER = TRIM_LOWER
LDO_UPPER = TRIM_UPPER
LDO_COARSE = 4
LDO_RAMP = 8
LDO_FLOOR = 8
LDO_HOLDOFF = 4
CORE_SPREAD_QUARTERS = tuple(3 * ((3 * j) % CORES_PER_CLUSTER) for j in range(CORES_PER_CLUSTER))


def ldo_leg_code() -> int:
    """Leg conductance in 2^-16 S."""
    top = plant.build_tables()[0]
    volts_top = volts(int(top.vid[-1]))
    amps = FULL * CORE_ENERGY_J * int(top.divider[-1]) * 25e6 * volts_top
    return round(amps / LDO_FULL_DROP_V / 255 * 65536)


# ---- P-state tables ---------------------------------------------------------------------------
# The VID and divider columns of the unit-level loop, with the nominal power
# of each entry from this plant's law at activity one and 70 degC.


def pstate_tables() -> list[list[Row]]:
    leak = leak_table()
    tables = []
    for d, base in enumerate(plant.build_tables()):
        rows = []
        for vid, divider in zip(base.vid, base.divider):
            v = volts(int(vid))
            if d == UNCORE:
                dynamic = UNCORE_DYN * COEF_LSB_J * v * v * CLOCK_HZ
            else:
                dynamic = CORES_PER_CLUSTER * CORE_ENERGY_J * v * v * int(divider) * 25e6
            watts = dynamic + leakage_w(leak, 70.0, int(vid)) * LEAK_SCALE[d] / 4096
            rows.append(make_row(int(vid), int(divider), min(int(watts / BUDGET_LSB_W), 0xFFFF)))
        tables.append(rows)
    return tables


# ---- Budget table ---------------------------------------------------------------------------------

WEIGHTS = tuple(int(w) for w in scenario.WEIGHTS)
FLOOR = scenario.FLOOR
CAP = scenario.CAP
REQUEST = ENTRIES - 1

# ---- Runs, in intervals from enable ------------------------------------------------------------------

SETTLE = 5 * WINDOW_PL1
MEASURE = WINDOW_PL1
SHORT_MEASURE = WINDOW_PL1 // 4
IDLE_SPAN = WINDOW_PL2
BURST_SPAN = 2 * WINDOW_PL2
STEP_SPAN = 2 * WINDOW_PL2
LEAD = 2 * WINDOW_PL1
TARGET_PL1_PERCENT = 1.0
TARGET_PL2_PERCENT = 2.0
POINTS_PERCENT = (5, 10, 25, 50, 75, 100)
STEP_WATTS = (250.0, 25.0)


def limit_code(watts: float) -> int:
    return round(watts / BUDGET_LSB_W)


def point_watts(percent: float) -> float:
    return limit_code(MAX_BUDGET_W * percent / 100.0) * BUDGET_LSB_W


# ---- Measurement ---------------------------------------------------------------------------------


def ewma(power_w: np.ndarray, alpha: float) -> np.ndarray:
    """The limiter's average in float64, from a zero accumulator at enable."""
    out = np.empty(power_w.size)
    average = 0.0
    for index, value in enumerate(power_w):
        average += alpha * (value - average)
        out[index] = average
    return out


@dataclass
class Span:
    """A stretch of a run with a limit in force, in intervals from enable."""

    name: str
    start: int
    end: int
    limit_w: float
    settled_from: int | None = None      # PL1 judged from here to end
    overshoot_from_below: bool = False   # PL2 judged once the average is at or below the limit


@dataclass
class Figures:
    pl1_error: dict[str, float] = field(default_factory=dict)
    pl2_overshoot: dict[str, float] = field(default_factory=dict)


def judge(power_w: np.ndarray, spans: list[Span]) -> Figures:
    """PL1 settled error and PL2 overshoot of each span, in % of its limit."""
    long_window = ewma(power_w, code_value(PL1_ALPHA))
    short_window = ewma(power_w, code_value(PL2_ALPHA))
    figures = Figures()
    for span in spans:
        short = short_window[span.start:span.end]
        if span.overshoot_from_below:
            below = np.nonzero(short <= span.limit_w)[0]
            short = short[below[0]:] if below.size else short[:0]
        if short.size:
            figures.pl2_overshoot[span.name] = 100.0 * (float(short.max()) - span.limit_w) / span.limit_w
        else:
            figures.pl2_overshoot[span.name] = math.nan
        if span.settled_from is not None:
            deviation = 100.0 * (long_window[span.settled_from:span.end] - span.limit_w) / span.limit_w
            figures.pl1_error[span.name] = float(deviation[np.argmax(np.abs(deviation))]) if deviation.size else math.nan
    return figures
