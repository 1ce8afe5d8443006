# =============================================================================
# target3_tests.py : limiter and allocator RTL closed on the plants
# =============================================================================

from __future__ import annotations

import json
import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import bud_model
import plant
import scenario
from lim_chain_tests import pack_table
from lim_model import DOMAINS, REASON_NONE, Config, Gain, Inputs, LimModel
from lim_tests import pack_cfg, pack_estimate, pack_thermal
from scenario import BUDGET_LSB_W, LoopRun

SEED = int(os.environ.get("PMC_SEED", "1"))
POINTS = [float(p) for p in os.environ.get("TARGET3_POINTS", "5,10,25,50,75,100").split(",")]
RESULTS = Path(os.environ.get("TARGET3_RESULTS", "target3_results.json"))
INTERVAL = 256
PERIOD_PS = 2500
MASK16 = 0xFFFF


def register_config(pl1_w: float, pl2_w: float) -> Config:
    cfg = Config()
    cfg.pl1 = round(pl1_w / BUDGET_LSB_W)
    cfg.pl2 = round(pl2_w / BUDGET_LSB_W)
    cfg.current = MASK16
    cfg.temp = round(scenario.TEMP_LIMIT_C * 8)
    cfg.min_budget = round(scenario.MIN_BUDGET_W / BUDGET_LSB_W)
    cfg.alert_level = cfg.min_budget
    cfg.max_budget = round(plant.MAX_BUDGET_W / BUDGET_LSB_W)
    cfg.pl1_alpha, cfg.pl2_alpha = Gain(*scenario.PL1_ALPHA), Gain(*scenario.PL2_ALPHA)
    cfg.kp = [Gain(*scenario.PL1_KP), Gain(*scenario.PL2_KP), Gain(), Gain(*scenario.THERMAL_KP)]
    cfg.ki = [Gain(*scenario.PL1_KI), Gain(*scenario.PL2_KI), Gain(), Gain(*scenario.THERMAL_KI)]
    return cfg


def budget_table() -> list[bud_model.Entry]:
    return [bud_model.Entry(int(w), scenario.CAP, scenario.FLOOR) for w in scenario.WEIGHTS]


# ---- Bench -----------------------------------------------------------------------------


class LoopBench:
    """Drives the chain once per interval and steps the cycle models alongside."""

    def __init__(self, dut, run: LoopRun) -> None:
        self.dut = dut
        self.run = run
        self.lim = LimModel()
        self.bud = bud_model.BudModel(DOMAINS)
        self.demand = [int(v) for v in run.demand()]
        self.table = budget_table()
        self.li = Inputs()
        self.bi = bud_model.Inputs(table=self.table, demand=self.demand, hot=[False] * DOMAINS)
        self.cycle = 0
        self.averages_w = np.zeros(2)
        self.alphas = np.array([scenario.code_value(scenario.PL1_ALPHA), scenario.code_value(scenario.PL2_ALPHA)])
        self.budgets: list[int] = []
        self.reasons: list[int] = []

    async def start(self, cfg: Config) -> None:
        dut = self.dut
        self.li.cfg = cfg
        dut.rst_ni.value = 0
        self.drive()
        dut.thermal_i.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

        # budget table commit at a tick boundary, then enable
        self.bi.boundary = self.bi.tick = self.bi.commit = True
        await self.cycles(1)
        self.bi.boundary = self.bi.tick = self.bi.commit = False
        await self.cycles(2)
        assert self.bud.out.floor_sum == DOMAINS * scenario.FLOOR
        self.li.enable = True
        await self.cycles(4)

    def drive(self) -> None:
        dut, li, bi = self.dut, self.li, self.bi
        dut.enable_i.value = int(li.enable)
        dut.cfg_i.value = pack_cfg(li.cfg)
        dut.estimate_i.value = pack_estimate(li)
        dut.thermal_i.value = pack_thermal(li)
        dut.alert_i.value = 0
        dut.timebase_i.value = (int(bi.boundary) << 10) | (int(bi.tick) << 9)
        dut.demand_i.value = sum(v << (16 * d) for d, v in enumerate(bi.demand))
        dut.table_i.value = pack_table(bi.table)
        dut.commit_i.value = int(bi.commit)

    def step_models(self) -> None:
        lo = self.lim.out
        self.bi.enable = self.li.enable
        self.bi.start, self.bi.alert, self.bi.budget = lo.start, lo.alert, lo.budget
        self.li.floor_sum = self.bud.out.floor_sum
        self.lim.step(self.li)
        self.bud.step(self.bi)

    def idle(self) -> bool:
        lo, bo = self.lim.out, self.bud.out
        return (self.lim.run_age is None and self.bud.publish_in == 0 and not (lo.start or lo.alert_event
                or lo.floor_event or bo.valid or bo.drop or bo.done or bo.refused))

    async def cycles(self, count: int) -> None:
        """Hold the inputs for count cycles, then compare the chain with the models.

        The models stop stepping once both are idle with no pulse pending,
        because further cycles with unchanged inputs leave them unchanged.
        """
        self.drive()
        for index in range(count):
            self.step_models()
            if index >= 2 and self.idle():
                break
        # one timer instead of an edge trigger per cycle, landing on a falling edge
        await Timer(count * PERIOD_PS, unit="ps")
        self.cycle += count
        self.check()

    def check(self) -> None:
        dut, lo, bo = self.dut, self.lim.out, self.bud.out
        request = int(dut.budget_req_o.value)
        status = int(dut.status_o.value)
        grants = [(int(dut.grant_o.value) >> (16 * d)) & MASK16 for d in range(DOMAINS)]
        got = dict(request=request >> 3 & MASK16, reason=request & 7, pl1=status >> 34 & MASK16,
                   pl2=status >> 18 & MASK16, budget=int(dut.budget_o.value), grants=grants,
                   floor_sum=int(dut.floor_sum_o.value))
        want = dict(request=lo.budget, reason=lo.reason, pl1=lo.pl1_average, pl2=lo.pl2_average,
                    budget=bo.budget, grants=bo.grants, floor_sum=bo.floor_sum)
        assert got == want, f"cycle {self.cycle}: chain {got}, model {want}"
        assert sum(grants) <= got["budget"], f"cycle {self.cycle}: grants above the budget"

    async def interval(self) -> None:
        """One estimation interval: plant, estimate, tick pass, selection."""
        estimate = self.run.interval()
        if estimate is not None:
            codes = [min(int(p * 2.0 ** 40), (1 << 52) - 1) for p in estimate.domain_w]
            self.li.power = codes
            self.li.package_power = sum(codes)
            self.li.vinv = [int(v) for v in estimate.vinv]
            self.li.hottest = round(estimate.hottest_c * 8) & 0xFFF
            self.li.valid = self.li.tick = True
            await self.cycles(1)
            self.li.valid = self.li.tick = False
            await self.cycles(INTERVAL - 1)
            self.check_averages(self.li.package_power * 2.0 ** -40)
        else:
            await self.cycles(INTERVAL)
        # no pass has run before the first estimate, so nothing is bound yet
        budget_w = plant.MAX_BUDGET_W
        if estimate is not None or self.budgets:
            budget_w = self.bud.out.budget * BUDGET_LSB_W
        self.run.apply_grants(np.array(self.bud.out.grants), budget_w)
        if estimate is not None or self.budgets:
            cfg = self.li.cfg
            assert cfg.min_budget <= self.lim.out.budget <= cfg.max_budget, f"cycle {self.cycle}: budget out of range"
            self.budgets.append(self.lim.out.budget)
            self.reasons.append(self.lim.out.reason)

    def check_averages(self, power_w: float) -> None:
        """Published averages against float64 ones, which they may trail by one LSB."""
        self.averages_w += self.alphas * (power_w - self.averages_w)
        published = np.array([self.lim.out.pl1_average, self.lim.out.pl2_average]) * BUDGET_LSB_W
        lag = self.averages_w - published
        assert np.all(lag > -1e-6) and np.all(lag < BUDGET_LSB_W + 1e-6), \
            f"cycle {self.cycle}: averages {published}, float {self.averages_w}"

    def set_limits(self, pl1_w: float, pl2_w: float) -> None:
        cfg = self.li.cfg
        self.li.cfg = Config(**{**cfg.__dict__, "pl1": round(pl1_w / BUDGET_LSB_W),
                                "pl2": round(pl2_w / BUDGET_LSB_W)})


def save(name: str, record: dict) -> None:
    data = json.loads(RESULTS.read_text()) if RESULTS.is_file() else {}
    data[name] = record
    RESULTS.write_text(json.dumps(data, indent=1))


# ---- Held limits ------------------------------------------------------------------------


async def held_limit(dut, percent: float) -> scenario.Result:
    limit_w = scenario.limit_code(percent) * BUDGET_LSB_W
    run = LoopRun(SEED * 1000 + int(percent))
    bench = LoopBench(dut, run)
    await bench.start(register_config(limit_w, limit_w))
    for _ in range(scenario.SETTLE + scenario.MEASURE):
        await bench.interval()
    result = scenario.measure(percent, run.trace)
    dut._log.info("%s (engaged at interval %d, startup peak %+.1f %%, mean error %+.2f %%, "
                  "hottest %.1f C)", result.line(), result.engaged, result.startup_peak,
                  result.settled_mean, max(run.trace.hottest_c))
    save(f"held_{percent:g}", dict(result.__dict__, line=result.line(), met=result.met))

    # the loops must be the reason the power is held, not the plant
    assert any(r != REASON_NONE for r in bench.reasons[-scenario.MEASURE:])
    return result


@cocotb.test()
async def held_limits(dut):
    """Target 3 at each limit point, PL1 and PL2 held at the same value."""
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start())
    failures = []
    for percent in POINTS:
        result = await held_limit(dut, percent)
        if not result.met:
            failures.append(result.line())
    assert not failures, "target 3 missed: " + "; ".join(failures)


# ---- Tenfold steps ------------------------------------------------------------------------


def fastest_fall(short_start_w: float, floor_w: float, target_w: float) -> int:
    """Intervals the short-window average needs to reach target_w at the plant's lowest power."""
    keep = 1.0 - scenario.code_value(scenario.PL2_ALPHA)
    return int(np.ceil(np.log((target_w - floor_w) / (short_start_w - floor_w)) / np.log(keep)))


@cocotb.test()
async def tenfold_steps(dut):
    """Tenfold cut and raise of both limits in one write each, then settling at the new limit."""
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start())
    high, low = scenario.STEP_PERCENT
    run = LoopRun(SEED * 1000 + 77)
    bench = LoopBench(dut, run)
    high_w = scenario.limit_code(high) * BUDGET_LSB_W
    low_w = scenario.limit_code(low) * BUDGET_LSB_W
    await bench.start(register_config(high_w, high_w))
    for _ in range(scenario.STEP_LEAD):
        await bench.interval()

    lines, failures = [], []
    for percent, limit_w, old_w in ((low, low_w, high_w), (high, high_w, low_w)):
        step = len(run.trace.power_w)
        bench.set_limits(limit_w, limit_w)
        await bench.interval()
        first_request_w = bench.budgets[-1] * BUDGET_LSB_W
        for _ in range(scenario.STEP_HOLD - 1):
            await bench.interval()

        result = scenario.measure(percent, run.trace, start=step)
        line = (f"target3: tenfold step {old_w:g} W to {limit_w:g} W, first request {first_request_w:.2f} W, "
                f"PL1 settled error {result.settled_error:+.2f} %, PL2 settled overshoot "
                f"{result.settled_overshoot:.2f} %, transient {result.overshoot:.2f} % (make target3)")
        dut._log.info(line)
        lines.append(line)
        save(f"step_{old_w:g}_{limit_w:g}", dict(result.__dict__, line=line, met=result.settled,
                                                  first_request_w=first_request_w))
        if not result.settled:
            failures.append(line)

        # the first tick after the write already acts on the new limit
        if limit_w < old_w:
            assert first_request_w <= limit_w, line
            power = np.asarray(run.trace.power_w)
            short_window = plant.ewma(power, scenario.code_value(scenario.PL2_ALPHA))
            target = 1.02 * limit_w
            below = np.nonzero(short_window[step:] <= target)[0]
            assert below.size, f"short-window power never fell below {target:.2f} W"
            floor_w = float(power[step:].min())
            bound = fastest_fall(short_window[step - 1], floor_w, target)
            dut._log.info("short-window power below 1.02 x PL2 after %d intervals, %d at the "
                          "plant's lowest power", below[0], bound)
            assert below[0] <= bound + scenario.PIPELINE + 2, "short-window average held up after the cut"
        else:
            assert first_request_w >= 2.0 * old_w, line
    assert not failures, "tenfold step missed: " + "; ".join(failures)
