# =============================================================================
# top_capping_tests.py : capping path cocotb tests on pmc_top
# =============================================================================

from __future__ import annotations

import copy
import logging
import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, Lock, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402
from env import RegulatorConfig, TopConfig, TopEnv, as_int  # noqa: E402
from pmc_model import INT  # noqa: E402
from pmc_model.accounting import AccountingModel, uncore_energy, uncore_power  # noqa: E402
from pmc_model.allocator import (  # noqa: E402
    AllocatorModel, BudgetEntry, PassStart, Publication, pair_at, pass_budget, publications, water_fill,
)
from pmc_model.limiter import LimiterModel  # noqa: E402
from pmc_model.sequencer import HYSTERESIS_RESET, Row, check_table, make_table, minimum_vid, safe, select  # noqa: E402

LOG = logging.getLogger("cocotb.top_capping")
LOG.setLevel(logging.INFO)

DOMAINS = 9
CLUSTERS = 8
MASK32 = 0xFFFF_FFFF
WATTS = 0x80                      # one watt in U9.7

# estimator constants
VSQ_UNKNOWN = 47_186
VINV_UNKNOWN = 36_409

# cycle offsets from a boundary cycle
ESTIMATE_DELAY = 39
LOOP_FLOOR_DELAY = 12             # floor sum of the loop clamp, from the estimate
ISSUE_FLOOR_DELAY = 18            # floor sum of the issue step, from the estimate
TICK_START_DELAY = ESTIMATE_DELAY + 20
PASS_LENGTH = 100
ALERT_START_DELAY = 3             # pin set inside cycle c, pass starts in c + 3
ALERT_DROP_DELAY = ALERT_START_DELAY + 1

# SEQ_STATE fields
STATE_APPLIED = regmap.PMC_SEQ_STATE_APPLIED_LSB
STATE_TARGET = regmap.PMC_SEQ_STATE_TARGET_LSB
STATE_BUSY = regmap.PMC_SEQ_STATE_BUSY
STATE_KNOWN = regmap.PMC_SEQ_STATE_KNOWN
STATE_VID_LOW = regmap.PMC_SEQ_STATE_VID_LOW_LSB
STATE_VID_HIGH = regmap.PMC_SEQ_STATE_VID_HIGH_LSB

ERROR_ACK = regmap.PMC_SEQ_ERR_ACK_LSB
ERROR_READY = regmap.PMC_SEQ_ERR_READY_LSB
ERROR_DIV = regmap.PMC_SEQ_ERR_DIV_LSB


def field_of(word: int, lsb: int, bits: int) -> int:
    return (word >> lsb) & ((1 << bits) - 1)


# =============================================================================
# Port event log
# =============================================================================


@dataclass
class DomainLog:
    divider_requests: list[tuple[int, int]] = field(default_factory=list)
    rail_accepts: list[tuple[int, int, int]] = field(default_factory=list)


# =============================================================================
# Bench
# =============================================================================


class Bench:
    """TopEnv plus the register helpers, models and per-cycle checks of these tests."""

    def __init__(self, dut, regulator: RegulatorConfig | None = None, divider_delay: int = 4) -> None:
        config = TopConfig()
        config.regulator = regulator or RegulatorConfig()
        config.divider_delay = divider_delay
        config.watchdog_cycles = 400_000
        self.dut = dut
        self.env = TopEnv(dut, config)
        self.failures: list[str] = []
        self.active: list[list[Row] | None] = [None] * DOMAINS
        self.pending: list[list[Row] | None] = [None] * DOMAINS
        self.boundaries: list[int] = []
        self.logs = [DomainLog() for _ in range(DOMAINS)]
        self.skip_ratio = [0] * CLUSTERS
        self.irq_rises: list[int] = []
        self.safety_checks = 0
        self.limiter = LimiterModel()
        self.allocator = AllocatorModel()
        self._irq = 0
        # the poller and the test body share one APB master
        self.apb_lock = Lock()
        self._monitor = cocotb.start_soon(self._watch())

    # ---- basics ---------------------------------------------------------------

    @property
    def cycle(self) -> int:
        return self.env.cycle

    def fail(self, text: str) -> None:
        entry = f"cycle {self.cycle}: {text}"
        if len(self.failures) < 200:
            self.failures.append(entry)
        LOG.error(entry)

    def expect(self, condition: bool, text: str) -> None:
        if not condition:
            self.fail(text)

    async def start(self) -> int:
        self.cycle0 = await self.env.start()
        return self.cycle0

    async def cycles(self, count: int) -> None:
        await self.env.cycles(count)

    def finish(self) -> None:
        self._monitor.cancel()
        try:
            self.env.finish()
        except AssertionError as error:
            self.failures.append(str(error))
        self.expect(self.safety_checks > 0, "the voltage-safety check never ran")
        assert not self.failures, f"{len(self.failures)} failures, first: " + " | ".join(self.failures[:6])

    # ---- APB -------------------------------------------------------------------

    async def write(self, offset: int, value: int, error: bool = False) -> int:
        async with self.apb_lock:
            completion = await self.env.apb.write(offset, value)
        if completion.error != error:
            self.fail(f"write 0x{offset:04X} = 0x{value:X}: PSLVERR {int(completion.error)}, expected {int(error)}")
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

    # ---- tables and commits ------------------------------------------------------

    async def program_pstate(self, domain: int, rows: list[Row]) -> None:
        for entry, row in enumerate(rows):
            word0, word1 = row.words()
            await self.write(regmap.PMC_PSTATE_W0(domain, entry), word0)
            await self.write(regmap.PMC_PSTATE_W1(domain, entry), word1)

    async def commit_pstate(self, mask: int, tables: dict[int, list[Row]], limit: int = 20_000) -> dict[int, str]:
        """Write PST_COMMIT and wait for every answer; returns the outcome per domain."""
        for domain in tables:
            self.pending[domain] = tables[domain]
        await self.write(regmap.PMC_GLB_PST_COMMIT, mask)
        start = self.cycle
        while await self.read(regmap.PMC_GLB_PST_COMMIT) & mask:
            if self.cycle - start > limit:
                self.fail(f"P-state commit 0x{mask:03X} still pending after {limit} cycles")
                break
            await self.cycles(8)
        return await self.pstate_outcomes(mask, tables)

    async def pstate_outcomes(self, mask: int, tables: dict[int, list[Row]]) -> dict[int, str]:
        done = await self.read(regmap.PMC_GLB_PST_DONE)
        refused = await self.read(regmap.PMC_GLB_PST_REFUSED)
        failed = await self.read(regmap.PMC_GLB_PST_FAILED)
        outcomes = {}
        for domain in range(DOMAINS):
            if not mask >> domain & 1:
                continue
            flags = [name for name, word in (("done", done), ("refused", refused), ("failed", failed))
                     if word >> domain & 1]
            outcome = flags[0] if len(flags) == 1 else "+".join(flags) or "none"
            outcomes[domain] = outcome
            if outcome == "done":
                self.active[domain] = tables[domain]
            self.pending[domain] = None
        await self.write(regmap.PMC_GLB_PST_DONE, mask)
        await self.write(regmap.PMC_GLB_PST_REFUSED, mask)
        await self.write(regmap.PMC_GLB_PST_FAILED, mask)
        return outcomes

    async def program_budget(self, entries: list[BudgetEntry]) -> None:
        for domain, entry in enumerate(entries):
            await self.write(regmap.PMC_BUD_WEIGHT(domain), entry.weight)
            await self.write(regmap.PMC_BUD_CAP(domain), entry.cap)
            await self.write(regmap.PMC_BUD_FLOOR(domain), entry.floor)

    async def commit_budget(self, entries: list[BudgetEntry], limit: int = 200_000) -> str:
        await self.write(regmap.PMC_GLB_TBL_COMMIT, regmap.PMC_TBL_BUDGET)
        start = self.cycle
        while await self.read(regmap.PMC_GLB_TBL_COMMIT) & regmap.PMC_TBL_BUDGET:
            if self.cycle - start > limit:
                self.fail("budget commit still pending")
                break
            await self.cycles(16)
        done = await self.read(regmap.PMC_GLB_TBL_DONE) & regmap.PMC_TBL_BUDGET
        refused = await self.read(regmap.PMC_GLB_TBL_REFUSED) & regmap.PMC_TBL_BUDGET
        await self.write(regmap.PMC_GLB_TBL_DONE, regmap.PMC_TBL_BUDGET)
        await self.write(regmap.PMC_GLB_TBL_REFUSED, regmap.PMC_TBL_BUDGET)
        outcome = "done" if done and not refused else "refused" if refused and not done else "bad"
        expected = self.allocator.commit(entries)
        self.expect(outcome == expected, f"budget commit answered {outcome}, expected {expected}")
        return outcome

    # ---- time base -----------------------------------------------------------------

    async def next_boundary(self, after: int | None = None) -> int:
        after = self.cycle if after is None else after
        while not self.boundaries or self.boundaries[-1] < after:
            await RisingEdge(self.dut.clk_i)
        await Timer(1, unit="ps")
        return next(b for b in self.boundaries if b >= after)

    async def to_cycle(self, cycle: int) -> None:
        await self.env.clock_reset.to_cycle(cycle)

    # ---- per-cycle monitor ------------------------------------------------------------

    def tables_for(self, domain: int) -> list[list[Row]]:
        tables = [t for t in (self.active[domain], self.pending[domain]) if t is not None]
        return tables

    async def _watch(self) -> None:
        regulator = self.env.regulator
        clock = self.env.clock_generator
        while True:
            await FallingEdge(self.dut.clk_i)
            cycle = self.cycle
            if as_int(self.dut.interval_strobe_o) == 1:
                self.boundaries.append(cycle)
            irq = as_int(self.dut.irq_o)
            if irq == 1 and self._irq != 1:
                self.irq_rises.append(cycle)
            self._irq = irq
            skips = as_int(self.dut.skip_ratio_o)
            if skips >= 0:
                self.skip_ratio = [(skips >> (4 * c)) & 0xF for c in range(CLUSTERS)]

            requests = as_int(self.dut.div_req_o)
            values = as_int(self.dut.div_value_o)
            valid = as_int(self.dut.vr_req_valid_o)
            ready = as_int(self.dut.vr_req_ready_i)
            accepted_rail = accepted_vid = None
            if valid == 1 and ready == 1:
                accepted_rail = as_int(self.dut.vr_req_rail_o)
                accepted_vid = as_int(self.dut.vr_req_vid_o)
                tag = as_int(self.dut.vr_req_tag_o)
                if 0 <= accepted_rail < DOMAINS:
                    self.logs[accepted_rail].rail_accepts.append((cycle, accepted_vid, tag))

            for domain in range(DOMAINS):
                tables = self.tables_for(domain)
                vid = regulator.rails[domain].vid
                applied = clock.applied[domain]
                pending = clock.pending[domain]
                requested = None
                if requests > 0 and requests >> domain & 1 and values >= 0:
                    requested = (values >> (8 * domain)) & 0xFF
                    self.logs[domain].divider_requests.append((cycle, requested))
                # Spec question: the rule is checked from the first commit on, also
                # while the point is unknown, so the models start at a safe VID
                if not tables:
                    continue
                self.safety_checks += 1

                # rail at or above the table minimum of the applied divider
                if not any(safe(rows, vid, applied) for rows in tables):
                    self.fail(f"domain {domain}: rail VID {vid} below the table minimum "
                              f"{[minimum_vid(rows, applied) for rows in tables]} of divider {applied}")

                # voltage before frequency: a new divider needs the rail already there
                if requested is not None and not any(safe(rows, vid, requested) for rows in tables):
                    self.fail(f"domain {domain}: divider {requested} requested with the rail at VID {vid}")

                # frequency before voltage: a lower VID needs the divider already down
                if accepted_rail == domain:
                    dividers = [applied] + ([pending[0]] if pending is not None else [])
                    if not any(all(safe(rows, accepted_vid, x) for x in dividers) for rows in tables):
                        self.fail(f"domain {domain}: VID {accepted_vid} accepted with divider {dividers}")

    # ---- configuration ----------------------------------------------------------------

    async def set_limiter(self, **values: int) -> None:
        names = {
            "pl1": regmap.PMC_LIM_PL1, "pl2": regmap.PMC_LIM_PL2, "current": regmap.PMC_LIM_CURRENT,
            "temp": regmap.PMC_LIM_TEMP, "alert_level": regmap.PMC_LIM_ALERT_LEVEL,
            "min_budget": regmap.PMC_LIM_MIN_BUDGET, "max_budget": regmap.PMC_LIM_MAX_BUDGET,
            "pl1_alpha": regmap.PMC_LIM_PL1_ALPHA, "pl2_alpha": regmap.PMC_LIM_PL2_ALPHA,
        }
        gains = {
            "pl1_kp": regmap.PMC_LIM_PL1_KP, "pl1_ki": regmap.PMC_LIM_PL1_KI,
            "pl2_kp": regmap.PMC_LIM_PL2_KP, "pl2_ki": regmap.PMC_LIM_PL2_KI,
            "current_kp": regmap.PMC_LIM_CURRENT_KP, "current_ki": regmap.PMC_LIM_CURRENT_KI,
            "thermal_kp": regmap.PMC_LIM_THERMAL_KP, "thermal_ki": regmap.PMC_LIM_THERMAL_KI,
        }
        for name, value in values.items():
            if name in names:
                await self.write(names[name], value)
                setattr(self.limiter.config, name, value)
            else:
                await self.write(gains[name], value)
                self.limiter.config.gains[name] = value

    async def set_timeouts(self, ack: int = 0xFFFF, ready: int = 0xFFFF, divider: int = 0xFFFF) -> None:
        await self.write(regmap.PMC_SEQ_ACK_TIMEOUT, ack)
        await self.write(regmap.PMC_SEQ_READY_TIMEOUT, ready)
        await self.write(regmap.PMC_SEQ_DIV_TIMEOUT, divider)

    async def enable(self, lock: bool = False) -> int:
        value = regmap.PMC_CTRL_ENABLE | (regmap.PMC_CTRL_LOCK if lock else 0)
        return await self.write(regmap.PMC_GLB_CTRL, value)

    # ---- observation ------------------------------------------------------------------

    async def published(self) -> tuple[int, list[int]]:
        budget = await self.read(regmap.PMC_BUD_BUDGET)
        grants = [await self.read(regmap.PMC_BUD_GRANT(d)) for d in range(DOMAINS)]
        return budget, grants

    async def state(self, domain: int) -> dict[str, int]:
        word = await self.read(regmap.PMC_SEQ_STATE(domain))
        return {
            "applied": field_of(word, STATE_APPLIED, 5),
            "target": field_of(word, STATE_TARGET, 5),
            "busy": int(bool(word & STATE_BUSY)),
            "known": int(bool(word & STATE_KNOWN)),
            "vid_low": field_of(word, STATE_VID_LOW, 8),
            "vid_high": field_of(word, STATE_VID_HIGH, 8),
        }

    async def wait_idle(self, domains, limit: int = 30_000) -> bool:
        """Poll SEQ_STATE until every listed domain is known and not busy."""
        start = self.cycle
        while self.cycle - start < limit:
            states = [await self.state(d) for d in domains]
            if all(s["known"] and not s["busy"] for s in states):
                return True
            await self.cycles(32)
        self.fail(f"domains {list(domains)} not idle after {limit} cycles")
        return False

    async def check_settled(self, domain: int, entry: int, rows: list[Row]) -> None:
        """SEQ_STATE and the regulator and clock models at one entry."""
        state = await self.state(domain)
        row = rows[entry]
        expected = {"applied": entry, "target": entry, "busy": 0, "known": 1,
                    "vid_low": row.vid, "vid_high": row.vid}
        for key, value in expected.items():
            self.expect(state[key] == value, f"domain {domain}: SEQ_STATE.{key} {state[key]}, expected {value}")
        applied = self.env.clock_generator.applied[domain]
        vid = self.env.regulator.rails[domain].vid
        self.expect(applied == row.divider, f"domain {domain}: divider applied {applied}, expected {row.divider}")
        self.expect(vid == row.vid, f"domain {domain}: rail VID {vid}, expected {row.vid}")

    async def check_grants(self, budget_request: int, demand: list[int], hot: list[bool] | None = None) -> list[int]:
        """BUD_BUDGET and BUD_GRANT against the water-fill of the model."""
        hot = hot or [False] * DOMAINS
        expected_budget = pass_budget(budget_request, False, None, self.allocator.floor_sum)
        expected = water_fill(expected_budget, self.allocator.table, demand, hot)
        budget, grants = await self.published()
        self.expect(budget == expected_budget, f"BUD_BUDGET 0x{budget:X}, expected 0x{expected_budget:X}")
        self.expect(grants == expected, f"BUD_GRANT {[hex(g) for g in grants]}, expected {[hex(g) for g in expected]}")
        self.expect(sum(grants) <= budget, f"grants sum 0x{sum(grants):X} above budget 0x{budget:X}")
        return expected


# =============================================================================
# Stimulus helpers
# =============================================================================


def domain_table(domain: int) -> list[Row]:
    """Distinct monotonic table per domain."""
    return make_table(vid_base=16 + 2 * domain, vid_step=4, divider_base=6 + domain, divider_step=7,
                      nominal_base=0x200 + 0x40 * domain, nominal_step=0x180)


def budget_entries(weight: int = 0x1C00, cap: int = 0xFA00, floor: int = 2 * WATTS) -> list[BudgetEntry]:
    return [BudgetEntry(weight=weight, cap=cap, floor=floor) for _ in range(DOMAINS)]


async def bring_up(bench: Bench, domains, requests: dict[int, int], entries: list[BudgetEntry] | None = None,
                   max_budget: int | None = None, lock: bool = False) -> dict[int, list[Row]]:
    """Tables, requests, budget table and enable, from reset."""
    await bench.start()
    tables = {d: domain_table(d) for d in domains}
    for domain, rows in tables.items():
        await bench.program_pstate(domain, rows)
    for domain, request in requests.items():
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), request)
    mask = sum(1 << d for d in domains)
    if mask:
        outcomes = await bench.commit_pstate(mask, tables)
        for domain, outcome in outcomes.items():
            bench.expect(outcome == "done", f"domain {domain}: first P-state commit {outcome}")
    entries = entries or budget_entries()
    await bench.program_budget(entries)
    await bench.commit_budget(entries)
    if max_budget is not None:
        await bench.set_limiter(max_budget=max_budget)
    await bench.enable(lock=lock)
    return tables


def demands(bench: Bench, requests: dict[int, int]) -> list[int]:
    result = []
    for domain in range(DOMAINS):
        rows = bench.active[domain]
        result.append(0 if rows is None else rows[requests.get(domain, 0)].nominal)
    return result


def model_ticks(bench: Bench, count: int = 3) -> int:
    """Run the limiter model over zero-power ticks and return its budget."""
    result = None
    for _ in range(count):
        result = bench.limiter.estimate(0, [0] * DOMAINS, [VINV_UNKNOWN] * DOMAINS, True, 0x800,
                                        bench.allocator.floor_sum)
    return result.budget


async def settle(bench: Bench, domains, intervals: int = 3) -> None:
    """Let passes publish and every domain finish its transition."""
    for _ in range(intervals):
        await bench.next_boundary(bench.cycle + 1)
    await bench.cycles(TICK_START_DELAY + PASS_LENGTH + 20)
    await bench.wait_idle(domains)


async def check_selection(bench: Bench, requests: dict[int, int], budget: int,
                          previous: dict[int, int] | None = None) -> dict[int, int]:
    """Grants from the water-fill, then every domain at its selected entry.

    With the entries of the phase before, a raise above them must clear the
    hysteresis margin, and repeated passes with the same grants keep the
    entry they chose first.
    """
    grants = await bench.check_grants(budget, demands(bench, requests))
    entries = {}
    for domain in range(DOMAINS):
        rows = bench.active[domain]
        if rows is None:
            continue
        if previous is None:
            entries[domain] = select(rows, requests.get(domain, 0), grants[domain])
        else:
            entries[domain] = select(rows, requests.get(domain, 0), grants[domain], previous[domain],
                                     HYSTERESIS_RESET)
        await bench.check_settled(domain, entries[domain], rows)
    return entries


# =============================================================================
# P-state selection and ordering
# =============================================================================


@cocotb.test()
async def capping_pstate_selection(dut):
    """Grants to entries, raises rail first, decreases divider first, no floor visit, at the ports."""
    bench = Bench(dut)
    domains = list(range(DOMAINS))
    requests = {0: 31, 1: 20, 2: 10, 3: 5, 4: 31, 5: 15, 6: 25, 7: 0, 8: 12}
    entries = [BudgetEntry(weight=0x1000 + 0x300 * d, cap=0x3000 + 0x400 * d, floor=2 * WATTS) for d in domains]
    await bring_up(bench, domains, requests, entries, max_budget=0xC000)

    visited = {d: [0] for d in domains}
    marks = []

    def mark() -> None:
        marks.append({d: (len(bench.logs[d].divider_requests), len(bench.logs[d].rail_accepts)) for d in domains})

    async def phase(budget: int) -> None:
        await settle(bench, domains)
        previous = {d: visited[d][-1] for d in domains}
        for domain, entry in (await check_selection(bench, requests, budget, previous)).items():
            visited[domain].append(entry)
        mark()

    # first selection from the unknown point
    mark()
    budget = model_ticks(bench)
    await phase(budget)

    # lower requests: decreases from a known point
    requests = {d: max(0, r // 3) for d, r in requests.items()}
    for domain, request in requests.items():
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), request)
    await phase(budget)

    # higher requests: raises from a known point
    requests = {d: 31 for d in domains}
    for domain, request in requests.items():
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), request)
    await phase(budget)

    # lower budget: an ordinary decrease moves straight to the new grants
    await bench.set_limiter(max_budget=0x5000)
    budget = model_ticks(bench)
    await phase(budget)

    # every request of a phase belongs to its old or new entry, never to one below both
    names = ("first selection", "lower requests", "higher requests", "lower budget")
    for domain in domains:
        rows = bench.active[domain]
        log = bench.logs[domain]
        for index, name in enumerate(names):
            old, new = visited[domain][index], visited[domain][index + 1]
            begin, end = marks[index][domain], marks[index + 1][domain]
            seen = [("divider", value, rows[old].divider, rows[new].divider)
                    for _, value in log.divider_requests[begin[0]:end[0]]]
            seen += [("VID", vid, rows[old].vid, rows[new].vid) for _, vid, _ in log.rail_accepts[begin[1]:end[1]]]
            for kind, value, from_value, to_value in seen:
                if value < min(from_value, to_value):
                    bench.fail(f"domain {domain}, {name}: floor visit, {kind} {value} requested while the "
                               f"entry moved from {old} ({from_value}) to {new} ({to_value})")
                elif value not in (from_value, to_value):
                    bench.fail(f"domain {domain}, {name}: {kind} {value} requested while the entry moved "
                               f"from {old} ({from_value}) to {new} ({to_value})")
        values = [value for _, value in log.divider_requests]
        bench.expect(values[-1:] == [rows[visited[domain][-1]].divider],
                     f"domain {domain}: last divider request {values[-1:]}, entry {visited[domain][-1]}")
    lowered = sum(visited[d][-1] < visited[d][-2] for d in domains)
    bench.expect(lowered >= 5, f"only {lowered} domains lowered their entry with the budget: {visited}")
    moved = sum(len(set(v)) > 2 for v in visited.values())
    bench.expect(moved >= 5, f"only {moved} domains moved in both directions: {visited}")
    error = await bench.read(regmap.PMC_SEQ_ERROR)
    bench.expect(error == 0, f"SEQ_ERROR 0x{error:07X} in a healthy run")
    bench.finish()


# =============================================================================
# Regulator and divider errors
# =============================================================================


async def wait_for(bench: Bench, condition, limit: int, text: str) -> bool:
    start = bench.cycle
    while not condition():
        if bench.cycle - start > limit:
            bench.fail(f"{text} not seen within {limit} cycles")
            return False
        await RisingEdge(bench.dut.clk_i)
    await Timer(1, unit="ps")
    return True


async def after_next_pass(bench: Bench) -> None:
    """Past the grants of the next tick, so a request write has been selected."""
    boundary = await bench.next_boundary(bench.cycle + 1)
    await bench.to_cycle(boundary + TICK_START_DELAY + PASS_LENGTH + 40)


async def wait_error(bench: Bench, bit: int, limit: int = 5_000) -> int | None:
    """Poll SEQ_ERROR until the bit is set; returns the cycle whose value the first read that saw it returned."""
    start = bench.cycle
    while bench.cycle - start < limit:
        value, cycle = await bench.read_at(regmap.PMC_SEQ_ERROR)
        if value >> bit & 1:
            return cycle
    bench.fail(f"SEQ_ERROR bit {bit} not set within {limit} cycles")
    return None


@cocotb.test()
async def capping_ack_timeout(dut):
    """Missing acknowledge: error, interrupt, rails blocked, divider down runs, late acks."""
    bench = Bench(dut)
    domains = [0, 1]
    requests = {0: 4, 1: 4}
    tables = await bring_up(bench, domains, requests, max_budget=0x3000)
    rows = tables[0]
    budget = model_ticks(bench)
    await settle(bench, domains)
    await check_selection(bench, requests, budget)

    timeout = 200
    await bench.set_timeouts(ack=timeout)
    await bench.write(regmap.PMC_GLB_INT_ENABLE, 1 << INT["VR_TIMEOUT"])
    bench.env.regulator.withhold_ack.add(0)
    log = bench.logs[0]
    accepted_before = len(log.rail_accepts)

    # raise that is never acknowledged
    await bench.write(regmap.PMC_SEQ_REQUEST(0), 20)
    await wait_for(bench, lambda: len(log.rail_accepts) > accepted_before, 3_000, "rail 0 request")
    accept_cycle, timed_vid, timed_tag = log.rail_accepts[-1]
    irq_count = len(bench.irq_rises)
    seen = await wait_error(bench, ERROR_ACK + 0, timeout + 2_000)
    if seen is not None:
        bench.expect(seen >= accept_cycle + timeout + 1,
                     f"acknowledge timeout seen in cycle {seen}, accepted in {accept_cycle}, T {timeout}")
    status = await bench.read(regmap.PMC_GLB_INT_STATUS)
    bench.expect(status >> INT["VR_TIMEOUT"] & 1, "INT_STATUS.VR_TIMEOUT not set")
    bench.expect(len(bench.irq_rises) > irq_count, "irq_o did not rise for VR_TIMEOUT")
    if len(bench.irq_rises) > irq_count:
        bench.expect(bench.irq_rises[irq_count] == accept_cycle + timeout + 3,
                     f"irq_o rose in cycle {bench.irq_rises[irq_count]}, expected {accept_cycle + timeout + 3}")

    # blocked rail, divider decreases still run
    timeout_cycle = bench.cycle
    divider_count = len(log.divider_requests)
    await bench.write(regmap.PMC_SEQ_REQUEST(0), 1)
    goal = select(rows, 1, bench.allocator.grants[0] if bench.allocator.grants[0] else 0xFFFF)
    await after_next_pass(bench)
    await bench.cycles(100)
    lowered = [value for cycle, value in log.divider_requests[divider_count:]]
    bench.expect(any(value < rows[4].divider for value in lowered),
                 f"no divider decrease while the rail error is set (requests {lowered})")
    blocked = [a for a in log.rail_accepts if a[0] > accept_cycle]
    bench.expect(not blocked, f"rail 0 requests while its timeout bit is set: {blocked}")
    state = await bench.state(0)
    bench.expect(state["vid_high"] >= timed_vid, f"range {state} lost the timed-out VID {timed_vid}")

    # clear, a newer request, then the late acknowledge of the old one
    await bench.set_timeouts(ack=0xFFFF)
    bad_before = await bench.read(regmap.PMC_SEQ_BAD_ACK)

    # the retry can be accepted before the read of SEQ_ERROR completes, so count from the clear
    accepted_before = len(log.rail_accepts)
    await bench.write(regmap.PMC_SEQ_ERROR, 1 << (ERROR_ACK + 0))
    error = await bench.read(regmap.PMC_SEQ_ERROR)
    bench.expect(not error & 1, f"SEQ_ERROR 0x{error:X} after the W1C clear")
    await wait_for(bench, lambda: len(log.rail_accepts) > accepted_before, 3_000, "rail 0 request after the clear")
    bench.env.regulator.inject_ack(0, timed_tag)
    await bench.cycles(10)
    bad_after = await bench.read(regmap.PMC_SEQ_BAD_ACK)
    bench.expect(bad_after == bad_before + 1, f"late acknowledge counted {bad_after - bad_before} times, expected 1")
    status = await bench.read(regmap.PMC_GLB_INT_STATUS)
    bench.expect(status >> INT["VR_BAD_ACK"] & 1, "INT_STATUS.VR_BAD_ACK not set by the late acknowledge")

    # the newest request completes
    bench.env.regulator.withhold_ack.clear()
    await bench.wait_idle([0])
    await bench.check_settled(0, select(rows, 1, (await bench.published())[1][0]), rows)
    LOG.info("timeout at %d, goal %d", timeout_cycle, goal)
    bench.finish()


@cocotb.test()
async def capping_late_ack_taken(dut):
    """An acknowledge after its own timeout, with no newer request, still collapses the range."""
    bench = Bench(dut)
    tables = await bring_up(bench, [0], {0: 3}, max_budget=0x3000)
    await settle(bench, [0])
    await bench.set_timeouts(ack=150)
    bench.env.regulator.withhold_ack.add(0)
    log = bench.logs[0]
    count = len(log.rail_accepts)
    await bench.write(regmap.PMC_SEQ_REQUEST(0), 12)
    await wait_for(bench, lambda: len(log.rail_accepts) > count, 3_000, "rail 0 request")
    _, vid, _ = log.rail_accepts[-1]
    await wait_error(bench, ERROR_ACK + 0)
    bad_before = await bench.read(regmap.PMC_SEQ_BAD_ACK)
    bench.env.regulator.withhold_ack.clear()
    await bench.cycles(40)
    state = await bench.state(0)
    bench.expect(state["vid_low"] == vid and state["vid_high"] == vid,
                 f"late matching acknowledge did not collapse the range to {vid}: {state}")
    bad_after = await bench.read(regmap.PMC_SEQ_BAD_ACK)
    bench.expect(bad_after == bad_before, "a matching late acknowledge was counted as bad")
    await bench.write(regmap.PMC_SEQ_ERROR, 1 << ERROR_ACK)
    await bench.set_timeouts()
    await bench.wait_idle([0])
    grant = (await bench.published())[1][0]
    await bench.check_settled(0, select(tables[0], 12, grant), tables[0])
    bench.finish()


@cocotb.test()
async def capping_ready_timeout(dut):
    """The regulator holds ready low: ready timeout, then the queued request completes."""
    bench = Bench(dut)
    tables = await bring_up(bench, [2], {2: 3}, max_budget=0x3000)
    await settle(bench, [2])
    await bench.set_timeouts(ready=100)
    bench.env.regulator.hold_ready = True
    await bench.write(regmap.PMC_SEQ_REQUEST(2), 14)
    seen = await wait_error(bench, ERROR_READY + 2, 3_000)
    error = await bench.read(regmap.PMC_SEQ_ERROR)
    bench.expect(error == 1 << (ERROR_READY + 2), f"SEQ_ERROR 0x{error:07X}, expected the ready bit of domain 2")
    status = await bench.read(regmap.PMC_GLB_INT_STATUS)
    bench.expect(status >> INT["VR_TIMEOUT"] & 1, "INT_STATUS.VR_TIMEOUT not set by the ready timeout")
    LOG.info("ready timeout seen at %s", seen)

    # the request stays on the channel and is accepted once ready returns
    bench.expect(as_int(dut.vr_req_valid_o) == 1, "request withdrawn after the ready timeout")
    count = len(bench.logs[2].rail_accepts)
    bench.env.regulator.hold_ready = False
    await wait_for(bench, lambda: len(bench.logs[2].rail_accepts) > count, 200, "acceptance after ready returns")
    await bench.write(regmap.PMC_SEQ_ERROR, 1 << (ERROR_READY + 2))
    await bench.set_timeouts()
    await bench.wait_idle([2])
    grant = (await bench.published())[1][2]
    await bench.check_settled(2, select(tables[2], 14, grant), tables[2])
    bench.finish()


@cocotb.test()
async def capping_divider_timeout(dut):
    """Missing divider acknowledge: error, fallback skip ratio, decreases still run."""
    bench = Bench(dut)
    tables = await bring_up(bench, [1], {1: 20}, max_budget=0x3000)
    rows = tables[1]
    await settle(bench, [1])
    fallback = await bench.read(regmap.PMC_DRP_FALLBACK)
    bench.expect(fallback == regmap.PMC_DRP_FALLBACK_RESET, f"DRP_FALLBACK 0x{fallback:X}")
    bench.expect(bench.skip_ratio[1] == 0, f"skip ratio {bench.skip_ratio[1]} before the error")

    await bench.set_timeouts(divider=100)
    await bench.write(regmap.PMC_GLB_INT_ENABLE, 1 << INT["DIV_TIMEOUT"])
    bench.env.clock_generator.withhold.add(1)
    await bench.write(regmap.PMC_SEQ_REQUEST(1), 10)
    await wait_error(bench, ERROR_DIV + 1, 3_000)
    status = await bench.read(regmap.PMC_GLB_INT_STATUS)
    bench.expect(status >> INT["DIV_TIMEOUT"] & 1, "INT_STATUS.DIV_TIMEOUT not set")
    await bench.cycles(4)
    bench.expect(bench.skip_ratio[1] == fallback,
                 f"skip_ratio_o[1] {bench.skip_ratio[1]} with the divider error set, expected {fallback}")
    bench.expect(all(bench.skip_ratio[c] == 0 for c in range(CLUSTERS) if c != 1),
                 f"other clusters skip {bench.skip_ratio}")

    # a further decrease still runs, a raise does not
    log = bench.logs[1]
    count = len(log.divider_requests)
    await bench.write(regmap.PMC_SEQ_REQUEST(1), 4)
    await after_next_pass(bench)
    values = [value for _, value in log.divider_requests[count:]]
    bench.expect(any(value == rows[4].divider for value in values),
                 f"divider decrease to {rows[4].divider} not requested with the error set ({values})")
    count = len(log.divider_requests)
    await bench.write(regmap.PMC_SEQ_REQUEST(1), 25)
    await after_next_pass(bench)
    await bench.cycles(300)
    raises = [value for _, value in log.divider_requests[count:] if value > rows[4].divider]
    bench.expect(not raises, f"divider raised while the divider error is set ({raises})")

    # clear, the cluster leaves the fallback and the raise completes
    bench.env.clock_generator.withhold.clear()
    await bench.set_timeouts()
    await bench.write(regmap.PMC_SEQ_ERROR, 1 << (ERROR_DIV + 1))
    await bench.wait_idle([1])
    await bench.cycles(4)
    bench.expect(bench.skip_ratio[1] == 0, f"skip_ratio_o[1] {bench.skip_ratio[1]} after the clear")
    grant = (await bench.published())[1][1]
    await bench.check_settled(1, select(rows, 25, grant), rows)
    bench.finish()


# =============================================================================
# P-state commits
# =============================================================================


def shifted_table(rows: list[Row], vid_shift: int, divider_shift: int) -> list[Row]:
    """Same nominal powers, every VID and divider moved by a constant."""
    return [Row(vid=row.vid + vid_shift, divider=row.divider + divider_shift, nominal=row.nominal,
                vsq=row.vsq, vinv=row.vinv) for row in rows]


async def commit_with_irq(bench: Bench, domain: int, rows: list[Row]) -> tuple[str, int | None]:
    """Commit one domain with only PST_DONE enabled; returns the outcome and the answer cycle."""
    await bench.write(regmap.PMC_GLB_INT_STATUS, MASK32)
    await bench.write(regmap.PMC_GLB_INT_ENABLE, 1 << INT["PST_DONE"])
    rises = len(bench.irq_rises)
    outcome = (await bench.commit_pstate(1 << domain, {domain: rows}))[domain]
    answer = bench.irq_rises[rises] - 2 if len(bench.irq_rises) > rises else None
    await bench.write(regmap.PMC_GLB_INT_ENABLE, 0)
    await bench.write(regmap.PMC_GLB_INT_STATUS, MASK32)
    return outcome, answer


@cocotb.test()
async def capping_commit_in_flight(dut):
    """A commit written during a slow rail ramp completes and lands on the new table."""
    bench = Bench(dut, regulator=RegulatorConfig(cycles_per_step=20))
    tables = await bring_up(bench, [0], {0: 2}, max_budget=0x3000)
    await settle(bench, [0])
    log = bench.logs[0]
    count = len(log.rail_accepts)
    await bench.write(regmap.PMC_SEQ_REQUEST(0), 25)
    await wait_for(bench, lambda: len(log.rail_accepts) > count, 3_000, "rail 0 request of the raise")
    new_rows = shifted_table(tables[0], 2, -1)
    await bench.program_pstate(0, new_rows)
    ramp_busy = bench.env.regulator.rails[0].target is not None
    bench.expect(ramp_busy, "the rail ramp ended before the commit was written; the case was not exercised")
    outcome = (await bench.commit_pstate(1, {0: new_rows}))[0]
    bench.expect(outcome == "done", f"commit during a transition answered {outcome}")
    await bench.wait_idle([0], 60_000)
    grant = (await bench.published())[1][0]
    await bench.check_settled(0, select(new_rows, 25, grant), new_rows)
    bench.finish()


@cocotb.test()
async def capping_commit_entry_in_force(dut):
    """Commits that move the row in force: divider down and rail up before the flip, the rest after."""
    bench = Bench(dut)
    tables = await bring_up(bench, [0], {0: 10}, max_budget=0x3000)
    rows = tables[0]
    await settle(bench, [0])
    await bench.check_settled(0, 10, rows)
    clock, regulator = bench.env.clock_generator, bench.env.regulator

    # new row lower divider, higher VID: both moves before the flip
    higher = shifted_table(rows, 3, -2)
    await bench.program_pstate(0, higher)
    divider_mark, rail_mark = len(clock.acks), len(regulator.acks)
    request_mark, accept_mark = len(bench.logs[0].divider_requests), len(bench.logs[0].rail_accepts)
    outcome, answer = await commit_with_irq(bench, 0, higher)
    bench.expect(outcome == "done", f"commit to a higher row answered {outcome}")
    await bench.wait_idle([0])
    divider_acks = [c for c, d, v in clock.acks[divider_mark:] if d == 0 and v == higher[10].divider]
    rail_acks = [c for c, r, _ in regulator.acks[rail_mark:] if r == 0]
    bench.expect(bool(divider_acks) and bool(rail_acks), f"moves missing: divider {divider_acks}, rail {rail_acks}")
    if answer is not None and divider_acks and rail_acks:
        bench.expect(answer >= divider_acks[0] and answer >= rail_acks[0],
                     f"flip in cycle {answer} before divider ack {divider_acks[0]} or rail ack {rail_acks[0]}")
    bench.expect(answer is not None, "no PST_DONE interrupt seen")
    requests = bench.logs[0].divider_requests[request_mark:]
    bench.expect([v for _, v in requests] == [higher[10].divider],
                 f"divider requests {requests}, expected one down to {higher[10].divider}")
    accepts = bench.logs[0].rail_accepts[accept_mark:]
    bench.expect([v for _, v, _ in accepts] == [higher[10].vid], f"rail requests {accepts}, expected {higher[10].vid}")
    await bench.check_settled(0, 10, higher)

    # new row higher divider, lower VID: flip first, divider up, then rail down
    lower = shifted_table(rows, -3, 2)
    await bench.program_pstate(0, lower)
    divider_mark = len(clock.acks)
    request_mark, accept_mark = len(bench.logs[0].divider_requests), len(bench.logs[0].rail_accepts)
    outcome, answer = await commit_with_irq(bench, 0, lower)
    bench.expect(outcome == "done", f"commit to a lower row answered {outcome}")
    await bench.wait_idle([0])
    requests = bench.logs[0].divider_requests[request_mark:]
    accepts = bench.logs[0].rail_accepts[accept_mark:]
    bench.expect([v for _, v in requests] == [lower[10].divider], f"divider requests {requests}")
    bench.expect([v for _, v, _ in accepts] == [lower[10].vid], f"rail requests {accepts}")
    divider_acks = [c for c, d, v in clock.acks[divider_mark:] if d == 0 and v == lower[10].divider]
    # Spec question: the rail rule only needs the divider settled at or below the
    # wanted one, so the rail may go down in the cycle of the divider raise. Both
    # are only required to follow the flip.
    if answer is not None and requests and accepts:
        bench.expect(answer < requests[0][0], f"divider raised in cycle {requests[0][0]} before the flip {answer}")
        bench.expect(answer < accepts[0][0], f"rail lowered in cycle {accepts[0][0]} before the flip {answer}")
        LOG.info("flip %d, divider up %d, divider ack %s, rail down %d", answer, requests[0][0],
                 divider_acks[:1], accepts[0][0])
    await bench.check_settled(0, 10, lower)
    bench.finish()


@cocotb.test()
async def capping_commit_timeout_fails(dut):
    """R3: a commit whose rail request times out fails, keeps the old table, reopens the shadow."""
    bench = Bench(dut)
    tables = await bring_up(bench, [0], {0: 10}, max_budget=0x3000)
    rows = tables[0]
    await settle(bench, [0])
    await bench.set_timeouts(ack=200)
    bench.env.regulator.withhold_ack.add(0)
    higher = shifted_table(rows, 3, -2)
    await bench.program_pstate(0, higher)
    await bench.write(regmap.PMC_GLB_INT_STATUS, MASK32)
    outcome = (await bench.commit_pstate(1, {0: higher}))[0]
    bench.expect(outcome == "failed", f"commit with a timed-out rail request answered {outcome}")
    status = await bench.read(regmap.PMC_GLB_INT_STATUS)
    bench.expect(status >> INT["PST_FAILED"] & 1, "INT_STATUS.PST_FAILED not set")
    valid = await bench.read(regmap.PMC_GLB_TABLE_VALID)
    bench.expect(valid & 1, "TABLE_VALID of domain 0 lost after a failed commit")
    error = await bench.read(regmap.PMC_SEQ_ERROR)
    bench.expect(error & 1, f"SEQ_ERROR 0x{error:X} without the acknowledge bit")

    # shadow open again, holding what was written
    word0 = await bench.read(regmap.PMC_PSTATE_W0(0, 10))
    bench.expect(word0 == higher[10].words()[0], f"shadow entry 10 reads 0x{word0:08X}")
    await bench.write(regmap.PMC_PSTATE_W0(0, 31), higher[31].words()[0])

    # back on the old table once the error is cleared
    bench.env.regulator.withhold_ack.clear()
    await bench.set_timeouts()
    await bench.write(regmap.PMC_SEQ_ERROR, 1)
    await bench.wait_idle([0])
    await bench.check_settled(0, 10, rows)
    await bench.write(regmap.PMC_SEQ_REQUEST(0), 12)
    await settle(bench, [0], 2)
    await bench.check_settled(0, 12, rows)
    bench.finish()


# =============================================================================
# Pass timeline
# =============================================================================


def tick_request(bench: Bench, loop_floor_sum: int, issue_floor_sum: int, clamped: bool) -> int:
    """Budget of a zero-power tick from a copy of the limiter model, alert clamp as given."""
    model = copy.deepcopy(bench.limiter)
    model.alert_level = clamped
    result = model.estimate(0, [0] * DOMAINS, [VINV_UNKNOWN] * DOMAINS, True, 0x800, loop_floor_sum,
                            issue_floor_sum)
    return result.budget


def alert_request(bench: Bench, floor_sum: int) -> int:
    """Budget of an alert pass from a copy of the limiter model."""
    return copy.deepcopy(bench.limiter).alert_edge(floor_sum).budget


class Poller:
    """Back-to-back reads of BUD_BUDGET and the grants, with the cycles whose values they return."""

    def __init__(self, bench: Bench, domains: list[int]) -> None:
        self.bench = bench
        self.targets = [("budget", regmap.PMC_BUD_BUDGET)] + [(d, regmap.PMC_BUD_GRANT(d)) for d in domains]
        self.samples: list[tuple[int, object, int]] = []
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self) -> None:
        index = 0
        while self.running:
            name, offset = self.targets[index % len(self.targets)]
            value, cycle = await self.bench.read_at(offset)
            self.samples.append((cycle, name, value))
            index += 1

    async def stop(self) -> None:
        self.running = False
        await self.task


def compare(bench: Bench, samples, timeline: list[Publication], label: str) -> int:
    """Every sample against the pair in force in the cycle whose value it returned."""
    mismatches = 0
    for cycle, name, value in samples:
        state = pair_at(timeline, cycle)
        expected = state.budget if name == "budget" else state.grants[name]
        if value != expected:
            mismatches += 1
            if mismatches <= 4:
                bench.fail(f"{label}: {name} read 0x{value:X} in cycle {cycle}, expected 0x{expected:X}")
    return mismatches


# =============================================================================
# Alert, floors and the grant sum
# =============================================================================

ALERT_LEVEL = 0x2800
ALERT_HOLD = 60


@cocotb.test()
async def capping_alert_every_phase(dut):
    """Alert raised and released at each phase of a 256-cycle interval, pin to grants."""
    bench = Bench(dut)
    domains = list(range(4))
    requests = {d: 31 for d in domains}
    entries = [BudgetEntry(weight=0x1C00, cap=0x4000, floor=2 * WATTS) for _ in range(DOMAINS)]
    await bench.start()
    await bench.write(regmap.PMC_PWE_INTERVAL, 256)
    tables = {d: domain_table(d) for d in domains}
    for domain, rows in tables.items():
        await bench.program_pstate(domain, rows)
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), requests[domain])
    await bench.commit_pstate(sum(1 << d for d in domains), tables)
    await bench.program_budget(entries)
    await bench.commit_budget(entries)
    await bench.set_limiter(max_budget=0xC000, alert_level=ALERT_LEVEL)
    await bench.enable()
    await bench.write(regmap.PMC_GLB_INT_ENABLE, 1 << INT["ALERT"])
    for _ in range(4):
        await bench.next_boundary(bench.cycle + 1)
    lengths = {b - a for a, b in zip(bench.boundaries[-3:], bench.boundaries[-2:])}
    bench.expect(lengths == {256}, f"interval lengths {lengths} after PWE_INTERVAL = 256")

    demand = demands(bench, requests)
    top = model_ticks(bench)
    steady = Publication(0, top, water_fill(top, bench.allocator.table, demand, [False] * DOMAINS))
    phases = range(0, 256, int(os.environ.get("PMC_ALERT_PHASE_STEP", "1")))
    for phase in phases:
        boundary = await bench.next_boundary(bench.cycle + 1)
        target = boundary + phase if boundary + phase - 4 > bench.cycle else boundary + 256 + phase
        await bench.to_cycle(target - 2)
        poller = Poller(bench, [0, 3])
        irq_mark = len(bench.irq_rises)
        await bench.env.alert.drive(1)
        pin_cycle = bench.cycle
        await bench.cycles(ALERT_HOLD)
        await bench.env.alert.drive(0)
        release_cycle = bench.cycle
        await bench.to_cycle(pin_cycle + 2 * 256 + 20)
        await poller.stop()

        # ticks near the alert and the passes they start
        alert_start = pin_cycle + ALERT_START_DELAY
        synced = (pin_cycle + 2, release_cycle + 2)
        starts = []
        floor_sum = bench.allocator.floor_sum
        for b in bench.boundaries:
            tick = b + TICK_START_DELAY
            if not alert_start - 2 * 256 <= tick <= pin_cycle + 2 * 256:
                continue
            clamped = synced[0] <= tick - 1 < synced[1]
            request = tick_request(bench, floor_sum, floor_sum, clamped)
            # an alert edge in the issue cycle turns the tick pass into an alert pass
            starts.append(PassStart(tick, request, tick == alert_start, bench.allocator.table, demand))
        if all(s.cycle != alert_start for s in starts):
            request = alert_request(bench, floor_sum)
            starts.append(PassStart(alert_start, request, True, bench.allocator.table, demand))
        timeline = publications(starts, steady, in_force=True)
        compare(bench, poller.samples, timeline, f"phase {phase}")
        budgets = {value for _, name, value in poller.samples if name == "budget"}
        bench.expect({top, ALERT_LEVEL} <= budgets, f"phase {phase}: budgets read {sorted(budgets)} miss the drop")

        # the interrupt follows the synchronizer
        if len(bench.irq_rises) > irq_mark:
            bench.expect(bench.irq_rises[irq_mark] == pin_cycle + 5,
                         f"phase {phase}: irq_o rose in cycle {bench.irq_rises[irq_mark]}, pin in {pin_cycle}")
        else:
            bench.fail(f"phase {phase}: no ALERT interrupt")
        await bench.write(regmap.PMC_GLB_INT_STATUS, 1 << INT["ALERT"])
        if len(bench.failures) > 20:
            break
    bench.finish()


async def check_limiter(bench: Bench, label: str) -> None:
    """LIM_BUDGET and LIM_STATUS against the limiter model after its last tick."""
    budget = await bench.read(regmap.PMC_LIM_BUDGET)
    status = await bench.read(regmap.PMC_LIM_STATUS)
    model = bench.limiter
    expected_status = model.reason | int(model.floor_bind) << 3 | int(model.alert_level) << 4
    bench.expect(budget == model.last_budget, f"{label}: LIM_BUDGET 0x{budget:X}, expected 0x{model.last_budget:X}")
    bench.expect(status == expected_status, f"{label}: LIM_STATUS 0x{status:X}, expected 0x{expected_status:X}")
    for offset, name, value in ((regmap.PMC_LIM_PL1_AVERAGE, "LIM_PL1_AVERAGE", model.pl1_average),
                                (regmap.PMC_LIM_PL2_AVERAGE, "LIM_PL2_AVERAGE", model.pl2_average),
                                (regmap.PMC_LIM_CURRENT_NOW, "LIM_CURRENT_NOW", model.current)):
        seen = await bench.read(offset)
        bench.expect(seen == value, f"{label}: {name} 0x{seen:X}, expected 0x{value:X}")


@cocotb.test()
async def capping_floors_and_refusal(dut):
    """Floors at and above the minimum budget, a refused commit, grants within the budget."""
    bench = Bench(dut)
    domains = [0, 1]
    requests = {0: 31, 1: 31}
    at_minimum = [BudgetEntry(0x1C00, 0x4000, 0x80 if d == 0 else 0x40) for d in range(DOMAINS)]
    await bring_up(bench, domains, requests, at_minimum, max_budget=0x200)
    bench.expect(bench.allocator.floor_sum == regmap.PMC_LIM_MIN_RESET, "floors do not sum to the minimum")
    budget = model_ticks(bench)
    await settle(bench, domains)
    await check_selection(bench, requests, budget)
    await check_limiter(bench, "floors at the minimum")
    floor_sum = await bench.read(regmap.PMC_BUD_FLOOR_SUM)
    bench.expect(floor_sum == 0x280, f"BUD_FLOOR_SUM 0x{floor_sum:X}")

    # floors above the minimum bind the budget
    await bench.write(regmap.PMC_GLB_INT_ENABLE, 1 << INT["FLOOR_BIND"])
    above = [BudgetEntry(0x1C00, 0x4000, 0xE0) for _ in range(DOMAINS)]
    await bench.program_budget(above)
    await bench.commit_budget(above)
    budget = model_ticks(bench)
    await settle(bench, domains)
    await check_selection(bench, requests, budget)
    await check_limiter(bench, "floors above the minimum")
    status = await bench.read(regmap.PMC_GLB_INT_STATUS)
    bench.expect(status >> INT["FLOOR_BIND"] & 1, "INT_STATUS.FLOOR_BIND not set")

    # a floor above its cap is refused and changes nothing
    grants_before = await bench.published()
    refused = [BudgetEntry(0x1C00, 0x4000, 0x100) for _ in range(DOMAINS)]
    refused[5] = BudgetEntry(0x1C00, 0x0C0, 0x100)
    await bench.program_budget(refused)
    outcome = await bench.commit_budget(refused)
    bench.expect(outcome == "refused", f"floor above cap answered {outcome}")
    status = await bench.read(regmap.PMC_GLB_INT_STATUS)
    bench.expect(status >> INT["TBL_REFUSED"] & 1, "INT_STATUS.TBL_REFUSED not set")
    floor_sum = await bench.read(regmap.PMC_BUD_FLOOR_SUM)
    bench.expect(floor_sum == 9 * 0xE0, f"BUD_FLOOR_SUM 0x{floor_sum:X} after a refused commit")
    await settle(bench, domains, 2)
    grants_after = await bench.published()
    bench.expect(grants_after == grants_before, f"grants moved after a refused commit: {grants_before} {grants_after}")
    await check_selection(bench, requests, budget)
    bench.finish()


@cocotb.test()
async def capping_floor_commit_before_tick(dut):
    """R4: floors raised just before a tick, with and without an alert pass at the boundary."""
    bench = Bench(dut)
    domains = list(range(4))
    requests = {d: 31 for d in domains}
    low = [BudgetEntry(0x1C00, 0x4000, 2 * WATTS) for _ in range(DOMAINS)]
    high = [BudgetEntry(0x1C00, 0x4000, 5 * WATTS) for _ in range(DOMAINS)]
    await bring_up(bench, domains, requests, low, max_budget=0x1800)
    await bench.set_limiter(alert_level=0x600)
    for _ in range(3):
        await bench.next_boundary(bench.cycle + 1)
    demand = demands(bench, requests)
    top = model_ticks(bench)
    current = low

    cases = [(offset, alert) for offset in (-1, 0, 1, 2, 3, 5, 8) for alert in (None, 3, 2)]
    for offset, alert in cases:
        new = high if current is low else low
        for domain, entry in enumerate(new):
            await bench.write(regmap.PMC_BUD_FLOOR(domain), entry.floor)
        previous = await bench.next_boundary(bench.cycle + 1)
        boundary = previous + 400
        steady_budget = pass_budget(top, False, None, sum(e.floor for e in current))
        steady = Publication(0, steady_budget, water_fill(steady_budget, current, demand, [False] * DOMAINS))
        poller = Poller(bench, [0, 2])
        await bench.to_cycle(boundary - offset - 2)
        commit_cycle = await bench.write(regmap.PMC_GLB_TBL_COMMIT, regmap.PMC_TBL_BUDGET)
        pin_cycle = None
        if alert is not None:
            await bench.to_cycle(boundary - alert - 1)
            await bench.env.alert.drive(1)
            pin_cycle = bench.cycle
        await bench.to_cycle(boundary + 30)
        if alert is not None:
            await bench.env.alert.drive(0)
            release_cycle = bench.cycle
        await bench.to_cycle(boundary + 400 + 200)
        await poller.stop()

        # commit point and the passes around it
        applied = boundary if commit_cycle + 1 <= boundary else boundary + 400
        done = await bench.read(regmap.PMC_GLB_TBL_DONE)
        bench.expect(done & regmap.PMC_TBL_BUDGET, f"offset {offset}: budget commit not done")
        await bench.write(regmap.PMC_GLB_TBL_DONE, regmap.PMC_TBL_BUDGET)

        def floor_sum_at(cycle: int) -> int:
            return sum(e.floor for e in table_at(cycle))

        def table_at(cycle: int) -> list[BudgetEntry]:
            return new if cycle >= applied + 1 else current

        starts = []
        for b in (previous, boundary, boundary + 400):
            estimate = b + ESTIMATE_DELAY
            tick = b + TICK_START_DELAY
            clamped = alert is not None and pin_cycle + 2 <= tick - 1 < release_cycle + 2
            request = tick_request(bench, floor_sum_at(estimate + LOOP_FLOOR_DELAY),
                                   floor_sum_at(estimate + ISSUE_FLOOR_DELAY), clamped)
            edge = alert is not None and tick == pin_cycle + ALERT_START_DELAY
            starts.append(PassStart(tick, request, edge, table_at(tick), demand))
        if alert is not None:
            start = pin_cycle + ALERT_START_DELAY
            request = alert_request(bench, floor_sum_at(start - 2))
            if all(s.cycle != start for s in starts):
                starts.append(PassStart(start, request, True, table_at(start), demand))
        timeline = publications(starts, steady, in_force=True)
        for publication in timeline:
            if sum(publication.grants) > publication.budget:
                bench.fail(f"model publishes grants above the budget at {publication.cycle}")
        compare(bench, poller.samples, timeline, f"offset {offset} alert {alert}")
        bench.allocator.table = [BudgetEntry(e.weight, e.cap, e.floor) for e in new]
        current = new
        LOG.info("offset %d alert %s: commit at %d, boundary %d, applied %d", offset, alert, commit_cycle,
                 boundary, applied)
    bench.finish()


# =============================================================================
# Review cases
# =============================================================================


@cocotb.test()
async def capping_lower_grant_while_waiting(dut):
    """R1: a lower grant lowers the divider at once during a rail raise or a pending commit."""
    bench = Bench(dut)
    domains = [0, 1]
    requests = {0: 5, 1: 10}
    tables = await bring_up(bench, domains, requests, max_budget=0xC000)
    await settle(bench, domains)
    await check_selection(bench, requests, model_ticks(bench))
    regulator = bench.env.regulator

    # raise waiting for its acknowledge
    regulator.withhold_ack.add(0)
    log = bench.logs[0]
    count = len(log.rail_accepts)
    requests[0] = 25
    await bench.write(regmap.PMC_SEQ_REQUEST(0), 25)
    await wait_for(bench, lambda: len(log.rail_accepts) > count, 3_000, "rail 0 raise request")
    divider_mark = len(log.divider_requests)
    await bench.set_limiter(max_budget=0x1000)
    budget = model_ticks(bench)
    grant = water_fill(max(budget, bench.allocator.floor_sum), bench.allocator.table,
                       demands(bench, requests), [False] * DOMAINS)[0]
    goal = select(tables[0], 25, grant)
    bench.expect(goal < 5, f"stimulus: grant 0x{grant:X} selects entry {goal}, not below 5")
    await after_next_pass(bench)
    lowered = [(c, v) for c, v in log.divider_requests[divider_mark:] if v < tables[0][5].divider]
    bench.expect(bool(lowered), "divider not lowered while the rail raise waits for its acknowledge")
    bench.expect(0 in regulator.withhold_ack and regulator.rails[0].target is not None,
                 "the raise was acknowledged, so the case was not exercised")
    regulator.withhold_ack.clear()
    await settle(bench, domains)
    await check_selection(bench, requests, budget)

    # commit waiting for its flip
    await bench.set_limiter(max_budget=0xC000)
    bench.limiter.disabled()
    await bench.write(regmap.PMC_GLB_CTRL, 0)
    await bench.enable()
    budget = model_ticks(bench)
    await settle(bench, domains)
    entries = await check_selection(bench, requests, budget)
    entry = entries[1]
    higher = shifted_table(tables[1], 3, -2)
    await bench.program_pstate(1, higher)
    regulator.withhold_ack.add(1)
    bench.pending[1] = higher
    log = bench.logs[1]
    count = len(log.rail_accepts)
    await bench.write(regmap.PMC_GLB_PST_COMMIT, 1 << 1)
    await wait_for(bench, lambda: len(log.rail_accepts) > count, 3_000, "rail 1 request of the commit")
    await bench.cycles(50)
    divider_mark = len(log.divider_requests)
    await bench.set_limiter(max_budget=0x0C00)
    budget = model_ticks(bench)
    await after_next_pass(bench)
    pending = await bench.read(regmap.PMC_GLB_PST_COMMIT)
    bench.expect(pending >> 1 & 1, "commit of domain 1 no longer pending, so the case was not exercised")
    lowered = [(c, v) for c, v in log.divider_requests[divider_mark:] if v < higher[entry].divider]
    bench.expect(bool(lowered), "divider not lowered while the commit waits for its flip")
    regulator.withhold_ack.clear()
    start = bench.cycle
    while await bench.read(regmap.PMC_GLB_PST_COMMIT) & 2 and bench.cycle - start < 20_000:
        await bench.cycles(16)
    outcome = (await bench.pstate_outcomes(1 << 1, {1: higher}))[1]
    bench.expect(outcome == "done", f"commit after the lower grant answered {outcome}")
    await settle(bench, domains)
    await check_selection(bench, requests, budget)
    bench.finish()


def cheap_table(domain: int) -> list[Row]:
    return make_table(vid_base=10 + domain, vid_step=4, divider_base=4 + domain, divider_step=7,
                      nominal_base=0x100, nominal_step=0x40)


@cocotb.test()
async def capping_nine_domains_two_rails(dut):
    """R5: nine raises at once through two rails; the acknowledge timer starts at acceptance."""
    ramp_step = 3
    bench = Bench(dut, regulator=RegulatorConfig(cycles_per_step=ramp_step))
    domains = list(range(DOMAINS))
    requests = {d: 2 for d in domains}
    await bench.start()
    tables = {d: cheap_table(d) for d in domains}
    for domain, rows in tables.items():
        await bench.program_pstate(domain, rows)
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), requests[domain])
    await bench.commit_pstate((1 << DOMAINS) - 1, tables)
    entries = budget_entries(cap=0x4000)
    await bench.program_budget(entries)
    await bench.commit_budget(entries)
    await bench.enable()
    budget = model_ticks(bench)
    await settle(bench, domains)
    await check_selection(bench, requests, budget)

    # every domain raises in the same selection
    ramp = 4 + ramp_step * (tables[0][28].vid - tables[0][2].vid)
    timeout = ramp + ramp // 2
    await bench.set_timeouts(ack=timeout)
    requests = {d: 28 for d in domains}
    for domain in domains:
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), 28)
    await settle(bench, domains)
    error = await bench.read(regmap.PMC_SEQ_ERROR)
    bench.expect(error == 0, f"SEQ_ERROR 0x{error:07X} with healthy rails and a timeout of {timeout} > ramp {ramp}")
    await check_selection(bench, requests, budget)
    accepts = sorted(a[0] for d in domains for a in bench.logs[d].rail_accepts[-1:])
    bench.expect(accepts[-1] - accepts[0] > timeout,
                 f"acceptances spread over {accepts[-1] - accepts[0]} cycles, not past one timeout")

    # ready held low: every queued rail request raises the ready timeout
    await bench.set_timeouts(ready=100)
    bench.env.regulator.hold_ready = True
    requests = {d: 2 for d in domains}
    for domain in domains:
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), 2)
    await after_next_pass(bench)
    await bench.cycles(400)
    error = await bench.read(regmap.PMC_SEQ_ERROR)
    expected = ((1 << DOMAINS) - 1) << ERROR_READY
    bench.expect(error == expected, f"SEQ_ERROR 0x{error:07X} with ready held low, expected 0x{expected:07X}")
    status = await bench.read(regmap.PMC_GLB_INT_STATUS)
    bench.expect(status >> INT["VR_TIMEOUT"] & 1, "INT_STATUS.VR_TIMEOUT not set by the ready timeouts")
    bench.env.regulator.hold_ready = False
    await bench.set_timeouts()
    await bench.write(regmap.PMC_SEQ_ERROR, expected)
    await settle(bench, domains)
    await check_selection(bench, requests, budget)
    bench.finish()


UNCORE_DYN = 95_443               # about 50 W at 1.2 V and N = 400
INTERVAL = regmap.PMC_PWE_INTERVAL_RESET


def uncore_inputs() -> tuple[int, list[int], list[int]]:
    """Package power, domain powers and 1/V with only the uncore drawing."""
    power = uncore_power(UNCORE_DYN, INTERVAL, VSQ_UNKNOWN)
    return power, [0] * (DOMAINS - 1) + [power], [VINV_UNKNOWN] * DOMAINS


async def powered_bring_up(bench: Bench, entries: list[BudgetEntry], **limiter) -> int:
    """Uncore power only, domains 0 and 1 tabled, limiter set; returns the first estimated boundary."""
    await bench.start()
    tables = {d: domain_table(d) for d in (0, 1)}
    for domain, rows in tables.items():
        await bench.program_pstate(domain, rows)
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), 20)
    await bench.commit_pstate(0x3, tables)
    await bench.program_budget(entries)
    await bench.commit_budget(entries)
    await bench.write(regmap.PMC_PWE_UNCORE_DYN, UNCORE_DYN)
    await bench.set_limiter(**limiter)
    bench.limiter.disabled()
    boundary = await bench.next_boundary(bench.cycle + 1)
    await bench.to_cycle(boundary + 100)
    bench.enable_cycle = await bench.enable()
    return boundary + INTERVAL


async def limiter_step(bench: Bench, boundary: int, label: str) -> None:
    """Model the estimate of one boundary and compare the limiter registers after its pass."""
    power, powers, reciprocals = uncore_inputs()
    bench.limiter.estimate(power, powers, reciprocals, True, 0x800, bench.allocator.floor_sum)
    await bench.to_cycle(boundary + 200)
    await check_limiter(bench, label)


@cocotb.test()
async def capping_current_event_recovery(dut):
    """R6: after a brief current limit the budget recovers and PL1 never holds it."""
    bench = Bench(dut)
    entries = budget_entries(cap=0x4000)
    boundary = await powered_bring_up(bench, entries, max_budget=0xC000, pl1_ki=0x1000, current_ki=0x1000)
    power, _, _ = uncore_inputs()
    low = await bench.read(regmap.PMC_PWE_POWER_LO(8))
    high = await bench.read(regmap.PMC_PWE_POWER_HI(8))
    await bench.next_boundary(boundary)

    # the modelled power is the published one
    bench.expect((high << 32 | low) in (0, power), f"PWE_POWER[8] 0x{high << 32 | low:X}, model 0x{power:X}")
    reasons = []
    budgets = []
    for index in range(14):
        await limiter_step(bench, boundary, f"tick {index}")
        reasons.append(bench.limiter.reason)
        budgets.append(bench.limiter.last_budget)
        if index == 3:
            await bench.set_limiter(current=0x1400)
        if index == 5:
            await bench.set_limiter(current=0xFA00)
        boundary += INTERVAL
    await bench.to_cycle(boundary - 10)
    value = (await bench.read(regmap.PMC_PWE_POWER_HI(8))) << 32 | await bench.read(regmap.PMC_PWE_POWER_LO(8))
    bench.expect(value == power, f"PWE_POWER[8] 0x{value:X}, model 0x{power:X}")
    bench.expect(3 in reasons, f"the current loop never bound: reasons {reasons}")
    bench.expect(1 not in reasons, f"PL1 named as the reason below its own limit: {reasons}")
    bench.expect(budgets[-1] == 0xC000, f"budget 0x{budgets[-1]:X} did not recover: {[hex(b) for b in budgets]}")
    LOG.info("budgets %s reasons %s", [hex(b) for b in budgets], reasons)
    bench.finish()


# =============================================================================
# Reset and lock
# =============================================================================


@cocotb.test()
async def capping_reset_mid_transition(dut):
    """Reset during a slow ramp: stale acknowledges counted, first move to the lowest frequency."""
    bench = Bench(dut, regulator=RegulatorConfig(cycles_per_step=10))
    domains = [0, 1]
    tables = await bring_up(bench, domains, {0: 2, 1: 2}, max_budget=0xC000)
    await settle(bench, domains)
    for domain in domains:
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), 25)
    log = bench.logs[0]
    count = len(log.rail_accepts)
    await wait_for(bench, lambda: len(log.rail_accepts) > count, 3_000, "rail 0 raise request")
    await bench.cycles(100)
    bench.expect(bench.env.regulator.rails[0].target is not None, "ramp already over at the reset")

    # reset with the models running on
    await bench.env.clock_reset.assert_reset()
    await bench.cycles(10)
    bench.cycle0 = await bench.env.clock_reset.release_reset()
    marks = {d: len(bench.logs[d].divider_requests) for d in domains}
    await wait_for(bench, lambda: not bench.env.regulator.active_rails()
                   and all(p is None for p in bench.env.clock_generator.pending), 20_000, "models idle")
    await bench.cycles(10)
    stale = sum(1 for c, _, _ in bench.env.regulator.acks if c >= bench.cycle0)
    stale += sum(1 for c, _, _ in bench.env.clock_generator.acks if c >= bench.cycle0)
    bad = await bench.read(regmap.PMC_SEQ_BAD_ACK)
    bench.expect(bad == stale, f"SEQ_BAD_ACK {bad} after reset, {stale} stale acknowledges arrived")
    state = await bench.state(0)
    bench.expect(not state["known"], f"point known right after reset: {state}")

    # tables again, then the first move goes to entry 0's divider
    for domain in domains:
        await bench.program_pstate(domain, tables[domain])
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), 25)
    await bench.commit_pstate(0x3, tables)
    entries = budget_entries()
    bench.allocator.reset()
    await bench.program_budget(entries)
    await bench.commit_budget(entries)
    await bench.set_limiter(max_budget=0xC000)
    bench.limiter.reset()
    await bench.enable()
    budget = model_ticks(bench)
    await settle(bench, domains)
    for domain in domains:
        first = bench.logs[domain].divider_requests[marks[domain]:marks[domain] + 1]
        bench.expect([v for _, v in first] == [tables[domain][0].divider],
                     f"domain {domain}: first divider request after reset {first}, expected {tables[domain][0].divider}")
    await check_selection(bench, {0: 25, 1: 25}, budget)
    bench.finish()


@cocotb.test()
async def capping_lock_timeout_clear_snapshot(dut):
    """Locked configuration; error clears, requests and snapshots still work."""
    bench = Bench(dut)
    await bench.start()
    tables = {0: domain_table(0)}
    await bench.program_pstate(0, tables[0])
    await bench.write(regmap.PMC_SEQ_REQUEST(0), 4)
    await bench.commit_pstate(1, tables)
    entries = budget_entries(floor=0x60)
    entries[0] = BudgetEntry(weight=0x1C00, cap=0xFA00, floor=0x1800)
    await bench.program_budget(entries)
    await bench.commit_budget(entries)
    await bench.set_timeouts(ack=150)
    await bench.set_limiter(max_budget=0x200)
    await bench.enable(lock=True)
    await settle(bench, [0])

    # configuration refused
    for offset, value in ((regmap.PMC_LIM_MAX_BUDGET, 0x4000), (regmap.PMC_SEQ_ACK_TIMEOUT, 0xFFFF),
                          (regmap.PMC_GLB_CTRL, 0), (regmap.PMC_GLB_TBL_COMMIT, 2), (regmap.PMC_GLB_PST_COMMIT, 1),
                          (regmap.PMC_BUD_FLOOR(0), 0), (regmap.PMC_PSTATE_W0(0, 0), 0)):
        await bench.write(offset, value, error=True)
    control = await bench.read(regmap.PMC_GLB_CTRL)
    bench.expect(control == regmap.PMC_CTRL_ENABLE | regmap.PMC_CTRL_LOCK, f"CTRL 0x{control:X}")

    # forced timeout, cleared while locked
    bench.env.regulator.withhold_ack.add(0)
    await bench.write(regmap.PMC_SEQ_REQUEST(0), 12)
    await wait_error(bench, ERROR_ACK)
    await bench.write(regmap.PMC_GLB_INT_STATUS, 1 << INT["VR_TIMEOUT"])
    await bench.write(regmap.PMC_SEQ_ERROR, 1 << ERROR_ACK)
    error = await bench.read(regmap.PMC_SEQ_ERROR)
    bench.expect((error & 1) == 0, f"SEQ_ERROR 0x{error:X} after the clear while locked")
    bench.env.regulator.withhold_ack.clear()

    # snapshots while locked: the floors bind, so residency 7 counts
    first = await bench.write(regmap.PMC_GLB_SNAPSHOT, 1)
    residency_a = await bench.read(regmap.PMC_ACC_RESIDENCY_LO(regmap.PMC_RESIDENCY_FLOOR))
    await bench.cycles(500)
    second = await bench.write(regmap.PMC_GLB_SNAPSHOT, 1)
    residency_b = await bench.read(regmap.PMC_ACC_RESIDENCY_LO(regmap.PMC_RESIDENCY_FLOOR))
    bench.expect(residency_b - residency_a == second - first,
                 f"floor residency moved {residency_b - residency_a} over {second - first} cycles")
    await bench.wait_idle([0])
    bench.finish()


# =============================================================================
# Accounting
# =============================================================================


async def read_counters(bench: Bench) -> tuple[list[int], list[int]]:
    energy, residency = [], []
    for domain in range(DOMAINS):
        low = await bench.read(regmap.PMC_ACC_ENERGY_LO(domain))
        high = await bench.read(regmap.PMC_ACC_ENERGY_HI(domain))
        energy.append(high << 32 | low)
    for reason in range(regmap.PMC_RESIDENCY_PREDICT + 1):
        low = await bench.read(regmap.PMC_ACC_RESIDENCY_LO(reason))
        high = await bench.read(regmap.PMC_ACC_RESIDENCY_HI(reason))
        residency.append(high << 32 | low)
    return energy, residency


class ReasonTrace:
    """Limiter reason and floor bind per cycle, from the model's tick results."""

    def __init__(self) -> None:
        self.changes: list[tuple[int, int, bool]] = [(0, 0, False)]

    def add(self, cycle: int, reason: int, floor_bind: bool) -> None:
        self.changes.append((cycle, reason, floor_bind))

    def count(self, start: int, end: int) -> tuple[dict[int, int], int]:
        """Cycles per reason, and floor-bind cycles, in [start, end)."""
        per_reason: dict[int, int] = {}
        floor_cycles = 0
        points = self.changes + [(end, None, None)]
        for (cycle, reason, floor_bind), (next_cycle, _, _) in zip(points, points[1:]):
            low, high = max(cycle, start), min(next_cycle, end)
            if high > low:
                per_reason[reason] = per_reason.get(reason, 0) + high - low
                floor_cycles += (high - low) if floor_bind else 0
        return per_reason, floor_cycles


def expected_counters(bench: Bench, trace: ReasonTrace, estimates: list[int], enabled: list[tuple[int, int]],
                      snapshot: int) -> tuple[list[int], list[int]]:
    """Counter values copied by a snapshot in the given cycle."""
    energy_step = uncore_energy(UNCORE_DYN, INTERVAL, VSQ_UNKNOWN)
    model = AccountingModel()
    for start, end in enabled:
        end = min(end, snapshot)
        if end <= start:
            continue
        per_reason, floor_cycles = trace.count(start, end)
        for reason, cycles in per_reason.items():
            model.add_cycles(cycles, reason=reason)
        model.add_cycles(floor_cycles, floor_bind=True)
        for cycle in estimates:
            if start <= cycle < end:
                model.cycle(True, [0] * (DOMAINS - 1) + [energy_step], 0, False, False, False, False)
    return model.energy, model.residency


@cocotb.test()
async def capping_accounting(dut):
    """Energy sums, residency per reason, one-cycle snapshots, counting from enable."""
    bench = Bench(dut)
    entries = budget_entries(cap=0x4000)
    zero_energy, zero_residency = [0] * DOMAINS, [0] * (regmap.PMC_RESIDENCY_PREDICT + 1)
    boundary = await powered_bring_up(bench, entries, max_budget=0x3000, pl1=0xF00, pl1_alpha=0x8000,
                                      pl1_kp=0, pl1_ki=0xC8000, alert_level=0xC00)
    enable_cycle = bench.enable_cycle + 1
    snapshot = await bench.write(regmap.PMC_GLB_SNAPSHOT, 1)
    energy, residency = await read_counters(bench)
    bench.expect(energy == zero_energy and residency == zero_residency,
                 f"counters moved before the first estimate: {energy} {residency}")

    trace = ReasonTrace()
    estimates = []
    snapshots = []
    for index in range(10):
        await bench.next_boundary(boundary)
        estimates.append(boundary + ESTIMATE_DELAY)

        # snapshot in the cycle of an energy update
        if index == 6:
            await bench.to_cycle(boundary + ESTIMATE_DELAY - 2)
            snapshot = await bench.write(regmap.PMC_GLB_SNAPSHOT, 1)
            bench.expect(snapshot == boundary + ESTIMATE_DELAY,
                         f"stimulus: snapshot in cycle {snapshot}, not with the estimate {boundary + ESTIMATE_DELAY}")
            snapshots.append((snapshot, await read_counters(bench)))
        await limiter_step(bench, boundary, f"tick {index}")
        trace.add(boundary + TICK_START_DELAY, bench.limiter.reason, bench.limiter.floor_bind)
        if index in (2, 5, 8):
            await bench.to_cycle(boundary + 250 + 7 * index)
            snapshot = await bench.write(regmap.PMC_GLB_SNAPSHOT, 1)
            snapshots.append((snapshot, await read_counters(bench)))

        # alert held over two ticks
        if index == 2:
            await bench.to_cycle(boundary + 360)
            await bench.env.alert.drive(1)
            pass_result = bench.limiter.alert_edge(bench.allocator.floor_sum)
            trace.add(bench.cycle + ALERT_START_DELAY, pass_result.reason, pass_result.floor_bind)
        if index == 4:
            await bench.to_cycle(boundary + 360)
            await bench.env.alert.drive(0)
            bench.limiter.alert_release()
        boundary += INTERVAL

    # counting stops with enable
    disable_cycle = await bench.write(regmap.PMC_GLB_CTRL, 0) + 1
    await bench.cycles(700)
    snapshot = await bench.write(regmap.PMC_GLB_SNAPSHOT, 1)
    snapshots.append((snapshot, await read_counters(bench)))

    reasons = {reason for _, reason, _ in trace.changes}
    bench.expect({1, 5, 6} <= reasons, f"stimulus reached reasons {reasons}, not PL1, alert and floor")
    for snapshot, (energy, residency) in snapshots:
        expected_energy, expected_residency = expected_counters(
            bench, trace, estimates, [(enable_cycle, disable_cycle)], snapshot)
        bench.expect(energy == expected_energy, f"snapshot {snapshot}: energy {energy}, expected {expected_energy}")
        bench.expect(residency == expected_residency,
                     f"snapshot {snapshot}: residency {residency}, expected {expected_residency}")
    bench.finish()


@cocotb.test()
async def capping_commit_refused(dut):
    """A non-monotonic table and a zero divider are refused and the old table stays."""
    bench = Bench(dut)
    tables = await bring_up(bench, [0], {0: 8}, max_budget=0xC000)
    rows = tables[0]
    await settle(bench, [0])
    broken_vid = list(rows)
    broken_vid[5] = Row(rows[3].vid - 1, rows[5].divider, rows[5].nominal, rows[5].vsq, rows[5].vinv)
    zero_divider = list(rows)
    zero_divider[31] = Row(rows[31].vid, 0, rows[31].nominal, rows[31].vsq, rows[31].vinv)
    for label, bad in (("VID falling", broken_vid), ("divider zero", zero_divider)):
        bench.expect(check_table(bad) == "refused", f"stimulus: {label} table passes the model check")
        await bench.program_pstate(0, bad)
        outcome = (await bench.commit_pstate(1, {0: bad}))[0]
        bench.expect(outcome == "refused", f"{label}: commit answered {outcome}")
        await bench.check_settled(0, 8, rows)
    status = await bench.read(regmap.PMC_GLB_INT_STATUS)
    bench.expect(status >> INT["PST_REFUSED"] & 1, "INT_STATUS.PST_REFUSED not set")
    await bench.write(regmap.PMC_SEQ_REQUEST(0), 3)
    await settle(bench, [0], 2)
    await bench.check_settled(0, 3, rows)
    bench.finish()
