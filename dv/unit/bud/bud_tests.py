# =============================================================================
# bud_tests.py : allocator unit tests against the cycle model
# =============================================================================

from __future__ import annotations

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from bud_model import PASS_CYCLES, BudModel, Entry, Inputs

SEED = int(os.environ.get("PMC_SEED", "1"))


# ---- Packing ------------------------------------------------------------------


def pack_table(table: list[Entry]) -> int:
    value = 0
    for d, e in enumerate(table):
        value |= ((e.weight << 32) | (e.cap << 16) | e.floor) << (48 * d)
    return value


def pack_list(values: list[int], width: int) -> int:
    return sum((v & ((1 << width) - 1)) << (width * d) for d, v in enumerate(values))


def unpack_list(value: int, width: int, count: int) -> list[int]:
    return [(value >> (width * d)) & ((1 << width) - 1) for d in range(count)]


# ---- Bench ----------------------------------------------------------------------


class Bench:
    def __init__(self, dut) -> None:
        self.dut = dut
        self.domains = int(dut.NumDomains.value)
        self.model = BudModel(self.domains)
        self.inputs = Inputs(hot=[False] * self.domains, demand=[0xFFFF] * self.domains,
                             table=[Entry() for _ in range(self.domains)])
        self.cycle = 0
        self.published: list[tuple[int, int, list[int]]] = []
        self.drops = 0
        self.alerts = 0
        self.checked = 0

    async def start(self) -> None:
        cocotb.start_soon(Clock(self.dut.clk_i, 2500, unit="ps").start())
        await self.reset()

    async def reset(self, cycles: int = 3) -> None:
        self.dut.rst_ni.value = 0
        self.apply(Inputs(hot=self.inputs.hot, demand=self.inputs.demand, table=self.inputs.table))
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()

    def apply(self, i: Inputs) -> None:
        dut = self.dut
        dut.enable_i.value = int(i.enable)
        dut.timebase_i.value = (int(i.boundary) << 10) | (int(i.tick) << 9)
        dut.budget_i.value = (int(i.start) << 20) | (int(i.alert) << 19) | ((i.budget & 0xFFFF) << 3)
        dut.hot_i.value = pack_list([int(h) for h in i.hot], 1)
        dut.demand_i.value = pack_list(i.demand, 16)
        dut.table_i.value = pack_table(i.table)
        dut.commit_i.value = int(i.commit)

    def check(self) -> None:
        dut, exp = self.dut, self.model.out
        commit = int(dut.commit_o.value)
        got = {
            "done": bool(commit & 4),
            "refused": bool(commit & 2),
            "failed": bool(commit & 1),
            "floor_sum": int(dut.floor_sum_o.value),
            "busy": bool(dut.busy_o.value),
            "valid": bool(dut.grant_valid_o.value),
            "drop": bool(dut.grant_drop_o.value),
            "budget": int(dut.budget_o.value),
            "grants": unpack_list(int(dut.grant_o.value), 16, self.domains),
        }
        want = {
            "done": exp.done, "refused": exp.refused, "failed": False, "floor_sum": exp.floor_sum,
            "busy": exp.busy, "valid": exp.valid, "drop": exp.drop, "budget": exp.budget,
            "grants": exp.grants,
        }
        for key, value in want.items():
            assert got[key] == value, f"cycle {self.cycle}: {key} is {got[key]}, model {value}"
        if exp.valid:
            self.published.append((self.cycle, exp.budget, list(exp.grants)))
        if exp.drop:
            self.drops += 1
        self.checked += 1

    async def cycle_with(self, i: Inputs) -> None:
        """Check cycle t, drive its inputs and advance to cycle t+1."""
        self.check()
        self.apply(i)
        self.model.step(i)
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1

    async def idle(self, cycles: int, **changes) -> None:
        for _ in range(cycles):
            await self.cycle_with(self.make(**changes))

    def make(self, **changes) -> Inputs:
        base = dict(enable=self.inputs.enable, hot=self.inputs.hot, demand=self.inputs.demand,
                    table=self.inputs.table, commit=self.inputs.commit)
        base.update(changes)
        return Inputs(**base)

    async def commit(self, table: list[Entry], tick: bool = True) -> None:
        """Write the shadow, raise the commit and hold it until answered."""
        self.inputs.table = table
        await self.idle(2)
        self.inputs.commit = True
        await self.idle(3)
        await self.cycle_with(self.make(boundary=True, tick=tick))
        answered = tick
        await self.idle(1)
        if answered:
            self.inputs.commit = False
        await self.idle(2)

    async def run_pass(self, budget: int, alert: bool = False, settle: bool = True) -> None:
        if alert and self.inputs.enable:
            self.alerts += 1
        await self.cycle_with(self.make(start=True, alert=alert, budget=budget))
        if settle:
            await self.idle(PASS_CYCLES + 2)


def random_table(rng: random.Random, domains: int, floor_total: int = 0x3000) -> list[Entry]:
    table = []
    for _ in range(domains):
        cap = rng.choice([rng.randrange(0, 0x10000), 0xFFFF, rng.randrange(0, 0x2000)])
        floor = min(cap, rng.randrange(0, max(1, floor_total // domains)))
        weight = rng.choice([rng.randrange(0, 0x10000), rng.randrange(0, 0x100), 0xFFFF, 0x1C71, 1, 0])
        table.append(Entry(weight, cap, floor))
    return table


def randomize_requests(bench: Bench, rng: random.Random) -> None:
    bench.inputs.hot = [rng.random() < 0.3 for _ in range(bench.domains)]
    bench.inputs.demand = [rng.choice([0xFFFF, rng.randrange(0, 0x10000), rng.randrange(0, 0x1000)])
                           for _ in range(bench.domains)]


# ---- Tests ------------------------------------------------------------------------


@cocotb.test()
async def grants_before_commit(dut):
    """Every grant is zero until the budget table is committed once."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    bench.inputs.table = random_table(random.Random(SEED), bench.domains)
    await bench.run_pass(0x4000)
    await bench.run_pass(0x8000, alert=True)
    assert len(bench.published) == 2
    assert all(g == 0 for _, _, grants in bench.published for g in grants)


@cocotb.test()
async def water_fill_passes(dut):
    """Random tables, demands, hot sets and budgets, every pass to completion."""
    rng = random.Random(SEED * 11 + 1)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    for round_index in range(6):
        await bench.commit(random_table(rng, bench.domains, rng.choice([0, 0x1000, 0x8000])))
        for _ in range(8):
            randomize_requests(bench, rng)
            budget = rng.choice([rng.randrange(0, 0x10000), rng.randrange(0, 0x800), 0xFFFF])
            await bench.run_pass(budget, alert=rng.random() < 0.2)
    assert len(bench.published) == 48
    assert bench.alerts > 0 and bench.drops == bench.alerts


@cocotb.test()
async def commit_rules(dut):
    """Refusals, the tick boundary commit point and the floor sum."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    good = [Entry(0x1000, 0x2000, 0x0400) for _ in range(bench.domains)]
    await bench.commit(good)
    assert bench.model.floor_sum() == 0x400 * bench.domains

    # floor above its cap
    bad = [Entry(e.weight, e.cap, e.floor) for e in good]
    bad[-1] = Entry(0x1000, 0x0100, 0x0200)
    await bench.commit(bad)

    # floor sum past 16'hFFFF
    heavy = [Entry(0x1000, 0xFFFF, 0xFFFF // bench.domains + 2) for _ in range(bench.domains)]
    await bench.commit(heavy)

    # floor equal to its cap and a sum of exactly 16'hFFFF are accepted
    exact = [Entry(0x1000, 0, 0) for _ in range(bench.domains)]
    exact[0] = Entry(0x8000, 0xFFFF - 0x10 * (bench.domains - 1), 0xFFFF - 0x10 * (bench.domains - 1))
    for d in range(1, bench.domains):
        exact[d] = Entry(0x8000, 0x10, 0x10)
    await bench.commit(exact)
    assert bench.model.floor_sum() == 0xFFFF

    # a boundary without a tick is not a commit point
    bench.inputs.table = good
    bench.inputs.commit = True
    await bench.idle(2)
    await bench.cycle_with(bench.make(boundary=True, tick=False))
    await bench.idle(4)
    await bench.cycle_with(bench.make(boundary=True, tick=True))
    await bench.idle(1)
    bench.inputs.commit = False
    await bench.idle(3)
    assert bench.model.floor_sum() == 0x400 * bench.domains


@cocotb.test()
async def floors_and_budget(dut):
    """Budgets below, at and above the floor sum, hot domains with small weights."""
    rng = random.Random(SEED * 13 + 5)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    table = [Entry(rng.choice([0x0010, 0x0100, 0x4000]), 0x6000, 0x0500) for _ in range(bench.domains)]
    await bench.commit(table)
    floors = bench.model.floor_sum()
    bench.inputs.hot = [d % 2 == 0 for d in range(bench.domains)]
    for budget in (floors - 1, floors, floors + 1, 0, 0xFFFF, floors * 2):
        await bench.run_pass(max(0, budget))
    # a budget below the floor sum is raised to it and grants sit at the floors
    low = [p for p in bench.published if p[1] == floors]
    assert len(low) >= 3 and all(g == 0x500 for _, _, grants in low for g in grants)


@cocotb.test()
async def abort_and_commit_in_flight(dut):
    """A new start aborts a pass, and a pass in flight keeps its latched floors."""
    rng = random.Random(SEED * 17 + 3)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    await bench.commit(random_table(rng, bench.domains))
    randomize_requests(bench, rng)

    # alert pass aborted by a tick pass, and a tick pass aborted by an alert pass
    await bench.run_pass(0x9000, settle=False)
    await bench.idle(40)
    await bench.run_pass(0x3000, alert=True, settle=False)
    await bench.idle(60)
    await bench.run_pass(0x5000, settle=False)
    await bench.idle(PASS_CYCLES - 2)
    await bench.run_pass(0x2000, alert=True)
    assert len(bench.published) == 1

    # start in the cycle the previous pass would publish
    await bench.run_pass(0x7000, settle=False)
    await bench.idle(PASS_CYCLES - 2)
    await bench.run_pass(0x7100)
    assert len(bench.published) == 2

    # alert pass in flight while a commit raises every floor
    raised = [Entry(e.weight, max(e.cap, 0x1000), 0x1000) for e in bench.inputs.table]
    bench.inputs.table = raised
    bench.inputs.commit = True
    await bench.idle(2)
    await bench.run_pass(0x0800, alert=True, settle=False)
    await bench.idle(10)
    await bench.cycle_with(bench.make(boundary=True, tick=True))
    await bench.idle(1)
    bench.inputs.commit = False
    await bench.idle(PASS_CYCLES)
    # a start in the commit cycle latches the old table, one a cycle later the new one
    bench.inputs.table = [Entry(e.weight, max(e.cap, 0x1400), 0x1400) for e in raised]
    bench.inputs.commit = True
    await bench.idle(2)
    await bench.cycle_with(bench.make(start=True, budget=0x0800, boundary=True, tick=True))
    assert bench.model.pass_floors == [0x1000] * bench.domains
    await bench.cycle_with(bench.make(start=True, budget=0x0800, commit=False))
    bench.inputs.commit = False
    assert bench.model.pass_floors == [0x1400] * bench.domains
    assert bench.model.pass_budget == 0x1400 * bench.domains
    await bench.idle(PASS_CYCLES + 2)
    assert len(bench.published) == 4


def observe(bench: Bench) -> tuple[bool, bool, int, list[int]]:
    dut = bench.dut
    return (bool(dut.grant_valid_o.value), bool(dut.grant_drop_o.value), int(dut.budget_o.value),
            unpack_list(int(dut.grant_o.value), 16, bench.domains))


async def expect_pair_held(bench: Bench, cycles: int, budget: int, grants: list[int]) -> None:
    """The published pair stays as given, with no pulse, for the given cycles."""
    for _ in range(cycles):
        valid, drop, got_budget, got_grants = observe(bench)
        assert not valid and not drop, f"cycle {bench.cycle}: pulse while the pair is held"
        assert got_budget == budget and got_grants == grants, f"cycle {bench.cycle}: pair changed"
        await bench.idle(1)


@cocotb.test()
async def tick_and_alert_crossing(dut):
    """A tick pass publishes its pair at the end only; alerts drop from the budget in force."""
    rng = random.Random(SEED * 23 + 9)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    table = [Entry(0x2000, 0x4000, 0x0100) for _ in range(bench.domains)]
    await bench.commit(table)
    floors = [0x0100] * bench.domains
    floor_sum = 0x0100 * bench.domains
    randomize_requests(bench, rng)
    bench.inputs.hot = [False] * bench.domains

    # a settled pass at a high budget
    await bench.run_pass(0x9000)
    _, _, budget, grants = observe(bench)
    assert budget == 0x9000

    # an ordinary decrease keeps the old pair until it publishes in cycle s+100
    await bench.run_pass(0x3000, settle=False)
    await expect_pair_held(bench, PASS_CYCLES - 1, 0x9000, grants)
    valid, drop, budget, low_grants = observe(bench)
    assert valid and not drop and budget == 0x3000
    assert sum(low_grants) <= 0x3000
    await bench.idle(2)

    # an alert during a raising tick pass drops from the budget in force, not the tick budget
    await bench.run_pass(0x9000, settle=False)
    await bench.idle(40)
    await bench.run_pass(0xA000, alert=True, settle=False)
    valid, drop, budget, got = observe(bench)
    assert drop and not valid and budget == max(0x3000, floor_sum) and got == floors
    await bench.idle(1)
    await expect_pair_held(bench, PASS_CYCLES - 2, budget, floors)
    valid, drop, budget, _ = observe(bench)
    assert valid and budget == 0x3000
    await bench.idle(2)

    # a tick during an alert pass: the drop stays in force until the tick pass publishes
    await bench.run_pass(0x2000, alert=True, settle=False)
    valid, drop, budget, got = observe(bench)
    assert drop and budget == max(0x2000, floor_sum) and got == floors
    await bench.idle(30)
    await bench.run_pass(0x8000, settle=False)
    await expect_pair_held(bench, PASS_CYCLES - 1, budget, floors)
    valid, drop, budget, _ = observe(bench)
    assert valid and budget == 0x8000
    await bench.idle(PASS_CYCLES + 2)
    assert bench.drops == bench.alerts == 2


@cocotb.test()
async def random_traffic_with_resets(dut):
    """Random starts, commits, enable changes and resets in mid-traffic."""
    rng = random.Random(SEED * 19 + 7)
    bench = Bench(dut)
    await bench.start()
    for _ in range(6000):
        roll = rng.random()
        if roll < 0.002:
            await bench.reset(rng.randrange(1, 4))
            bench.inputs.commit = False
            continue
        if roll < 0.01:
            bench.inputs.enable = not bench.inputs.enable
        if roll < 0.03:
            randomize_requests(bench, rng)
        if roll < 0.01 and not bench.inputs.commit:
            bench.inputs.table = random_table(rng, bench.domains, rng.choice([0, 0x2000, 0x11000]))
        elif roll < 0.03:
            bench.inputs.commit = not bench.inputs.commit
        start = rng.random() < 0.015
        boundary = rng.random() < 0.01
        await bench.cycle_with(bench.make(
            start=start, alert=rng.random() < 0.4, budget=rng.randrange(0, 0x10000),
            boundary=boundary, tick=boundary and rng.random() < 0.7))
    assert len(bench.published) > 10


async def drive(bench: Bench, cycles: int = 1, **changes) -> None:
    """Drive the inputs for the given cycles without the cycle model."""
    for _ in range(cycles):
        bench.apply(bench.make(**changes))
        await FallingEdge(bench.dut.clk_i)
        bench.cycle += 1


async def expect_alert_pass(bench: Bench, budget: int, floors: list[int]) -> None:
    """Drop in cycle s+1 and publication in cycle s+100 at the given pass budget."""
    valid, drop, got_budget, got = observe(bench)
    assert drop and not valid, f"cycle {bench.cycle}: no drop after the alert start"
    assert got_budget == budget, f"cycle {bench.cycle}: drop budget {got_budget:#x}, expected {budget:#x}"
    assert got == floors
    for _ in range(PASS_CYCLES - 1):
        await drive(bench)
        valid, drop, got_budget, got = observe(bench)
        assert not drop
        if valid:
            break
    assert valid, f"cycle {bench.cycle}: alert pass did not publish"
    assert got_budget == budget and sum(got) <= budget
    assert all(g >= f for g, f in zip(got, floors))


@cocotb.test()
async def alert_before_first_publication(dut):
    """Until a pair is published after reset, an alert pass starts from its own budget."""
    bench = Bench(dut)
    await bench.start()
    bench.inputs.enable = True
    floors = [0x0100] * bench.domains
    floor_sum = sum(floors)
    table = [Entry(0x2000, 0x4000, 0x0100) for _ in range(bench.domains)]
    await bench.commit(table)
    assert int(dut.budget_o.value) == 0 and int(dut.floor_sum_o.value) == floor_sum

    # first alert, above the floor sum, takes its own budget
    await drive(bench, start=True, alert=True, budget=0x6000)
    await expect_alert_pass(bench, 0x6000, floors)
    await drive(bench, 3)

    # the published budget is now in force, so a higher alert keeps it
    await drive(bench, start=True, alert=True, budget=0x8000)
    await expect_alert_pass(bench, 0x6000, floors)

    # a low enable does not withdraw the pair in force
    await drive(bench, 5, enable=False)
    await drive(bench, start=True, alert=True, budget=0xA000)
    await expect_alert_pass(bench, 0x6000, floors)

    # first alert below the floor sum is raised to it
    await bench.reset()
    await bench.commit(table)
    await drive(bench, start=True, alert=True, budget=0x0080)
    await expect_alert_pass(bench, floor_sum, floors)

    # an alert that aborts the first tick pass in cycle s+99 has no budget in force
    await bench.reset()
    await bench.commit(table)
    await drive(bench, start=True, budget=0x3000)
    await drive(bench, PASS_CYCLES - 2)
    assert not dut.grant_valid_o.value and int(dut.budget_o.value) == 0
    await drive(bench, start=True, alert=True, budget=0x7000)
    await expect_alert_pass(bench, 0x7000, floors)

    # an alert in cycle s+100 of the first tick pass sees the pair it publishes
    await bench.reset()
    await bench.commit(table)
    await drive(bench, start=True, budget=0x3000)
    await drive(bench, PASS_CYCLES - 1)
    assert dut.grant_valid_o.value and int(dut.budget_o.value) == 0x3000
    await drive(bench, start=True, alert=True, budget=0x7000)
    await expect_alert_pass(bench, 0x3000, floors)
