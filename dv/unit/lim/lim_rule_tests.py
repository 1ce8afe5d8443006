# =============================================================================
# lim_rule_tests.py : limit loop rule tests against the cycle model
# =============================================================================

from __future__ import annotations

import logging
import os
import random
from dataclasses import astuple

import cocotb

from lim_model import (DOMAINS, FINE, FINE_POWER, REASON_CURRENT, REASON_NONE, REASON_PL1, REASON_PL2,
                       Config, Gain, Inputs)
from lim_tests import Bench, pack_cfg, pack_estimate, pack_thermal, random_config, randomize_plant

SEED = int(os.environ.get("PMC_SEED", "1"))
LOG = logging.getLogger("cocotb.lim_rules")
LOG.setLevel(logging.INFO)

RUN_GAP = 24                      # cycles from one estimate to the next
WATT = 1 << 40                    # one watt of package power, U16.40
BUDGET_WATT = 128                 # one watt of budget, U9.7
PLANT_DEAD_TIME = 3               # intervals from a measured interval to the first under its budget
TARGET3_OVERSHOOT = 0.02


# =============================================================================
# Bench
# =============================================================================


class RuleBench(Bench):
    """The unit bench with the decrease mask driven and unchanged inputs left alone."""

    def __init__(self, dut) -> None:
        super().__init__(dut)
        self.inputs.vid_falling = 0
        self._applied: dict[str, object] = {}
        self.budgets: list[int] = []

    def apply(self, i: Inputs) -> None:
        dut = self.dut
        values = {
            "enable_i": int(i.enable),
            "cfg_i": astuple(i.cfg),
            "estimate_i": (i.valid, i.tick, i.package_power, tuple(i.power), tuple(i.vinv)),
            "thermal_i": i.hottest,
            "alert_i": int(i.alert),
            "floor_sum_i": i.floor_sum,
            "vid_falling_i": getattr(i, "vid_falling", 0),
        }
        for name, key in values.items():
            if self._applied.get(name) == key:
                continue
            self._applied[name] = key
            if name == "cfg_i":
                dut.cfg_i.value = pack_cfg(i.cfg)
            elif name == "estimate_i":
                dut.estimate_i.value = pack_estimate(i)
            elif name == "thermal_i":
                dut.thermal_i.value = pack_thermal(i)
            else:
                getattr(dut, name).value = key

    def make(self, **changes) -> Inputs:
        falling = changes.pop("vid_falling", self.inputs.vid_falling)
        made = super().make(**changes)
        made.vid_falling = falling
        return made

    async def reset(self, cycles: int = 3) -> None:
        self._applied = {}
        await super().reset(cycles)

    async def tick(self, gap: int = RUN_GAP, tick: bool = True) -> object:
        """One estimate and the pass it starts, checked against the model."""
        await self.estimate(tick=tick, gap=gap)
        if tick:
            self.budgets.append(self.model.out.budget)
        return self.model.out

    @property
    def forecast(self) -> int:
        state = self.model.tick_state
        return state["forecast"] if state else 0


def loop_settings(pl1_w: float, pl2_w: float) -> Config:
    """The specification's loop settings (PL2 window 1,024 intervals, PL1 4,096)."""
    cfg = Config()
    cfg.pl1 = round(pl1_w * BUDGET_WATT)
    cfg.pl2 = round(pl2_w * BUDGET_WATT)
    cfg.current = 0xFFFF
    cfg.temp = 0x3FF
    cfg.min_budget = 0x280
    cfg.max_budget = 0xFA00
    cfg.alert_level = 0x280
    cfg.pl1_alpha = Gain(0x8000, 11)
    cfg.pl2_alpha = Gain(0x8000, 9)
    cfg.pl2_lead = 3
    cfg.kp = [Gain(0x4000, 0), Gain(0x4000, 0), Gain(), Gain(0x8000, 2)]
    cfg.ki = [Gain(0x8000, 9), Gain(0x8000, 5), Gain(), Gain(0x8000, 6)]
    return cfg


class Plant:
    """Package power that follows the budget with a dead time, times an activity."""

    def __init__(self, bench: RuleBench, demand_w: float, activity: float = 1.0,
                 dead_time: int = PLANT_DEAD_TIME) -> None:
        self.bench = bench
        self.demand_w = demand_w
        self.activity = activity
        self.dead_time = dead_time

    def budget_in_force(self) -> float:
        """Budget of the pass started by the estimate dead_time intervals back, the maximum before."""
        index = len(self.bench.budgets) - self.dead_time
        if index < 0:
            return self.bench.inputs.cfg.max_budget / BUDGET_WATT
        return self.bench.budgets[index] / BUDGET_WATT

    def power_w(self, activity: float | None = None) -> float:
        activity = self.activity if activity is None else activity
        return activity * min(self.demand_w, self.budget_in_force())

    def drive(self, activity: float | None = None) -> float:
        watts = self.power_w(activity)
        self.bench.inputs.package_power = int(watts * WATT)
        return watts


async def enabled_bench(dut, cfg: Config, check_every: bool = True) -> RuleBench:
    bench = RuleBench(dut)
    await bench.start()
    bench.check_every = check_every
    bench.inputs.cfg = cfg
    bench.inputs.vinv = [0x4000] * DOMAINS
    await bench.idle(3)
    bench.inputs.enable = True
    await bench.idle(2)
    return bench


def average_w(bench: RuleBench, loop: int) -> float:
    return bench.model.acc[loop] / 2.0 ** 48


# =============================================================================
# Random interval stimulus
# =============================================================================


@cocotb.test()
async def random_intervals_bit_exact(dut):
    """Random configurations and interval-by-interval stimulus, every cycle against the model."""
    rng = random.Random(SEED * 41 + 7)
    bench = RuleBench(dut)
    await bench.start()
    bench.inputs.enable = True
    estimates = 0
    for index in range(1200):
        if index % 100 == 0:
            cfg = random_config(rng)
            cfg.pl2_lead = rng.randrange(0, 16)
            bench.inputs.cfg = cfg
            bench.inputs.floor_sum = rng.choice([0, rng.randrange(0, 0x3000), rng.randrange(0, 0x20000)])
        randomize_plant(bench, rng, rng.choice([1.0, 0.01, 1e-4, 0.0]))
        bench.inputs.vid_falling = rng.choice([0, 0, 1 << rng.randrange(DOMAINS), rng.randrange(1 << DOMAINS)])
        if rng.random() < 0.05:
            bench.inputs.alert = not bench.inputs.alert
        if rng.random() < 0.02:
            bench.inputs.enable = False
            await bench.idle(rng.randrange(1, 6))
            bench.inputs.enable = True
        if rng.random() < 0.03:
            bench.inputs.cfg.pl1 = rng.randrange(0, 0x10000)
            bench.inputs.cfg.pl2 = rng.randrange(0, 0x10000)
        await bench.tick(gap=rng.randrange(RUN_GAP, RUN_GAP + 8), tick=rng.random() < 0.85)
        estimates += 1
    reasons = sorted({p.reason for _, p in bench.passes})
    LOG.info("%d estimates, %d passes, reasons %s", estimates, len(bench.passes), reasons)
    assert len(bench.passes) > 900
    assert {REASON_PL1, REASON_PL2, REASON_CURRENT} <= set(reasons)
