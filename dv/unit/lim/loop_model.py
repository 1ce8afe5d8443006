# =============================================================================
# loop_model.py : float models of the limit loops and plants
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass

import numpy as np
from scipy import signal

MAX_BUDGET_W = 500.0


@dataclass
class LoopGains:
    kp: float
    ki: float


class FloatLimiter:
    """Averages, PL2 forecast, PI loops with clamps, bind, hold and tracking, min-select, in float64.

    Loop order is PL1, PL2, current, thermal. The power loops bind at their
    limit when an open loop first sees its measurement above the limit, and
    the current loop stops integrating downward while hold is set. The PL2
    proportional term acts on the PL2 average, its integrator and bind on
    the forecast.
    """

    POWER_LOOPS = (0, 1)
    CURRENT_LOOP = 2

    def __init__(self, alphas: tuple[float, float], gains: list[LoopGains], min_w: float,
                 max_w: float = MAX_BUDGET_W, lead: int = 0) -> None:
        self.alphas = alphas
        self.gains = gains
        self.min_w, self.max_w = min_w, max_w
        self.weight = min(lead * alphas[1], 1.0)
        self.average = np.zeros(2)
        self.latest_w = 0.0
        self.integ = np.full(len(gains), max_w)

    def average_power(self, power_w: float) -> np.ndarray:
        self.average += np.array(self.alphas) * (power_w - self.average)
        self.latest_w = power_w
        return self.average

    def forecast(self) -> float:
        """PL2 average after the dead time, if the latest power holds."""
        return self.average[1] + self.weight * (self.latest_w - self.average[1])

    def power_errors(self, pl1_w: float, pl2_w: float) -> tuple[float, float]:
        return pl1_w - self.average[0], pl2_w - self.forecast()

    def proportional_errors(self, pl1_w: float, pl2_w: float) -> tuple[float, float]:
        """PL2 on its average, held at zero or below while the forecast is above the limit."""
        pl2 = pl2_w - self.average[1]
        if pl2_w - self.forecast() < 0:
            pl2 = min(pl2, 0.0)
        return pl1_w - self.average[0], pl2

    def tick(self, errors_w: np.ndarray, limits_w: tuple[float, float] | None = None,
             hold: bool = False, prop_errors_w: np.ndarray | None = None) -> float:
        """One tick on errors already scaled to watts of budget per unit of gain.

        prop_errors_w are the errors of the proportional terms, the same as
        errors_w when not given.
        """
        errors = np.asarray(errors_w, dtype=np.float64)
        prop_errors = errors if prop_errors_w is None else np.asarray(prop_errors_w, dtype=np.float64)
        clamp = lambda v: np.clip(v, self.min_w, self.max_w)  # noqa: E731
        props = np.array([g.kp * e for g, e in zip(self.gains, prop_errors)])
        integ1 = clamp(self.integ + np.array([g.ki * e for g, e in zip(self.gains, errors)]))
        if limits_w is not None:
            for k in self.POWER_LOOPS:
                if errors[k] < 0 and self.integ[k] >= self.max_w:
                    integ1[k] = clamp(limits_w[k])
                    props[k] = self.gains[k].kp * errors[k]
        if hold and errors[self.CURRENT_LOOP] < 0:
            integ1[self.CURRENT_LOOP] = clamp(self.integ[self.CURRENT_LOOP])
        budget = float(np.min(clamp(props + integ1)))
        self.integ = np.where(errors < 0, np.minimum(integ1, budget - props), integ1)
        return budget


class ActivityPlant:
    """Nine domains, 32 P-states each, power = nominal power of the P-state x activity."""

    def __init__(self, rng: np.random.Generator, activity: float, domains: int = 9) -> None:
        self.rng = rng
        self.domains = domains
        self.nominal = np.linspace(MAX_BUDGET_W / domains / 32, MAX_BUDGET_W / domains, 32)
        self.activity = np.full(domains, activity)
        self.base_activity = activity

    def power(self, budget_w: float) -> float:
        grant = budget_w / self.domains
        index = np.searchsorted(self.nominal, grant, side="right") - 1
        nominal = self.nominal[max(index, 0)]
        # slow random walk around the base activity
        self.activity += 0.02 * (self.base_activity - self.activity) + self.rng.normal(0, 0.002, self.domains)
        return float(np.sum(nominal * self.activity))


class ThermalPlant:
    """First-order thermal response, discretized with SciPy."""

    def __init__(self, tau_intervals: float, resistance_c_per_w: float, ambient_c: float) -> None:
        system = signal.cont2discrete(([resistance_c_per_w], [tau_intervals, 1.0]), 1.0, method="zoh")
        self.b = float(np.ravel(system[0])[-1])
        self.a = float(-system[1][-1])
        self.ambient = ambient_c
        self.rise = 0.0

    def step(self, power_w: float) -> float:
        self.rise = self.a * self.rise + self.b * power_w
        return self.ambient + self.rise


# A gain of one means 8 W per degree Celsius in the thermal loop and 1024 W per W in the power loops
THERMAL_W_PER_C = 8.0
POWER_W_PER_W = 1024.0
