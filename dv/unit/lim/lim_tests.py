# =============================================================================
# lim_tests.py : limiter unit tests against the cycle model
# =============================================================================

from __future__ import annotations

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from loop_model import THERMAL_W_PER_C, ActivityPlant, FloatLimiter, LoopGains, ThermalPlant
from lim_model import (DOMAINS, REASON_ALERT, REASON_CURRENT, REASON_FLOOR, REASON_NONE,
                       REASON_PL1, REASON_PL2, REASON_THERMAL, Config, Gain, Inputs, LimModel)

SEED = int(os.environ.get("PMC_SEED", "1"))
RUN_GAP = 24  # cycles between estimates in the short tests


# ---- Packing ------------------------------------------------------------------


def pack(fields: list[tuple[int, int]]) -> int:
    """Fields most significant first, as (value, width)."""
    value = 0
    for field_value, width in fields:
        value = (value << width) | (field_value & ((1 << width) - 1))
    return value


def pack_array(values: list[int], width: int) -> int:
    return sum((v & ((1 << width) - 1)) << (width * d) for d, v in enumerate(values))


def pack_gain(gain: Gain) -> tuple[int, int]:
    return ((gain.shift << 16) | gain.frac, 21)


def pack_cfg(cfg: Config) -> int:
    fields = [(cfg.pl1, 16), (cfg.pl2, 16), (cfg.current, 16), (cfg.temp, 12), (cfg.alert_level, 16),
              (cfg.min_budget, 16), (cfg.max_budget, 16), pack_gain(cfg.pl1_alpha), pack_gain(cfg.pl2_alpha),
              (cfg.pl2_lead, 4)]
    for k in range(4):
        fields += [pack_gain(cfg.kp[k]), pack_gain(cfg.ki[k])]
    return pack(fields)


def pack_estimate(i: Inputs) -> int:
    return pack([(int(i.valid), 1), (int(i.tick), 1), (0, 8), (pack_array(i.power, 52), 52 * DOMAINS),
                 (0, 40 * DOMAINS), (pack_array(i.vinv, 16), 16 * DOMAINS), (i.package_power, 56)])


def pack_thermal(i: Inputs) -> int:
    return pack([(0, 1), (0, DOMAINS), (0, 12 * DOMAINS), (0, 12 * DOMAINS), (i.hottest, 12)])


# ---- Bench ----------------------------------------------------------------------


class Bench:
    def __init__(self, dut) -> None:
        self.dut = dut
        self.model = LimModel()
        self.inputs = Inputs()
        self.cycle = 0
        self.passes: list[tuple[int, object]] = []
        self.check_every = True

    async def start(self) -> None:
        cocotb.start_soon(Clock(self.dut.clk_i, 2500, unit="ps").start())
        await self.reset()

    async def reset(self, cycles: int = 3) -> None:
        self.dut.rst_ni.value = 0
        self.apply(self.inputs)
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()

    def apply(self, i: Inputs) -> None:
        dut = self.dut
        dut.enable_i.value = int(i.enable)
        dut.cfg_i.value = pack_cfg(i.cfg)
        dut.estimate_i.value = pack_estimate(i)
        dut.thermal_i.value = pack_thermal(i)
        dut.alert_i.value = int(i.alert)
        dut.floor_sum_i.value = i.floor_sum
        dut.vid_falling_i.value = i.vid_falling

    def read(self) -> dict:
        req = int(self.dut.budget_o.value)
        status = int(self.dut.status_o.value)
        return {
            "start": bool(req >> 20 & 1), "alert": bool(req >> 19 & 1), "budget": req >> 3 & 0xFFFF,
            "reason": req & 7,
            "floor_event": bool(status & 1), "alert_event": bool(status >> 1 & 1),
            "current": status >> 2 & 0xFFFF, "pl2_average": status >> 18 & 0xFFFF,
            "pl1_average": status >> 34 & 0xFFFF, "status_budget": status >> 50 & 0xFFFF,
            "alert_active": bool(status >> 66 & 1), "floor_bind": bool(status >> 67 & 1),
            "status_reason": status >> 68 & 7,
        }

    def check(self) -> None:
        got, exp = self.read(), self.model.out
        want = {
            "start": exp.start, "alert": exp.alert, "budget": exp.budget, "reason": exp.reason,
            "floor_event": exp.floor_event, "alert_event": exp.alert_event, "current": exp.current,
            "pl1_average": exp.pl1_average, "pl2_average": exp.pl2_average, "status_budget": exp.budget,
            "alert_active": exp.alert_active, "floor_bind": exp.floor_bind, "status_reason": exp.reason,
        }
        for key, value in want.items():
            assert got[key] == value, f"cycle {self.cycle}: {key} is {got[key]}, model {value}"
        if exp.start:
            self.passes.append((self.cycle, exp))

    async def cycle_with(self, i: Inputs) -> None:
        if self.check_every or self.model.out.start:
            self.check()
        self.apply(i)
        self.model.step(i)
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1

    def make(self, **changes) -> Inputs:
        values = dict(enable=self.inputs.enable, cfg=self.inputs.cfg, package_power=self.inputs.package_power,
                      power=self.inputs.power, vinv=self.inputs.vinv, hottest=self.inputs.hottest,
                      alert=self.inputs.alert, floor_sum=self.inputs.floor_sum, vid_falling=self.inputs.vid_falling)
        values.update(changes)
        return Inputs(**values)

    async def idle(self, cycles: int, **changes) -> None:
        for _ in range(cycles):
            await self.cycle_with(self.make(**changes))

    async def estimate(self, tick: bool, gap: int = RUN_GAP) -> None:
        await self.cycle_with(self.make(valid=True, tick=tick))
        await self.idle(gap - 1)

    def accumulators(self) -> list[int]:
        return [int(self.dut.u_pl1_average.acc_q.value), int(self.dut.u_pl2_average.acc_q.value)]


def random_gain(rng: random.Random, top: int = 0xFFFF) -> Gain:
    return Gain(rng.randrange(0, top + 1), rng.randrange(0, 12))


def random_config(rng: random.Random) -> Config:
    cfg = Config()
    cfg.pl1 = rng.randrange(0x0280, 0xFA01)
    cfg.pl2 = rng.randrange(0x0280, 0xFA01)
    cfg.current = rng.randrange(0, 0x10000)
    cfg.temp = rng.randrange(0x200, 0x400)
    cfg.alert_level = rng.randrange(0, 0x8000)
    cfg.min_budget = rng.randrange(0, 0x1000)
    cfg.max_budget = rng.choice([0xFA00, rng.randrange(0x1000, 0x10000)])
    cfg.pl1_alpha = Gain(rng.randrange(1, 0x10000), rng.randrange(0, 8))
    cfg.pl2_alpha = Gain(rng.randrange(1, 0x10000), rng.randrange(0, 4))
    cfg.kp = [random_gain(rng) for _ in range(4)]
    cfg.ki = [random_gain(rng) for _ in range(4)]
    return cfg


def randomize_plant(bench: Bench, rng: random.Random, scale: float = 1.0) -> None:
    bench.inputs.package_power = int(rng.randrange(0, 1 << 50) * scale)
    bench.inputs.power = [rng.randrange(0, 1 << 52) >> rng.randrange(0, 12) for _ in range(DOMAINS)]
    bench.inputs.vinv = [rng.randrange(0x3555, 0x8E39) for _ in range(DOMAINS)]
    bench.inputs.hottest = rng.randrange(0x100, 0x400)


# ---- Tests ------------------------------------------------------------------------


@cocotb.test()
async def averages_and_current(dut):
    """Both averages and the current, bit exact on every estimate."""
    rng = random.Random(SEED * 23 + 1)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    bench.inputs.cfg = random_config(rng)
    for index in range(120):
        if index % 20 == 0:
            bench.inputs.cfg = random_config(rng)
        randomize_plant(bench, rng, rng.choice([1.0, 1e-6, 0.0]))
        await bench.estimate(tick=False)
        assert bench.accumulators() == bench.model.acc
    assert not bench.passes


@cocotb.test()
async def longest_window_moves(dut):
    """At the smallest alpha, a one-LSB input still moves the accumulator every update."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    cfg = Config()
    cfg.pl1_alpha = Gain(1, 31)
    cfg.pl2_alpha = Gain(0xFFFF, 31)
    bench.inputs.cfg = cfg
    bench.inputs.package_power = 1
    previous = bench.accumulators()
    for _ in range(40):
        await bench.estimate(tick=False)
        now = bench.accumulators()
        assert all(n > p for n, p in zip(now, previous)), "accumulator did not move"
        assert now == bench.model.acc
        previous = now
    # falling toward a zero input moves it back down
    bench.inputs.package_power = 0
    for _ in range(10):
        await bench.estimate(tick=False)
        now = bench.accumulators()
        assert all(n < p for n, p in zip(now, previous))
        previous = now


@cocotb.test()
async def longest_window_against_float(dut):
    """The 60 s window at N = 256 and N = 65,536 against a float64 exponential average."""
    bench = Bench(dut)
    await bench.start()
    bench.check_every = False
    for interval in (256, 65536):
        await bench.reset()
        bench.inputs.enable = True
        alpha = interval / (400e6 * 60.0)
        shift = 0
        while alpha * 2 ** shift < 0.5:
            shift += 1
        frac = round(alpha * 2 ** (16 + shift))
        cfg = Config()
        cfg.pl1_alpha = Gain(frac, shift)
        cfg.pl2_alpha = Gain(0x8000, 0)
        bench.inputs.cfg = cfg
        exact_alpha = frac / 2 ** (16 + shift)
        bench.inputs.package_power = int(200.0 * 2 ** 40)
        updates = 1500
        for _ in range(updates):
            await bench.estimate(tick=False, gap=21)
        acc = bench.accumulators()[0]
        assert acc == bench.model.acc[0]
        reference = np.float64(bench.inputs.package_power * 2 ** 8) * (1.0 - (1.0 - exact_alpha) ** updates)
        error = abs(acc - reference) / reference
        dut._log.info("60 s window at N = %d: alpha %.3e, %d updates, relative error %.2e",
                      interval, exact_alpha, updates, error)
        assert error < 1e-6


@cocotb.test()
async def loops_and_select(dut):
    """PI loops, clamps, tracking and min-select over random ticks."""
    rng = random.Random(SEED * 29 + 3)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    for index in range(150):
        if index % 15 == 0:
            bench.inputs.cfg = random_config(rng)
            bench.inputs.floor_sum = rng.choice([0, rng.randrange(0, 0x3000), rng.randrange(0, 0x20000)])
        randomize_plant(bench, rng, rng.choice([1.0, 0.01, 1e-4]))
        await bench.estimate(tick=rng.random() < 0.7)
    reasons = {p.reason for _, p in bench.passes}
    dut._log.info("reasons seen: %s", sorted(reasons))
    assert len(bench.passes) > 80
    assert {REASON_PL1, REASON_PL2, REASON_CURRENT, REASON_THERMAL, REASON_FLOOR} & reasons


@cocotb.test()
async def tie_priority(dut):
    """Proposals tied at the lower clamp resolve toward the higher reason code."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    cfg = Config()
    cfg.min_budget = 0x0100
    cfg.pl1 = cfg.pl2 = 0
    cfg.current = 0
    cfg.temp = 0
    cfg.pl1_alpha = cfg.pl2_alpha = Gain(0xFFFF, 0)
    for k in range(4):
        cfg.kp[k] = Gain(0xFFFF, 0)
    bench.inputs.cfg = cfg
    bench.inputs.package_power = 0xFFFF << 33
    bench.inputs.vinv = [0x8000] * DOMAINS
    bench.inputs.power = [0xFFF << 40] * DOMAINS
    bench.inputs.hottest = 0x7FF
    for _ in range(4):
        await bench.estimate(tick=True)
    assert bench.passes[-1][1].reason == REASON_THERMAL
    assert bench.passes[-1][1].budget == cfg.min_budget
    bench.inputs.hottest = 0
    await bench.estimate(tick=True)
    assert bench.passes[-1][1].reason == REASON_CURRENT
    bench.inputs.power = [0] * DOMAINS
    await bench.estimate(tick=True)
    assert bench.passes[-1][1].reason == REASON_PL2
    # the bound power integrators sit at the minimum, so PL2 must be clearly below its limit to let go
    cfg.pl2 = 0xFFFF
    bench.inputs.package_power = 0x8000 << 33
    await bench.estimate(tick=True)
    assert bench.passes[-1][1].reason == REASON_PL1
    cfg.pl1 = 0xFFFF
    await bench.estimate(tick=True)
    assert bench.passes[-1][1].reason == REASON_NONE


@cocotb.test()
async def slow_loop_recovers(dut):
    """A loop below its own limit is not held down after another loop's event."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    cfg = Config()
    cfg.min_budget = 0x0280
    cfg.pl1 = 300 << 7
    cfg.current = 100 << 6
    cfg.pl1_alpha = Gain(1, 20)
    cfg.kp[0] = Gain(0xFFFF, 10)
    cfg.ki[0] = Gain(0x0100, 18)
    cfg.kp[2] = Gain(0xFFFF, 0)
    cfg.ki[2] = Gain(0xFFFF, 0)
    bench.inputs.cfg = cfg
    bench.inputs.package_power = 200 << 40
    bench.inputs.vinv = [0x4000] * DOMAINS
    bench.inputs.power = [(20 << 40)] * DOMAINS
    for _ in range(6):
        await bench.estimate(tick=True)
    # current event pulls the budget down
    bench.inputs.power = [(30 << 40)] * DOMAINS
    for _ in range(6):
        await bench.estimate(tick=True)
    low = bench.passes[-1][1]
    assert low.reason == REASON_CURRENT
    # current recovers, PL1 is below its limit and does not hold the budget
    bench.inputs.power = [(5 << 40)] * DOMAINS
    for _ in range(4):
        await bench.estimate(tick=True)
    assert bench.passes[-1][1].reason == REASON_NONE, bench.passes[-1][1]


@cocotb.test()
async def tenfold_steps(dut):
    """Tenfold limit steps in one write, up and down, with a plant that follows the budget."""
    bench = Bench(dut)
    await bench.start()
    bench.check_every = False
    bench.inputs.enable = True
    cfg = Config()
    cfg.min_budget = 0x0100
    cfg.pl1 = 40 << 7
    cfg.pl1_alpha = Gain(0x2000, 0)
    cfg.pl2_alpha = Gain(0x8000, 0)
    cfg.kp[0] = Gain(0x4000, 10)
    cfg.ki[0] = Gain(0x8000, 11)
    bench.inputs.cfg = cfg
    activity = 1.3
    settled = {}
    for limit_w in (40, 400, 40, 4):
        cfg.pl1 = limit_w << 7
        for _ in range(120):
            budget_w = bench.model.out.budget / 128.0
            bench.inputs.package_power = int(min(budget_w, 480.0) * activity * 2 ** 40)
            await bench.estimate(tick=True)
        average_w = bench.model.out.pl1_average / 128.0
        settled[limit_w] = average_w
        dut._log.info("PL1 %d W: average %.3f W", limit_w, average_w)
        assert abs(average_w - limit_w) <= 0.01 * limit_w + 2 / 128.0


@cocotb.test()
async def alert_timing_and_clamp(dut):
    """Alert edges at every phase of a tick run, the clamp while high, and release."""
    rng = random.Random(SEED * 31 + 9)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    cfg = random_config(rng)
    cfg.alert_level = 0x1800
    bench.inputs.cfg = cfg
    for phase in range(0, 24):
        randomize_plant(bench, rng)
        await bench.cycle_with(bench.make(valid=True, tick=True))
        await bench.idle(phase)
        bench.inputs.alert = True
        await bench.idle(3)
        edge_pass = [p for c, p in bench.passes if c == bench.cycle - 1 + 0]
        await bench.idle(max(0, RUN_GAP - phase - 4))
        bench.inputs.alert = False
        await bench.idle(6)
        del edge_pass
    alert_passes = [p for _, p in bench.passes if p.alert]
    assert len(alert_passes) >= 20
    # alert held high through ticks
    bench.inputs.alert = True
    for _ in range(4):
        await bench.estimate(tick=True)
    assert all(p.budget <= max(cfg.alert_level, cfg.min_budget) for _, p in bench.passes[-3:])
    bench.inputs.alert = False
    await bench.idle(5)


@cocotb.test()
async def alert_with_tick_issue(dut):
    """An alert edge in any cycle around the tick issue gives an alert pass, also in the issue cycle itself."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    cfg = Config()
    cfg.min_budget = 0x0280
    cfg.alert_level = 0x2000
    bench.inputs.cfg = cfg
    bench.inputs.package_power = 300 << 40
    for _ in range(4):
        await bench.estimate(tick=True)
    coincident = 0
    for offset in range(12, 24):
        first = len(bench.passes)
        await bench.cycle_with(bench.make(valid=True, tick=True))
        await bench.idle(offset)
        bench.inputs.alert = True
        await bench.idle(RUN_GAP)
        bench.inputs.alert = False
        await bench.idle(4)
        passes = [p for _, p in bench.passes[first:]]
        alert_passes = [p for p in passes if p.alert]
        assert len(alert_passes) == 1, f"offset {offset}: passes {passes}"
        assert alert_passes[0].budget <= cfg.alert_level, f"offset {offset}: {alert_passes[0]}"
        if len(passes) == 1:
            # the open loops' tick result is clamped to the alert level
            coincident += 1
            assert passes[0].reason == REASON_ALERT and passes[0].budget == cfg.alert_level, passes[0]
    dut._log.info("%d of 12 alert offsets landed on the tick issue", coincident)
    assert coincident == 1


@cocotb.test()
async def alert_pin_latency(dut):
    """budget_o.start of the alert pass two cycles after the pin is sampled high."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    bench.inputs.cfg = Config()
    await bench.idle(5)
    sampled = bench.cycle  # the pin is high at the rising edge that ends this cycle
    await bench.cycle_with(bench.make(alert=True))
    bench.inputs.alert = True
    await bench.idle(5)
    starts = [c for c, p in bench.passes if p.alert]
    assert starts and starts[0] - (sampled + 1) == 2, (starts, sampled)


@cocotb.test()
async def enable_and_reset(dut):
    """Enable dropped and reset asserted in mid-run, with the first cycle after each."""
    rng = random.Random(SEED * 37 + 5)
    bench = Bench(dut)
    await bench.start()
    for round_index in range(30):
        bench.inputs.enable = True
        bench.inputs.cfg = random_config(rng)
        randomize_plant(bench, rng)
        await bench.cycle_with(bench.make(valid=True, tick=True))
        await bench.idle(rng.randrange(0, 22))
        if round_index % 2:
            bench.inputs.enable = False
            await bench.idle(rng.randrange(1, 4))
        else:
            await bench.reset(rng.randrange(1, 3))
        bench.inputs.enable = True
        await bench.cycle_with(bench.make(valid=True, tick=True, alert=rng.random() < 0.5))
        await bench.idle(RUN_GAP)
        bench.inputs.alert = False
        await bench.idle(4)


@cocotb.test()
async def alert_before_first_pass(dut):
    """An alert before any pass clamps from the maximum budget, also after enable was low."""
    bench = Bench(dut)
    await bench.start()
    cfg = Config()
    cfg.alert_level = 0x3000
    cfg.max_budget = 0xC000
    bench.inputs.cfg = cfg
    for round_index in range(2):
        bench.inputs.enable = True
        await bench.idle(4)
        bench.inputs.alert = True
        await bench.idle(4)
        alert_pass = bench.passes[-1][1]
        assert alert_pass.alert and alert_pass.budget == cfg.alert_level, alert_pass
        assert alert_pass.reason == REASON_ALERT
        bench.inputs.alert = False
        await bench.idle(4)
        if round_index == 0:
            # a pass from an estimate, then enable low clears the history again
            bench.inputs.package_power = 100 << 40
            await bench.estimate(tick=True)
            bench.inputs.enable = False
            await bench.idle(3)


@cocotb.test()
async def forecast_and_bind(dut):
    """An open PL2 loop binds at its limit once the forecast crosses, before its average does."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    cfg = Config()
    cfg.min_budget = 0x0280
    cfg.pl1 = 0xFA00
    cfg.pl2 = 100 << 7
    cfg.pl2_alpha = Gain(0x8000, 5)
    cfg.pl2_lead = 6
    cfg.kp[1] = Gain(0x0100, 0)
    cfg.ki[1] = Gain(0x0100, 4)
    bench.inputs.cfg = cfg
    bench.inputs.package_power = 400 << 40
    bound = None
    for index in range(40):
        await bench.estimate(tick=True)
        last = bench.passes[-1][1]
        if last.reason == REASON_PL2 and bound is None:
            bound = index
            assert last.pl2_average < cfg.pl2, "the forecast did not lead the average"
            assert last.budget <= cfg.pl2, f"bound budget {last.budget:#x} above the limit"
    assert bound is not None, "PL2 never bound"
    # the D = 0 forecast is the average itself, and the loop is now regulating, so no second bind
    cfg.pl2_lead = 0
    for _ in range(10):
        await bench.estimate(tick=True)
    dut._log.info("PL2 bound on tick %d", bound)


@cocotb.test()
async def current_hold(dut):
    """The current loop stops integrating down while its own VID decrease is in flight."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    cfg = Config()
    cfg.min_budget = 0x0280
    cfg.current = 100 << 6
    cfg.kp[2] = Gain(0x1000, 0)
    cfg.ki[2] = Gain(0x4000, 0)
    bench.inputs.cfg = cfg
    bench.inputs.package_power = 200 << 40
    bench.inputs.vinv = [0x4000] * DOMAINS
    bench.inputs.power = [(15 << 40)] * DOMAINS
    for _ in range(3):
        await bench.estimate(tick=True)
    assert bench.passes[-1][1].reason == REASON_CURRENT
    falling = []
    for vid_falling in (0x001, 0x100, 0x000):
        bench.inputs.vid_falling = vid_falling
        budgets = []
        for _ in range(3):
            await bench.estimate(tick=True)
            budgets.append(bench.passes[-1][1].budget)
        falling.append(budgets)
    dut._log.info("budgets with a decrease in flight %s, after %s", falling[:2], falling[2])
    # held integrator with a constant error: the budget stays put, then falls again
    assert falling[0][1] == falling[0][2] and falling[1][0] == falling[1][2], falling
    assert falling[2][2] < falling[2][0], falling


@cocotb.test()
async def current_hold_through_alert(dut):
    """A decrease the current loop started stays held after an alert pass has taken over the reason."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    cfg = Config()
    cfg.min_budget = 0x0280
    cfg.alert_level = 0x0400
    cfg.current = 100 << 6
    cfg.kp[2] = Gain(0x1000, 0)
    cfg.ki[2] = Gain(0x4000, 0)
    bench.inputs.cfg = cfg
    bench.inputs.package_power = 200 << 40
    bench.inputs.vinv = [0x4000] * DOMAINS
    bench.inputs.power = [(15 << 40)] * DOMAINS
    for _ in range(3):
        await bench.estimate(tick=True)
    bound = bench.passes[-1][1]
    assert bound.reason == REASON_CURRENT, bound

    # alert pulse between two estimates, then a decrease in flight
    bench.inputs.alert = True
    await bench.idle(4)
    bench.inputs.alert = False
    await bench.idle(4)
    assert bench.passes[-1][1].alert and bench.passes[-1][1].reason == REASON_ALERT, bench.passes[-1][1]
    bench.inputs.vid_falling = 0x010
    held = []
    for _ in range(3):
        await bench.estimate(tick=True)
        held.append(bench.passes[-1][1].budget)
    dut._log.info("budget 0x%X before the alert, 0x%X after it with a decrease in flight", bound.budget, held[-1])
    assert held == [bound.budget] * 3, (hex(bound.budget), [hex(b) for b in held])

    # enable low forgets the cause, so the first tick after it integrates, and the ones after it hold again
    bench.inputs.enable = False
    await bench.idle(3)
    bench.inputs.enable = True
    budgets = []
    for _ in range(3):
        await bench.estimate(tick=True)
        budgets.append(bench.passes[-1][1].budget)
    assert budgets[0] < cfg.max_budget - (50 << 7) and budgets[1:] == [budgets[0]] * 2, [hex(b) for b in budgets]


@cocotb.test()
async def float_model_agreement(dut):
    """Closed loop on the activity and thermal plants, the RTL against the float64 loops."""
    bench = Bench(dut)
    await bench.start()
    bench.check_every = False
    bench.inputs.enable = True
    cfg = Config()
    cfg.pl1, cfg.pl2, cfg.temp = 150 << 7, 190 << 7, 62 << 3
    cfg.current = 0xFFFF
    cfg.pl1_alpha, cfg.pl2_alpha = Gain(0x8000, 5), Gain(0x8000, 2)
    # power gains of 1024 W per W per unit, shifted by ten to 0.25 W per W and below
    cfg.kp[0], cfg.ki[0] = Gain(0x4000, 10), Gain(0x8000, 14)
    cfg.kp[1], cfg.ki[1] = Gain(0x4000, 10), Gain(0x8000, 13)
    cfg.kp[3], cfg.ki[3] = Gain(0x2000, 0), Gain(0x8000, 5)
    bench.inputs.cfg = cfg
    gains = [LoopGains(0.25, 2.0 ** -5), LoopGains(0.25, 2.0 ** -4), LoopGains(0.0, 0.0),
             LoopGains(0.125, 2.0 ** -6)]
    floating = FloatLimiter((2.0 ** -6, 2.0 ** -3), gains, min_w=cfg.min_budget / 128.0)
    rng = np.random.default_rng(SEED)
    plant = ActivityPlant(rng, 0.7)
    thermal = ThermalPlant(50.0, 0.15, 40.0)
    temperature = thermal.ambient
    worst_budget = worst_average = 0.0
    for interval in range(600):
        if interval == 300:
            plant.base_activity = 1.2
        budget_w = bench.model.out.budget / 128.0
        power_w = plant.power(budget_w)
        bench.inputs.package_power = int(power_w * 2 ** 40)
        bench.inputs.hottest = int(temperature * 8) & 0xFFF
        averages = floating.average_power(power_w)
        errors = [cfg.pl1 / 128.0 - averages[0], cfg.pl2 / 128.0 - averages[1], 0.0,
                  THERMAL_W_PER_C * (cfg.temp / 8.0 - (bench.inputs.hottest / 8.0))]
        expected_w = floating.tick(np.array(errors), limits_w=(cfg.pl1 / 128.0, cfg.pl2 / 128.0))
        await bench.estimate(tick=True)
        temperature = thermal.step(power_w)
        got_w = bench.model.out.budget / 128.0
        assert bench.read()["budget"] == bench.model.out.budget
        worst_budget = max(worst_budget, abs(got_w - expected_w))
        worst_average = max(worst_average, abs(bench.model.out.pl1_average / 128.0 - averages[0]))
        assert abs(got_w - expected_w) <= 0.25 + 0.002 * expected_w, (interval, got_w, expected_w)
    reasons = {p.reason for _, p in bench.passes}
    dut._log.info("float model: worst budget difference %.4f W, worst PL1 average difference %.4f W, "
                  "reasons %s", worst_budget, worst_average, sorted(reasons))
    assert {REASON_PL1, REASON_THERMAL} <= reasons or {REASON_PL2, REASON_THERMAL} <= reasons
