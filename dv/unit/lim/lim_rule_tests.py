# =============================================================================
# lim_rule_tests.py : limit loop rule tests against the cycle model
# =============================================================================

from __future__ import annotations

import logging
import os
import random
from dataclasses import astuple

import cocotb

from lim_model import (DOMAINS, FINE_POWER, REASON_CURRENT, REASON_NONE, REASON_PL1, REASON_PL2,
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


# =============================================================================
# PL2 forecast binding
# =============================================================================

PL2_LIMIT_W = 120.0
PL1_OPEN_W = 400.0
DEMAND_W = 400.0


def first_crossing(bench: RuleBench, cfg: Config) -> bool:
    return bench.forecast > cfg.pl2 << FINE_POWER


async def engage(bench: RuleBench, plant: Plant, label: str, limit_ticks: int = 2000) -> int:
    """Ticks until the forecast first crosses the PL2 limit; checks that tick binds."""
    cfg = bench.inputs.cfg
    for count in range(limit_ticks):
        plant.drive()
        result = await bench.tick()
        if first_crossing(bench, cfg):
            average = bench.model.acc[1] >> 31
            LOG.info("%s: forecast crossed %.1f W after %d ticks with the PL2 average at %.3f W, budget %.3f W, "
                     "reason %d", label, cfg.pl2 / BUDGET_WATT, count + 1, average / 2.0 ** 17,
                     result.budget / BUDGET_WATT, result.reason)
            assert result.reason == REASON_PL2, f"{label}: reason {result.reason} on the crossing tick"
            assert result.budget <= cfg.pl2, f"{label}: budget 0x{result.budget:X} above the PL2 limit on the crossing"
            assert average <= cfg.pl2 << FINE_POWER, f"{label}: the average was already above the limit"
            return count + 1
        assert result.budget == max(cfg.max_budget, cfg.min_budget) and result.reason == REASON_NONE, \
            f"{label}: budget 0x{result.budget:X} reason {result.reason} before the forecast crossed"
    raise AssertionError(f"{label}: the forecast never crossed the limit")


async def overshoot_after(bench: RuleBench, plant: Plant, ticks: int, label: str) -> float:
    """Highest PL2 average over the following ticks, relative to the limit."""
    limit = bench.inputs.cfg.pl2 / BUDGET_WATT
    peak = 0.0
    for _ in range(ticks):
        plant.drive()
        await bench.tick()
        peak = max(peak, average_w(bench, 1))
    overshoot = peak / limit - 1.0
    LOG.info("%s: PL2 average peak %.4f W, overshoot %.3f %% (target 3: at most 2 %%)", label, peak, 100 * overshoot)
    return overshoot


@cocotb.test()
async def forecast_binds_at_enable(dut):
    """First engagement after enable: the PL2 loop binds when the forecast crosses, overshoot within target 3."""
    cfg = loop_settings(PL1_OPEN_W, PL2_LIMIT_W)
    bench = await enabled_bench(dut, cfg, check_every=False)
    plant = Plant(bench, DEMAND_W)
    await engage(bench, plant, "enable")
    overshoot = await overshoot_after(bench, plant, 600, "enable")
    assert overshoot <= TARGET3_OVERSHOOT, f"PL2 overshoot {100 * overshoot:.3f} % after enable"


async def after_low_phase(dut, activity: float, low_ticks: int, label: str) -> None:
    cfg = loop_settings(PL1_OPEN_W, PL2_LIMIT_W)
    bench = await enabled_bench(dut, cfg, check_every=False)
    plant = Plant(bench, DEMAND_W)
    await engage(bench, plant, f"{label}, first engagement")
    for _ in range(200):
        plant.drive()
        await bench.tick()

    # low phase: the loops open again and the budget returns to the maximum
    top = max(cfg.max_budget, cfg.min_budget)
    opened = None
    for count in range(low_ticks):
        plant.drive(activity)
        result = await bench.tick()
        if opened is None and result.budget == top:
            opened = count + 1
    LOG.info("%s: low phase at activity %.2f, budget back at the maximum after %s ticks, PL2 average %.3f W",
             label, activity, opened, average_w(bench, 1))
    assert opened is not None and bench.model.out.budget == top and bench.model.out.reason == REASON_NONE, \
        f"{label}: budget 0x{bench.model.out.budget:X} reason {bench.model.out.reason} after the low phase"

    # burst at full demand
    await engage(bench, plant, f"{label}, burst")
    overshoot = await overshoot_after(bench, plant, 400, f"{label}, burst")
    assert overshoot <= TARGET3_OVERSHOOT, f"{label}: PL2 overshoot {100 * overshoot:.3f} % after the burst"


@cocotb.test()
async def forecast_binds_after_idle(dut):
    """A burst after idle: the loops reopen during idle and the forecast binds the burst."""
    await after_low_phase(dut, 0.0, 300, "after idle")


@cocotb.test()
async def forecast_binds_on_burst(dut):
    """A burst from light load below the limit binds on the forecast, overshoot within target 3."""
    await after_low_phase(dut, 0.2, 400, "burst from light load")


# =============================================================================
# No ratchet with PL1 = PL2
# =============================================================================

RATCHET_LIMIT_W = 100.0
RATCHET_TICKS = 24_000            # six PL1 windows
RATCHET_GAP = 22


@cocotb.test()
async def no_ratchet_alternating_power(dut):
    """PL1 = PL2 and interval power alternating 1.2 and 0.8 times its mean: the long window settles at its limit.

    With the plant's odd dead time, the budget stays within 10 % of the limit.
    """
    cfg = loop_settings(RATCHET_LIMIT_W, RATCHET_LIMIT_W)
    bench = await enabled_bench(dut, cfg, check_every=False)
    plant = Plant(bench, 1000.0)
    powers = []
    for index in range(RATCHET_TICKS):
        powers.append(plant.drive(1.2 if index % 2 else 0.8))
        await bench.tick(gap=RATCHET_GAP)

    window = 4096
    mean = sum(powers[-window:]) / window
    long_average = average_w(bench, 0)
    short_average = average_w(bench, 1)
    budgets = [b / BUDGET_WATT for b in bench.budgets[-window:]]
    LOG.info("after %d ticks: PL1 average %.3f W (%.2f %%), PL2 average %.3f W, mean power of the last %d "
             "intervals %.3f W (%.3f %%), budget from %.2f to %.2f W", RATCHET_TICKS, long_average,
             100 * (long_average / RATCHET_LIMIT_W - 1), short_average, window, mean,
             100 * (mean / RATCHET_LIMIT_W - 1), min(budgets), max(budgets))
    assert abs(mean / RATCHET_LIMIT_W - 1) <= 0.005, f"mean power {mean:.3f} W is not at the limit"
    assert abs(long_average / RATCHET_LIMIT_W - 1) <= 0.01, f"PL1 average {long_average:.3f} W is not at the limit"
    assert min(budgets) >= 0.9 * RATCHET_LIMIT_W and max(budgets) <= 1.1 * RATCHET_LIMIT_W, \
        f"budget swings from {min(budgets):.2f} to {max(budgets):.2f} W"


# =============================================================================
# Loops far below their limits
# =============================================================================


def set_current(bench: RuleBench, amperes: float) -> None:
    """Domain 0 draws the given current at 1 V, the other domains nothing."""
    bench.inputs.power = [int(amperes * WATT)] + [0] * (DOMAINS - 1)
    bench.inputs.vinv = [0x4000] * DOMAINS


@cocotb.test()
async def far_below_reaches_maximum(dut):
    """Power loops far below their limits let the budget rise to the maximum after a current event."""
    cfg = loop_settings(300.0, 400.0)
    cfg.current = 100 << 6
    cfg.kp[2] = Gain(0x4000, 0)
    cfg.ki[2] = Gain(0x4000, 0)
    bench = await enabled_bench(dut, cfg)
    bench.inputs.package_power = 40 * WATT
    top = cfg.max_budget
    set_current(bench, 50.0)
    for _ in range(20):
        result = await bench.tick()
    assert result.budget == top and result.reason == REASON_NONE, f"budget 0x{result.budget:X} at light load"

    # current event pulls the budget down
    set_current(bench, 160.0)
    for _ in range(12):
        result = await bench.tick()
    low = result.budget
    assert result.reason == REASON_CURRENT and low < top // 2, f"current event: budget 0x{low:X} reason {result.reason}"

    # the event ends and the budget rises to the maximum, never held by a power loop
    set_current(bench, 50.0)
    reasons = []
    for _ in range(40):
        result = await bench.tick()
        reasons.append(result.reason)
    LOG.info("budget 0x%X during the current event, 0x%X after it, reasons %s", low, result.budget, reasons)
    assert result.budget == top and result.reason == REASON_NONE, f"budget 0x{result.budget:X} after the event"
    assert REASON_PL1 not in reasons and REASON_PL2 not in reasons, f"a power loop far below its limit bound: {reasons}"


# =============================================================================
# Current loop hold during VID decreases
# =============================================================================


@cocotb.test()
async def current_hold_while_falling(dut):
    """The current loop holds its integral while a decrease is in flight under a current limit, and releases."""
    cfg = loop_settings(450.0, 480.0)
    cfg.current = 100 << 6
    cfg.kp[2] = Gain(0x4000, 0)
    cfg.ki[2] = Gain(0x4000, 3)
    bench = await enabled_bench(dut, cfg)
    assert hasattr(dut, "vid_falling_i"), "pmc_lim has no vid_falling_i port"
    bench.inputs.package_power = 40 * WATT
    set_current(bench, 120.0)

    async def run(count: int, falling: int, falling_between: int | None = None) -> list[int]:
        budgets = []
        between = falling if falling_between is None else falling_between
        for _ in range(count):
            await bench.cycle_with(bench.make(valid=True, tick=True, vid_falling=falling))
            await bench.idle(RUN_GAP - 1, vid_falling=between)
            budgets.append(bench.model.out.budget)
            assert bench.model.out.reason == REASON_CURRENT, f"reason {bench.model.out.reason} under the current limit"
        return budgets

    falling_down = await run(6, 0)
    held = await run(6, 1 << 4)
    released = await run(4, 0)
    between_only = await run(4, 0, 1 << 2)
    edge_only = await run(4, 1 << 8, 0)
    LOG.info("budgets: integrating %s, held %s, released %s, bit high between estimates %s, "
             "high in the estimate cycle only %s", *[[hex(b) for b in x] for x in
                                                       (falling_down, held, released, between_only, edge_only)])
    assert all(b < a for a, b in zip(falling_down, falling_down[1:])), "budget not integrating down"
    assert len(set(held[1:])) == 1, f"budget moved while a decrease was in flight: {held}"
    assert all(b < a for a, b in zip([held[-1]] + released, released)), "budget not integrating after the release"
    assert all(b < a for a, b in zip(between_only, between_only[1:])), "a bit outside the estimate cycle held the loop"
    assert len(set(edge_only[1:])) == 1, f"a bit in the estimate cycle did not hold the loop: {edge_only}"

    # upward integration is not held
    set_current(bench, 80.0)
    rising = []
    for _ in range(5):
        await bench.cycle_with(bench.make(valid=True, tick=True, vid_falling=(1 << DOMAINS) - 1))
        await bench.idle(RUN_GAP - 1)
        rising.append(bench.model.out.budget)
    assert all(b > a for a, b in zip(rising, rising[1:])) or rising[-1] == cfg.max_budget, \
        f"budget not rising below the current limit with decreases in flight: {rising}"

    # a decrease in flight while another loop binds does not hold the current loop
    bench.inputs.cfg.pl1 = 20 << 7
    set_current(bench, 120.0)
    for _ in range(6):
        await bench.cycle_with(bench.make(valid=True, tick=True, vid_falling=1))
        await bench.idle(RUN_GAP - 1)


# =============================================================================
# Tenfold steps and arithmetic range
# =============================================================================


@cocotb.test()
async def tenfold_steps_one_write(dut):
    """PL1 = PL2 stepped tenfold in one write, up and down: no windup, and the PL2 average settles at the limit."""
    cfg = loop_settings(30.0, 30.0)
    bench = await enabled_bench(dut, cfg, check_every=False)
    plant = Plant(bench, DEMAND_W)
    for phase, (limit_w, ticks) in enumerate(((30.0, 1000), (300.0, 3000), (30.0, 9000))):
        cfg.pl1 = cfg.pl2 = round(limit_w * BUDGET_WATT)
        budgets = []
        peak = 0.0
        for _ in range(ticks):
            plant.drive()
            result = await bench.tick()
            budgets.append(result.budget)
            peak = max(peak, average_w(bench, 1))
            assert cfg.min_budget <= result.budget <= cfg.max_budget, f"budget 0x{result.budget:X} outside the bounds"
        # the long window needs its own time constant to come down after the step down
        loop = 0 if phase == 2 else 1
        settled = average_w(bench, loop)
        LOG.info("PL1 = PL2 = %.0f W: first budget %.3f W, last %.3f W, PL%d average %.3f W (%.3f %%), "
                 "PL2 peak %.3f W", limit_w, budgets[0] / BUDGET_WATT, budgets[-1] / BUDGET_WATT, loop + 1, settled,
                 100 * (settled / limit_w - 1), peak)
        assert abs(settled / limit_w - 1) <= 0.01, f"PL{loop + 1} average {settled:.3f} W not settled at {limit_w} W"
        if phase == 1:
            assert max(budgets[:5]) == cfg.max_budget, "budget did not open after the step up"
            assert peak <= limit_w * (1 + TARGET3_OVERSHOOT), f"PL2 peak {peak:.3f} W after the step up"
        if phase == 2:
            assert budgets[0] <= cfg.pl2, f"first budget {budgets[0] / BUDGET_WATT:.3f} W after the step down"

    # arithmetic range: extreme limits, gains and powers, every cycle against the model
    bench.check_every = True
    rng = random.Random(SEED * 43 + 11)
    extreme = loop_settings(0.0, 0.0)
    extreme.kp = [Gain(0xFFFF, 0) for _ in range(4)]
    extreme.ki = [Gain(0xFFFF, 0) for _ in range(4)]
    extreme.pl1_alpha = Gain(0xFFFF, 0)
    extreme.pl2_alpha = Gain(0xFFFF, 0)
    extreme.pl2_lead = 15
    bench.inputs.cfg = extreme
    for index in range(60):
        extreme.pl1 = extreme.pl2 = rng.choice([0, 1, 0x0CCC, 0x7FFF, 0xFFFF])
        extreme.current = rng.choice([0, 0xFFFF])
        extreme.temp = rng.choice([0x7FF, 0x800])
        extreme.max_budget = rng.choice([0xFFFF, 0xFA00, 0x0100])
        extreme.min_budget = rng.choice([0, 0x280, 0xFFFF])
        bench.inputs.package_power = rng.choice([0, 1, (1 << 56) - 1, 500 * WATT])
        bench.inputs.power = [rng.choice([0, (1 << 52) - 1]) for _ in range(DOMAINS)]
        bench.inputs.vinv = [rng.choice([0, 0xFFFF]) for _ in range(DOMAINS)]
        bench.inputs.hottest = rng.choice([0x7FF, 0x800, 0])
        bench.inputs.floor_sum = rng.choice([0, 0xFFFFF])
        await bench.tick()


# =============================================================================
# Longest time constant
# =============================================================================


@cocotb.test()
async def longest_window_near_zero_power(dut):
    """The smallest alpha of both averages fed one LSB of power still moves every update, with the forecast."""
    cfg = loop_settings(0.0, 0.0)
    cfg.pl1_alpha = Gain(1, 31)
    cfg.pl2_alpha = Gain(1, 31)
    cfg.pl2_lead = 15
    bench = await enabled_bench(dut, cfg)
    for power in (1, 1 << 23, 0):
        bench.inputs.package_power = power
        previous = bench.accumulators()
        for _ in range(30):
            await bench.tick()
            now = bench.accumulators()
            assert now == bench.model.acc, f"accumulators {now}, model {bench.model.acc}"
            moved = [n > p for n, p in zip(now, previous)] if power else [n < p for n, p in zip(now, previous)]
            assert all(moved) or (not power and not any(previous)), \
                f"power {power}: accumulators {previous} to {now} did not move"
            previous = now
        LOG.info("power 0x%X: accumulators %s after 30 updates", power, previous)
