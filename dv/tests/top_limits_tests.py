# =============================================================================
# top_limits_tests.py : limit loop cocotb tests on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, Lock, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402
from env import RegulatorConfig, TopConfig, TopEnv, as_int  # noqa: E402
from pmc_model.allocator import AllocatorModel, BudgetEntry, water_fill  # noqa: E402
from pmc_model.limiter import REASON_CURRENT, LimiterModel  # noqa: E402
from pmc_model.sequencer import Row, make_table, select  # noqa: E402

LOG = logging.getLogger("cocotb.top_limits")
LOG.setLevel(logging.INFO)

DOMAINS = 9
CORES_PER_CLUSTER = 8
WATTS = 0x80                      # one watt in U9.7
INTERVAL = regmap.PMC_PWE_INTERVAL_RESET
RECIPROCAL = 819_200_000_000 // INTERVAL
VINV_UNKNOWN = 36_409

# cycle offsets from a boundary cycle
ESTIMATE_DELAY = 39
TICK_START_DELAY = ESTIMATE_DELAY + 20
PASS_LENGTH = 100
ALERT_START_DELAY = 3             # pin changed inside cycle c, alert pass starts in c + 3

STATUS_ALERT = 1 << 4
STATUS_FLOOR = 1 << 3


def gain_word(frac: int, shift: int) -> int:
    return shift << 16 | frac


# =============================================================================
# Bench
# =============================================================================


class Bench:
    """TopEnv with register helpers, the limiter and allocator models and port logs."""

    def __init__(self, dut, regulator: RegulatorConfig | None = None) -> None:
        config = TopConfig()
        config.regulator = regulator or RegulatorConfig()
        config.watchdog_cycles = 600_000
        self.dut = dut
        self.env = TopEnv(dut, config)
        self.failures: list[str] = []
        self.boundaries: list[tuple[int, int]] = []
        self.tables: dict[int, list[Row]] = {}
        self.divider_log: dict[int, list[tuple[int, int]]] = {d: [] for d in range(DOMAINS)}
        self.boundary_hooks: list = []
        self.limiter = LimiterModel()
        self.allocator = AllocatorModel()
        self.apb_lock = Lock()
        self.started = False
        self._watcher = cocotb.start_soon(self._watch())

    # ---- basics -----------------------------------------------------------------

    @property
    def cycle(self) -> int:
        return self.env.cycle

    def fail(self, text: str) -> None:
        entry = f"cycle {self.cycle}: {text}"
        if len(self.failures) < 100:
            self.failures.append(entry)
        LOG.error(entry)

    def expect(self, condition: bool, text: str) -> None:
        if not condition:
            self.fail(text)

    async def cycles(self, count: int) -> None:
        await self.env.cycles(count)

    async def to_cycle(self, cycle: int) -> None:
        await self.env.clock_reset.to_cycle(cycle)

    def finish(self) -> None:
        self._watcher.cancel()
        try:
            self.env.finish()
        except AssertionError as error:
            self.failures.append(str(error))
        assert not self.failures, f"{len(self.failures)} failures, first: " + " | ".join(self.failures[:6])

    async def reset(self) -> int:
        """Reset the block (first call: release the initial reset) and the models."""
        if self.started:
            cycle0 = await self.env.clock_reset.reset()
        else:
            cycle0 = await self.env.start()
            self.started = True
        self.boundaries.clear()
        self.tables.clear()
        for log in self.divider_log.values():
            log.clear()
        self.limiter.reset()
        self.limiter.disabled()
        self.allocator.reset()
        return cycle0

    # ---- APB --------------------------------------------------------------------

    async def write(self, offset: int, value: int) -> int:
        async with self.apb_lock:
            completion = await self.env.apb.write(offset, value)
        if completion.error:
            self.fail(f"write 0x{offset:04X} = 0x{value:X}: PSLVERR")
        return completion.cycle

    async def read(self, offset: int) -> int:
        async with self.apb_lock:
            completion = await self.env.apb.read(offset)
        if completion.error:
            self.fail(f"read 0x{offset:04X}: PSLVERR")
        return completion.rdata

    async def read_at(self, offset: int) -> tuple[int, int]:
        """Value of a read and the cycle whose value it returns."""
        async with self.apb_lock:
            completion = await self.env.apb.read(offset)
        if completion.error:
            self.fail(f"read 0x{offset:04X}: PSLVERR")
        return completion.rdata, completion.sample

    # ---- tables -----------------------------------------------------------------

    async def commit_pstate(self, tables: dict[int, list[Row]], requests: dict[int, int],
                            limit: int = 20_000) -> None:
        for domain, rows in tables.items():
            for entry, row in enumerate(rows):
                word0, word1 = row.words()
                await self.write(regmap.PMC_PSTATE_W0(domain, entry), word0)
                await self.write(regmap.PMC_PSTATE_W1(domain, entry), word1)
            await self.write(regmap.PMC_SEQ_REQUEST(domain), requests[domain])
        mask = sum(1 << d for d in tables)
        await self.write(regmap.PMC_GLB_PST_COMMIT, mask)
        start = self.cycle
        while await self.read(regmap.PMC_GLB_PST_COMMIT) & mask:
            if self.cycle - start > limit:
                self.fail(f"P-state commit 0x{mask:03X} still pending")
                return
            await self.cycles(8)
        done = await self.read(regmap.PMC_GLB_PST_DONE)
        self.expect(done & mask == mask, f"P-state commit 0x{mask:03X}: done 0x{done:03X}")
        await self.write(regmap.PMC_GLB_PST_DONE, mask)
        self.tables.update(tables)

    async def commit_budget(self, entries: list[BudgetEntry], limit: int = 20_000) -> None:
        for domain, entry in enumerate(entries):
            await self.write(regmap.PMC_BUD_WEIGHT(domain), entry.weight)
            await self.write(regmap.PMC_BUD_CAP(domain), entry.cap)
            await self.write(regmap.PMC_BUD_FLOOR(domain), entry.floor)
        await self.write(regmap.PMC_GLB_TBL_COMMIT, regmap.PMC_TBL_BUDGET)
        start = self.cycle
        while await self.read(regmap.PMC_GLB_TBL_COMMIT) & regmap.PMC_TBL_BUDGET:
            if self.cycle - start > limit:
                self.fail("budget commit still pending")
                return
            await self.cycles(16)
        done = await self.read(regmap.PMC_GLB_TBL_DONE)
        expected = self.allocator.commit(entries)
        self.expect(bool(done & regmap.PMC_TBL_BUDGET) == (expected == "done"),
                    f"budget commit: TBL_DONE 0x{done:X}, model {expected}")
        await self.write(regmap.PMC_GLB_TBL_DONE, regmap.PMC_TBL_BUDGET)

    async def set_limiter(self, **values: int) -> None:
        """LIM registers by model field name, written and mirrored in the model."""
        for name, value in values.items():
            await self.write(getattr(regmap, f"PMC_LIM_{name.upper()}"), value)
            if name in self.limiter.config.gains:
                self.limiter.config.gains[name] = value
            else:
                setattr(self.limiter.config, name, value)

    def demand(self, requests: dict[int, int]) -> list[int]:
        return [self.tables[d][requests[d]].nominal if d in self.tables else 0 for d in range(DOMAINS)]

    # ---- time base --------------------------------------------------------------

    async def next_boundary(self, after: int | None = None) -> int:
        after = self.cycle if after is None else after
        while not self.boundaries or self.boundaries[-1][0] < after:
            await RisingEdge(self.dut.clk_i)
        await Timer(1, unit="ps")
        return next(b for b, _ in self.boundaries if b >= after)

    async def _watch(self) -> None:
        while True:
            await FallingEdge(self.dut.clk_i)
            cycle = self.cycle
            if as_int(self.dut.interval_strobe_o) == 1:
                number = as_int(self.dut.interval_number_o)
                self.boundaries.append((cycle, number))
                for hook in self.boundary_hooks:
                    hook(cycle, number)
            requests = as_int(self.dut.div_req_o)
            values = as_int(self.dut.div_value_o)
            if requests > 0 and values >= 0:
                for domain in range(DOMAINS):
                    if requests >> domain & 1:
                        self.divider_log[domain].append((cycle, (values >> (8 * domain)) & 0xFF))

    # ---- observation ------------------------------------------------------------

    async def check_limiter_status(self, label: str, budget: int, reason: int, floor_bind: bool,
                                   alert: bool) -> None:
        seen_budget = await self.read(regmap.PMC_LIM_BUDGET)
        seen_status = await self.read(regmap.PMC_LIM_STATUS)
        status = reason | (STATUS_FLOOR if floor_bind else 0) | (STATUS_ALERT if alert else 0)
        self.expect(seen_budget == budget, f"{label}: LIM_BUDGET 0x{seen_budget:X}, model 0x{budget:X}")
        self.expect(seen_status == status, f"{label}: LIM_STATUS 0x{seen_status:X}, model 0x{status:X}")

    async def check_published(self, label: str, budget: int, grants: list[int]) -> None:
        seen_budget = await self.read(regmap.PMC_BUD_BUDGET)
        seen_grants = [await self.read(regmap.PMC_BUD_GRANT(d)) for d in range(DOMAINS)]
        self.expect(seen_budget == budget, f"{label}: BUD_BUDGET 0x{seen_budget:X}, model 0x{budget:X}")
        self.expect(seen_grants == grants, f"{label}: BUD_GRANT {[hex(g) for g in seen_grants]}, "
                                           f"model {[hex(g) for g in grants]}")


async def enable_after_estimate(bench: Bench) -> int:
    """Enable 100 cycles after a boundary, so the next estimate is the first one processed."""
    boundary = await bench.next_boundary(bench.cycle + 1)
    await bench.to_cycle(boundary + 100)
    bench.limiter.disabled()
    await bench.write(regmap.PMC_GLB_CTRL, regmap.PMC_CTRL_ENABLE)
    return boundary + INTERVAL


def model_tick(bench: Bench):
    """Limiter model over one estimate with no power drawn."""
    return bench.limiter.estimate(0, [0] * DOMAINS, [VINV_UNKNOWN] * DOMAINS, True, 0x800,
                                  bench.allocator.floor_sum)


# =============================================================================
# Alert before the first budget pass
# =============================================================================


@dataclass
class AlertCase:
    name: str
    alert_level: int
    min_budget: int
    max_budget: int
    floor: int


ALERT_CASES = [
    AlertCase("level inside the range", 0x1000, 0x0280, 0xC000, 2 * WATTS),
    AlertCase("level above the maximum", 0xD000, 0x0280, 0xC000, 2 * WATTS),
    AlertCase("floors above the level", 0x0800, 0x0280, 0xC000, 4 * WATTS),
    AlertCase("minimum above the level", 0x0800, 0x1000, 0xC000, 1 * WATTS),
    AlertCase("maximum below the floors", 0x0800, 0x0280, 0x0400, 1 * WATTS),
]


@cocotb.test()
async def limits_alert_before_first_pass(dut):
    """An alert before the first budget pass starts from the maximum budget, clamped to the alert level."""
    bench = Bench(dut)
    requests = {0: 31, 1: 31}
    for case in ALERT_CASES:
        await bench.reset()
        await bench.commit_pstate({d: make_table(vid_base=20 + 2 * d, nominal_base=0x300 + 0x80 * d)
                                   for d in requests}, requests)
        entries = [BudgetEntry(weight=0x1C00, cap=0x4000, floor=case.floor) for _ in range(DOMAINS)]
        await bench.commit_budget(entries)
        await bench.set_limiter(alert_level=case.alert_level, min_budget=case.min_budget,
                                max_budget=case.max_budget)
        first_tick = await enable_after_estimate(bench) + TICK_START_DELAY
        demand = bench.demand(requests)
        floors = [e.floor for e in entries]
        floor_sum = bench.allocator.floor_sum

        # alert pass
        await bench.cycles(30)
        await bench.env.alert.drive(1)
        pin = bench.cycle
        expected = bench.limiter.alert_edge(floor_sum)
        label = case.name
        LOG.info("%s: alert pin in cycle %d, model budget 0x%X reason %d", label, pin, expected.budget,
                 expected.reason)
        await bench.to_cycle(pin + ALERT_START_DELAY + 10)
        await bench.check_limiter_status(f"{label}, alert pass", expected.budget, expected.reason,
                                         expected.floor_bind, True)
        publication = bench.allocator.publish(expected.budget, True, demand)
        minimum = max(case.min_budget, floor_sum)
        from_maximum = max(min(case.max_budget, max(case.alert_level, minimum)), minimum)
        bench.expect(publication.budget == from_maximum, f"{label}: models publish 0x{publication.budget:X}, "
                                                         f"not 0x{from_maximum:X} from the maximum budget")
        await bench.check_published(f"{label}, alert drop", publication.budget, floors)
        await bench.to_cycle(pin + ALERT_START_DELAY + PASS_LENGTH + 10)
        await bench.check_published(f"{label}, alert pass published", publication.budget, publication.grants)
        bench.expect(bench.cycle < first_tick, f"{label}: checks ran past the first tick pass")

        # first tick while the alert is high, then the first tick after its release
        tick = model_tick(bench)
        await bench.to_cycle(first_tick + PASS_LENGTH + 10)
        await bench.check_limiter_status(f"{label}, tick under alert", tick.budget, tick.reason,
                                         tick.floor_bind, True)
        publication = bench.allocator.publish(tick.budget, False, demand)
        await bench.check_published(f"{label}, tick under alert", publication.budget, publication.grants)
        await bench.env.alert.drive(0)
        bench.limiter.alert_release()
        tick = model_tick(bench)
        await bench.to_cycle(first_tick + INTERVAL + PASS_LENGTH + 10)
        await bench.check_limiter_status(f"{label}, tick after release", tick.budget, tick.reason,
                                         tick.floor_bind, False)
        publication = bench.allocator.publish(tick.budget, False, demand)
        await bench.check_published(f"{label}, tick after release", publication.budget, publication.grants)

        # enable dropped and raised again: the next alert starts from the maximum budget once more
        await bench.write(regmap.PMC_GLB_CTRL, 0)
        first_tick = await enable_after_estimate(bench) + TICK_START_DELAY
        await bench.cycles(30)
        await bench.env.alert.drive(1)
        pin = bench.cycle
        expected = bench.limiter.alert_edge(floor_sum)
        await bench.to_cycle(pin + ALERT_START_DELAY + 10)
        await bench.check_limiter_status(f"{label}, alert after re-enable", expected.budget, expected.reason,
                                         expected.floor_bind, True)
        publication = bench.allocator.publish(expected.budget, True, demand)
        await bench.check_published(f"{label}, alert drop after re-enable", publication.budget, floors)
        await bench.to_cycle(pin + ALERT_START_DELAY + PASS_LENGTH + 10)
        await bench.check_published(f"{label}, alert pass after re-enable", publication.budget,
                                    publication.grants)
        bench.expect(bench.cycle < first_tick, f"{label}: checks ran past the first tick pass after re-enable")
        await bench.env.alert.drive(0)
        bench.limiter.alert_release()
        if len(bench.failures) > 20:
            break
    bench.finish()


# =============================================================================
# Current limit event with regulator ramps
# =============================================================================

CLUSTER = 0
UNCORE = 8
EVENT_COEFFICIENT = 4000
EVENT_DELTA = 955                 # cluster 0 draws about 40 W at 1.2 V
UNCORE_DYN = 95_443               # the uncore draws about 50 W at 1.2 V
SLOW_RAMP = 20                    # regulator cycles per VID step
FAST_RAMP = 1
DEEP_CUT = 55 * 64                # U10.6, between two adjacent steady currents, 15 entries down
SHALLOW_CUT = 70 * 64             # 3 entries down
EVENT_INTERVALS = 48


def event_tables() -> dict[int, list[Row]]:
    return {
        CLUSTER: make_table(vid_base=20, vid_step=4, divider_base=6, divider_step=7,
                            nominal_base=0x400, nominal_step=0x100),
        UNCORE: make_table(vid_base=22, vid_step=4, divider_base=14, divider_step=7,
                           nominal_base=0x380, nominal_step=0x100),
    }


def domain_power(dynamic_sum: int, vsq: int) -> int:
    """U12.40 W of a domain with no leakage table, at the reset interval."""
    return min((dynamic_sum * vsq * RECIPROCAL + (1 << 25)) >> 26, (1 << 52) - 1)


def steady_current(tables: dict[int, list[Row]], entries: dict[int, int]) -> int:
    """LIM_CURRENT_NOW with every domain settled at its entry."""
    sums = {CLUSTER: CORES_PER_CLUSTER * EVENT_COEFFICIENT * EVENT_DELTA, UNCORE: UNCORE_DYN * INTERVAL}
    total = 0
    for domain, entry in entries.items():
        row = tables[domain][entry]
        total += (domain_power(sums[domain], row.vsq) >> 24) * row.vinv
    return min(total >> 24, 0xFFFF)


def steady_entries(tables: dict[int, list[Row]], entries_table: list[BudgetEntry], demand: list[int],
                   requests: dict[int, int], limit: int, max_budget: int) -> tuple[int, dict[int, int]]:
    """Highest budget whose selected entries keep the settled current at or below the limit."""
    best = None
    for budget in range(0, max_budget + 1, 0x10):
        grants = water_fill(budget, entries_table, demand, [False] * DOMAINS)
        entries = {d: select(tables[d], requests[d], grants[d]) for d in tables}
        if steady_current(tables, entries) <= limit:
            best = (budget, entries)
    return best


async def current_event(dut, cycles_per_vid: int, limit: int) -> None:
    """Cut the current limit under load and follow every domain's entries through the ramps."""
    bench = Bench(dut, regulator=RegulatorConfig(cycles_per_step=cycles_per_vid))
    await bench.reset()
    tables = event_tables()
    requests = {d: 31 for d in tables}
    await bench.commit_pstate(tables, requests)
    entries = [BudgetEntry(weight=0, cap=0, floor=0) for _ in range(DOMAINS)]
    for domain in tables:
        entries[domain] = BudgetEntry(weight=0x8000, cap=0xFFFF, floor=0)
    await bench.commit_budget(entries)

    # cluster 0 energy from telemetry, uncore energy from its register
    for core in range(CORES_PER_CLUSTER):
        await bench.write(regmap.PMC_COEF(core, 0), EVENT_COEFFICIENT)
    await bench.write(regmap.PMC_GLB_COEF_COMMIT, 1 << CLUSTER)
    start = bench.cycle
    while await bench.read(regmap.PMC_GLB_COEF_COMMIT) & (1 << CLUSTER) and bench.cycle - start < 5_000:
        await bench.cycles(16)
    done = await bench.read(regmap.PMC_GLB_COEF_DONE)
    bench.expect(done >> CLUSTER & 1, f"coefficient commit of cluster {CLUSTER}: COEF_DONE 0x{done:X}")
    await bench.write(regmap.PMC_PWE_UNCORE_DYN, UNCORE_DYN)
    deltas = [EVENT_DELTA] + [0] * 15

    def send_records(cycle: int, number: int) -> None:
        for core in range(CORES_PER_CLUSTER):
            bench.env.telemetry.send_nowait(CLUSTER * CORES_PER_CLUSTER + core, number, deltas)

    bench.boundary_hooks.append(send_records)

    # open loops at the top entries
    demand = bench.demand(requests)
    max_budget = sum(demand) + 2 * WATTS
    await bench.set_limiter(max_budget=max_budget, current_kp=gain_word(0x8000, 3),
                            current_ki=gain_word(0x8000, 3))
    await enable_after_estimate(bench)
    for _ in range(12):
        await bench.next_boundary(bench.cycle + 1)
    for domain in tables:
        state = await bench.read(regmap.PMC_SEQ_STATE(domain))
        applied = state >> regmap.PMC_SEQ_STATE_APPLIED_LSB & 0x1F
        bench.expect(applied == 31, f"domain {domain}: entry {applied} before the event, expected 31")
    before = await bench.read(regmap.PMC_LIM_CURRENT_NOW)
    expected_before = steady_current(tables, {d: 31 for d in tables})
    bench.expect(before == expected_before, f"LIM_CURRENT_NOW 0x{before:X} at the top entries, "
                                            f"model 0x{expected_before:X}")

    # cut the limit in one write and follow every domain's entries
    budget_star, steady = steady_entries(tables, bench.allocator.table, demand, requests, limit, max_budget)
    event = await bench.write(regmap.PMC_LIM_CURRENT, limit)
    reasons = []
    trace = []
    for _ in range(EVENT_INTERVALS):
        boundary = await bench.next_boundary(bench.cycle + 1)
        await bench.to_cycle(boundary + TICK_START_DELAY + 4)
        reasons.append(await bench.read(regmap.PMC_LIM_STATUS) & 7)
        trace.append((await bench.read(regmap.PMC_LIM_BUDGET), await bench.read(regmap.PMC_LIM_CURRENT_NOW)))
    bench.expect(REASON_CURRENT in reasons, f"the current loop never bound: reasons {reasons}")
    currents = [current for _, current in trace[-10:]]
    bench.expect(min(currents) <= limit, f"LIM_CURRENT_NOW above the limit 0x{limit:X} in each of the "
                                         f"last ten ticks: {[hex(c) for c in currents]}")

    dividers = {d: {row.divider: e for e, row in enumerate(rows)} for d, rows in tables.items()}
    for domain in tables:
        seen = [dividers[domain].get(value) for cycle, value in bench.divider_log[domain] if cycle > event]
        bench.expect(None not in seen, f"domain {domain}: divider outside its table after the event")
        seen = [e for e in seen if e is not None]
        lowest = min(seen) if seen else 31
        last = seen[-1] if seen else 31
        undershoot = steady[domain] - lowest
        LOG.info("domain %d: steady entry %d at budget 0x%X, lowest %d, last %d, undershoot %d entries",
                 domain, steady[domain], budget_star, lowest, last, undershoot)
        bench.expect(undershoot <= 1, f"domain {domain}: undershoot {undershoot} entries below steady entry "
                                      f"{steady[domain]} (lowest entry {lowest})")
        bench.expect(abs(last - steady[domain]) <= 1, f"domain {domain}: ends at entry {last}, steady entry "
                                                     f"{steady[domain]}")
    LOG.info("budget and current per tick: %s", [(hex(b), round(c / 64, 2)) for b, c in trace])
    for domain in tables:
        LOG.info("domain %d dividers: %s", domain, [(c - event, dividers[domain].get(v)) for c, v in bench.divider_log[domain] if c > event])
    for domain in tables:
        state = await bench.read(regmap.PMC_SEQ_STATE(domain))
        LOG.info("domain %d: SEQ_STATE 0x%08X, rail %s", domain, state, bench.env.regulator.rails[domain])
    LOG.info("SEQ_ERROR 0x%X, regulator requests %s", await bench.read(regmap.PMC_SEQ_ERROR),
             {d: bench.env.regulator.rails[d].requests[-6:] for d in tables})
    LOG.info("limit 0x%X, model steady current 0x%X, reasons %s", limit,
             steady_current(tables, steady), reasons)
    bench.finish()


@cocotb.test()
async def limits_current_event_ramps(dut):
    """A deep current limit cut with slow ramps: undershoot in P-state entries during the ramps."""
    await current_event(dut, SLOW_RAMP, DEEP_CUT)


@cocotb.test()
async def limits_current_event_fast_ramps(dut):
    """The same cut with ramps that end inside an interval."""
    await current_event(dut, FAST_RAMP, DEEP_CUT)


@cocotb.test()
async def limits_current_event_shallow(dut):
    """A shallow current limit cut with slow ramps."""
    await current_event(dut, SLOW_RAMP, SHALLOW_CUT)
