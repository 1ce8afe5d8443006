# =============================================================================
# scenario.py : held-limit and step runs of the limit loops
# =============================================================================

from __future__ import annotations

import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

import plant
from plant import BUDGET_LSB_W, DOMAINS, ENTRIES, MAX_BUDGET_W

# ---- Register settings -----------------------------------------------------------
# (fraction, shift) codes, value = fraction / 2^16 / 2^shift


def code_value(code: tuple[int, int]) -> float:
    return code[0] / 65536.0 / 2.0 ** code[1]


PL1_ALPHA = (0x8000, 8)        # 2^-9, window of 512 intervals
PL2_ALPHA = (0x8000, 4)        # 2^-5, window of 32 intervals
PL1_KP = (0x8000, 0)           # 0.5 W per W
PL1_KI = (0x8000, 3)           # 2^-4 W per W and tick
PL2_KP = (0xFFFF, 0)           # 1 W per W
PL2_KI = (0xC000, 4)           # 3 x 2^-6 W per W and tick
THERMAL_KP = (0x8000, 2)
THERMAL_KI = (0x8000, 6)
TEMP_LIMIT_C = 95.0
MIN_BUDGET_W = 5.0

# Budget table: uneven weights spread the domains' P-state steps over the budget
WEIGHTS = np.array([0x1C00, 0x1B00, 0x1D00, 0x1A00, 0x1C80, 0x1B80, 0x1D80, 0x1A80, 0x1300])
FLOOR = 0x0040                 # 0.5 W per domain, 4.5 W in all
CAP = 0xFFFF
REQUEST = ENTRIES - 1

# ---- Run lengths, in intervals -----------------------------------------------------

WINDOW_PL1 = round(1.0 / code_value(PL1_ALPHA))
SETTLE_WINDOWS = 6
SETTLE = SETTLE_WINDOWS * WINDOW_PL1
MEASURE = 4 * WINDOW_PL1
THERMAL_TAU = 400.0
WORKLOAD_LEVEL = 1.2           # activity over the nominal column's reference
PIPELINE = 2                   # the estimate of interval m is published in interval m + 2

TARGET_PL1_PERCENT = 1.0
TARGET_PL2_PERCENT = 2.0
POINTS_PERCENT = (5, 10, 25, 50, 75, 100)
STEP_PERCENT = (50, 5)
STEP_LEAD = 2 * WINDOW_PL1
STEP_HOLD = SETTLE + 2 * WINDOW_PL1


def limit_code(percent: float) -> int:
    return round(MAX_BUDGET_W * percent / 100.0 / BUDGET_LSB_W)


# ---- Closed loop stepping ----------------------------------------------------------


@dataclass
class Estimate:
    package_w: float
    domain_w: np.ndarray
    vinv: np.ndarray           # U2.14 codes
    hottest_c: float


@dataclass
class Trace:
    power_w: list[float] = field(default_factory=list)
    budget_w: list[float] = field(default_factory=list)
    hottest_c: list[float] = field(default_factory=list)
    entries: list[np.ndarray] = field(default_factory=list)


class LoopRun:
    """Plant side of one run, shared by the float and the RTL loops."""

    def __init__(self, seed: int, level: float = WORKLOAD_LEVEL) -> None:
        self.tables = plant.build_tables()
        self.nominal = np.array([t.nominal for t in self.tables])
        self.vinv = np.array([np.round(2.0 ** 14 / t.volts).astype(np.int64) for t in self.tables])
        self.rng = np.random.default_rng(seed)
        self.activity = plant.ActivityPlant(self.tables, self.rng, level)
        self.thermal = plant.ThermalPlant(THERMAL_TAU)
        self.entries = np.zeros(DOMAINS, dtype=np.int64)
        self.pending: list[Estimate] = []
        self.trace = Trace()

    def interval(self) -> Estimate | None:
        """Run one interval of the plant and return the estimate published in it."""
        temperature = self.thermal.temperature
        power = self.activity.power(self.entries, temperature)
        rows = np.arange(DOMAINS)
        self.pending.append(Estimate(float(power.sum()), power, self.vinv[rows, self.entries],
                                     float(temperature.max())))
        self.thermal.step(power)
        self.trace.power_w.append(float(power.sum()))
        self.trace.hottest_c.append(float(temperature.max()))
        self.trace.entries.append(self.entries.copy())
        return self.pending.pop(0) if len(self.pending) > PIPELINE else None

    def apply_grants(self, grants: np.ndarray, budget_w: float) -> None:
        """Sequencer selection, in force from the next interval."""
        self.entries = np.array([plant.select_entry(self.nominal[d], REQUEST, int(grants[d]))
                                 for d in range(DOMAINS)])
        self.trace.budget_w.append(budget_w)

    def demand(self) -> np.ndarray:
        return self.nominal[:, REQUEST]


# ---- Measurement ---------------------------------------------------------------------


@dataclass
class Result:
    percent: float
    limit_w: float
    settled_error: float       # signed worst deviation of the long-window power, % of limit
    settled_mean: float        # mean deviation over the settled run, % of limit
    overshoot: float           # worst excess of the short-window power, % of limit
    engaged: int               # first interval of the overshoot measurement
    startup_peak: float        # excess of the short-window power before engagement, % of limit
    settled_overshoot: float   # worst excess of the short-window power over the settled run

    def line(self) -> str:
        return (f"target3: PL1 {self.percent:g}% settled error {self.settled_error:+.2f} %, "
                f"PL2 overshoot {self.overshoot:.2f} % (make target3)")

    @property
    def met(self) -> bool:
        return abs(self.settled_error) <= TARGET_PL1_PERCENT and self.overshoot <= TARGET_PL2_PERCENT

    @property
    def settled(self) -> bool:
        return abs(self.settled_error) <= TARGET_PL1_PERCENT and self.settled_overshoot <= TARGET_PL2_PERCENT


def measure(percent: float, trace: Trace, start: int = 0, settle: int = SETTLE, end: int | None = None) -> Result:
    """Long- and short-window power of the plant's own power trace.

    The limit is held from interval start to end. Settling is judged from
    start + settle on. The overshoot is taken from the first interval at which
    the short-window power is at or below the limit while the allocator has
    published a budget below the maximum since start, so the open-loop rise
    after enable is left out but every later excursion counts.
    """
    limit = limit_code(percent) * BUDGET_LSB_W
    power = np.asarray(trace.power_w)
    end = power.size if end is None else end
    long_window = plant.ewma(power, code_value(PL1_ALPHA))[:end]
    short_window = plant.ewma(power, code_value(PL2_ALPHA))[:end]

    deviation = 100.0 * (long_window[start + settle:] - limit) / limit
    worst = float(deviation[np.argmax(np.abs(deviation))])

    bound = np.asarray(trace.budget_w[:end]) < MAX_BUDGET_W
    bound[:start] = False
    bound = np.maximum.accumulate(bound)
    ready = np.nonzero(bound & (short_window <= limit))[0]
    ready = ready[ready >= start]
    if ready.size == 0 or ready[0] >= start + settle:
        raise AssertionError(f"{percent:g}%: the loops did not engage within the settling time")
    engaged = int(ready[0])
    overshoot = 100.0 * (float(short_window[engaged:].max()) - limit) / limit
    startup = 100.0 * (float(short_window[start:engaged + 1].max()) - limit) / limit
    settled = 100.0 * (float(short_window[start + settle:].max()) - limit) / limit
    return Result(percent, limit, worst, float(deviation.mean()), overshoot, engaged, startup, settled)


# ---- Float loop -------------------------------------------------------------------------


def float_limiter(limits: list[float]):
    """Float64 limiter of the unit bench, on the limits held in the list."""
    sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "unit" / "lim"))
    from loop_model import THERMAL_W_PER_C, FloatLimiter, LoopGains

    gains = [LoopGains(code_value(PL1_KP), code_value(PL1_KI)), LoopGains(code_value(PL2_KP), code_value(PL2_KI)),
             LoopGains(0.0, 0.0), LoopGains(code_value(THERMAL_KP), code_value(THERMAL_KI))]
    limiter = FloatLimiter((code_value(PL1_ALPHA), code_value(PL2_ALPHA)), gains,
                           min_w=max(MIN_BUDGET_W, DOMAINS * FLOOR * BUDGET_LSB_W))

    def tick(estimate: Estimate) -> float:
        averages = limiter.average_power(estimate.package_w)
        errors = np.array([limits[0] - averages[0], limits[1] - averages[1], 0.0,
                           THERMAL_W_PER_C * (TEMP_LIMIT_C - estimate.hottest_c)])
        return limiter.tick(errors)

    return tick


def run_float(percent: float, seed: int = 1, intervals: int = SETTLE + MEASURE,
              pl2_percent: float | None = None, steps: dict[int, float] | None = None) -> LoopRun:
    run = LoopRun(seed)
    pl1_w = limit_code(percent) * BUDGET_LSB_W
    pl2_w = limit_code(percent if pl2_percent is None else pl2_percent) * BUDGET_LSB_W
    limits = [pl1_w, pl2_w]
    tick = float_limiter(limits)
    weight = WEIGHTS / 65536.0
    cap = np.minimum(CAP, run.demand()) * BUDGET_LSB_W
    floor = np.full(DOMAINS, FLOOR * BUDGET_LSB_W)
    budget = MAX_BUDGET_W
    for k in range(intervals):
        if steps and k in steps:
            limits[:] = [limit_code(steps[k]) * BUDGET_LSB_W] * 2
        estimate = run.interval()
        if estimate is not None:
            budget = tick(estimate)
        grants = plant.water_fill(budget, weight, cap, floor)
        run.apply_grants(np.floor(grants / BUDGET_LSB_W).astype(np.int64), budget)
    return run
