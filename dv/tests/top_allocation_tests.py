# =============================================================================
# top_allocation_tests.py : budget publication and P-state path tests
# =============================================================================

from __future__ import annotations

import logging
import os
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402
from env import RegulatorConfig, TopConfig, TopEnv, as_int  # noqa: E402
from pmc_model.allocator import BudgetEntry, PassStart, Publication, pair_at, publications, water_fill  # noqa: E402
from pmc_model import apb_timing  # noqa: E402
from pmc_model.accounting import uncore_power  # noqa: E402
from pmc_model.limiter import RESET_GAINS, RESET_PL2_ALPHA, LimiterConfig, LimiterModel  # noqa: E402
from pmc_model.sequencer import Row, Selector, below_both, make_table, move_requests  # noqa: E402

LOG = logging.getLogger("cocotb.top_allocation")
LOG.setLevel(logging.INFO)

DOMAINS = 9
WATTS = 0x80                      # one watt in U9.7
INTERVAL = 256
REQUEST = 31
HOTTEST = 0x800                   # no sensor record is sent
VSQ_UNKNOWN = 47_186
VINV_UNKNOWN = 36_409

# cycle offsets from a boundary cycle
ESTIMATE_DELAY = 39
TICK_ISSUE_DELAY = ESTIMATE_DELAY + 19
TICK_START_DELAY = ESTIMATE_DELAY + 20
PASS_LENGTH = 100
# back-to-back register reads return the values of cycles this far apart
READ_PERIOD = 2 + apb_timing.REGISTER_READ_WAITS
GOAL_DELAY = 3                    # grant pulse in t, goal entry in SEQ_STATE from t + 3
FIRST_DIVIDER_DELAY = 6           # grant pulse in t, first divider request in t + 6

# Offsets from the cycle in which the test sets vr_alert_i. The edge that ends
# that cycle samples the pin first, so it is cycle 0 of the latency tables
# plus one.
PIN_SAMPLE_DELAY = 1
ALERT_SYNC_DELAY = PIN_SAMPLE_DELAY + 1
ALERT_START_DELAY = PIN_SAMPLE_DELAY + 2
ALERT_DROP_DELAY = ALERT_START_DELAY + 1
ALERT_GOAL_DELAY = ALERT_DROP_DELAY + GOAL_DELAY
ALERT_DIVIDER_DELAY = ALERT_DROP_DELAY + FIRST_DIVIDER_DELAY

# limiter registers, keyed as in LimiterConfig
LIMITER_REGISTERS = {
    "pl1": regmap.PMC_LIM_PL1, "pl2": regmap.PMC_LIM_PL2, "current": regmap.PMC_LIM_CURRENT,
    "temp": regmap.PMC_LIM_TEMP, "alert_level": regmap.PMC_LIM_ALERT_LEVEL,
    "min_budget": regmap.PMC_LIM_MIN_BUDGET, "max_budget": regmap.PMC_LIM_MAX_BUDGET,
    "pl1_alpha": regmap.PMC_LIM_PL1_ALPHA, "pl2_alpha": regmap.PMC_LIM_PL2_ALPHA,
}
LIMITER_GAINS = {
    "pl1_kp": regmap.PMC_LIM_PL1_KP, "pl1_ki": regmap.PMC_LIM_PL1_KI,
    "pl2_kp": regmap.PMC_LIM_PL2_KP, "pl2_ki": regmap.PMC_LIM_PL2_KI,
    "current_kp": regmap.PMC_LIM_CURRENT_KP, "current_ki": regmap.PMC_LIM_CURRENT_KI,
    "thermal_kp": regmap.PMC_LIM_THERMAL_KP, "thermal_ki": regmap.PMC_LIM_THERMAL_KI,
}

STATE_TARGET = regmap.PMC_SEQ_STATE_TARGET_LSB
STATE_KNOWN = regmap.PMC_SEQ_STATE_KNOWN


def target_of(word: int) -> int:
    return (word >> STATE_TARGET) & 0x1F


# =============================================================================
# Bench
# =============================================================================


@dataclass
class Sample:
    cycle: int
    name: str
    value: int


@dataclass
class Selection:
    """Goal entries of every domain from cycle on, after the grant pulse of cycle pulse."""

    cycle: int
    pulse: int
    entries: list[int]
    drop: bool


class Bench:
    """TopEnv with register helpers and a log of the divider and rail requests."""

    def __init__(self, dut, regulator: RegulatorConfig | None = None) -> None:
        config = TopConfig()
        config.regulator = regulator or RegulatorConfig()
        config.watchdog_cycles = 400_000
        self.dut = dut
        self.env = TopEnv(dut, config)
        self.failures: list[str] = []
        self.boundaries: list[int] = []
        self.divider_requests: list[list[tuple[int, int]]] = [[] for _ in range(DOMAINS)]
        self.rail_requests: list[list[tuple[int, int]]] = [[] for _ in range(DOMAINS)]
        self.samples: list[Sample] = []
        self.writes: list[tuple[int, int, int]] = []
        self.read_lead = 0
        self._channel_held = False
        self._monitor = cocotb.start_soon(self._watch())

    @property
    def cycle(self) -> int:
        return self.env.cycle

    def fail(self, text: str) -> None:
        if len(self.failures) < 200:
            self.failures.append(text)
        LOG.error(text)

    def expect(self, condition: bool, text: str) -> None:
        if not condition:
            self.fail(text)

    def finish(self) -> None:
        self._monitor.cancel()
        try:
            self.env.finish()
        except AssertionError as error:
            self.failures.append(str(error))
        assert not self.failures, f"{len(self.failures)} failures, first: " + " | ".join(self.failures[:6])

    async def to_cycle(self, cycle: int) -> None:
        await self.env.clock_reset.to_cycle(cycle)

    # ---- port monitor -----------------------------------------------------------

    async def _watch(self) -> None:
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            cycle = self.cycle
            if as_int(dut.interval_strobe_o) == 1:
                self.boundaries.append(cycle)

            requests = as_int(dut.div_req_o)
            values = as_int(dut.div_value_o)
            if requests > 0:
                for domain in range(DOMAINS):
                    if requests >> domain & 1:
                        value = (values >> (8 * domain)) & 0xFF if values >= 0 else -1
                        self.divider_requests[domain].append((cycle, value))

            # a request is new in the first cycle it is on the channel
            valid = as_int(dut.vr_req_valid_o)
            ready = as_int(dut.vr_req_ready_i)
            if valid == 1 and not self._channel_held:
                rail = as_int(dut.vr_req_rail_o)
                if 0 <= rail < DOMAINS:
                    self.rail_requests[rail].append((cycle, as_int(dut.vr_req_vid_o)))
                else:
                    self.fail(f"cycle {cycle}: rail request for rail {rail}")
            self._channel_held = valid == 1 and ready != 1

    # ---- APB ----------------------------------------------------------------------

    async def write(self, offset: int, value: int) -> int:
        completion = await self.env.apb.write(offset, value)
        self.expect(not completion.error, f"write 0x{offset:04X} = 0x{value:X}: PSLVERR")
        self.writes.append((completion.cycle, offset, value))
        return completion.cycle

    async def read_at(self, offset: int) -> tuple[int, int]:
        """Value of a register read and the cycle whose value it returns."""
        completion = await self.env.apb.read(offset)
        self.expect(not completion.error, f"read 0x{offset:04X}: PSLVERR")
        return completion.rdata, completion.sample

    async def read(self, offset: int) -> int:
        return (await self.read_at(offset))[0]

    async def calibrate(self) -> None:
        """Cycles from a call to the cycle whose value the read returns, so reads can sample a chosen cycle."""
        call = self.cycle + 4
        await self.to_cycle(call)
        _, seen = await self.read_at(regmap.PMC_GLB_CTRL)
        self.read_lead = seen - call
        earliest, latest = apb_timing.sample_cycle(0), apb_timing.sample_cycle(2)
        self.expect(earliest <= self.read_lead <= latest, f"read returned the value of {self.read_lead} cycles "
                                                          f"after the call, expected {earliest} to {latest}")

    async def sample(self, name: str, offset: int, cycle: int | None = None) -> Sample:
        """Read a register, returning the value of a chosen cycle when it still lies ahead."""
        if cycle is not None and cycle - self.read_lead > self.cycle:
            await self.to_cycle(cycle - self.read_lead)
        value, seen = await self.read_at(offset)
        entry = Sample(seen, name, value)
        self.samples.append(entry)
        return entry

    # ---- set-up ---------------------------------------------------------------------

    async def start(self) -> int:
        return await self.env.start()

    async def program_pstate(self, tables: dict[int, list[Row]]) -> None:
        for domain, rows in tables.items():
            for entry, row in enumerate(rows):
                word0, word1 = row.words()
                await self.write(regmap.PMC_PSTATE_W0(domain, entry), word0)
                await self.write(regmap.PMC_PSTATE_W1(domain, entry), word1)
            await self.write(regmap.PMC_SEQ_REQUEST(domain), REQUEST)
        mask = sum(1 << d for d in tables)
        await self.write(regmap.PMC_GLB_PST_COMMIT, mask)
        start = self.cycle
        while await self.read(regmap.PMC_GLB_PST_COMMIT) & mask:
            if self.cycle - start > 20_000:
                self.fail(f"P-state commit 0x{mask:03X} still pending")
                break
            await self.env.cycles(8)
        done = await self.read(regmap.PMC_GLB_PST_DONE)
        self.expect(done & mask == mask, f"P-state commit done 0x{done:03X}, expected 0x{mask:03X}")
        await self.write(regmap.PMC_GLB_PST_DONE, mask)

    async def program_budget(self, entries: list[BudgetEntry]) -> None:
        for domain, entry in enumerate(entries):
            await self.write(regmap.PMC_BUD_WEIGHT(domain), entry.weight)
            await self.write(regmap.PMC_BUD_CAP(domain), entry.cap)
            await self.write(regmap.PMC_BUD_FLOOR(domain), entry.floor)
        await self.write(regmap.PMC_GLB_TBL_COMMIT, regmap.PMC_TBL_BUDGET)
        start = self.cycle
        while await self.read(regmap.PMC_GLB_TBL_COMMIT) & regmap.PMC_TBL_BUDGET:
            if self.cycle - start > 20_000:
                self.fail("budget commit still pending")
                break
            await self.env.cycles(16)
        done = await self.read(regmap.PMC_GLB_TBL_DONE)
        self.expect(done & regmap.PMC_TBL_BUDGET, "budget commit not done")
        await self.write(regmap.PMC_GLB_TBL_DONE, regmap.PMC_TBL_BUDGET)

    async def program_limiter(self, limiter: LimiterModel, config: LimiterConfig) -> None:
        """Write every limit, level, alpha and gain register and give the model the same set."""
        for name, offset in LIMITER_REGISTERS.items():
            await self.write(offset, getattr(config, name))
        for name, offset in LIMITER_GAINS.items():
            await self.write(offset, config.gains[name])
        limiter.config = LimiterConfig(**{name: getattr(config, name) for name in LIMITER_REGISTERS},
                                       gains=dict(config.gains))

    async def interval_boundary(self, after: int) -> int:
        """First boundary at or after a cycle."""
        while not self.boundaries or self.boundaries[-1] < after:
            await RisingEdge(self.dut.clk_i)
        await Timer(1, unit="ps")
        return next(b for b in self.boundaries if b >= after)

    async def settle_interval(self) -> int:
        """Wait until N = 256 is in force; returns a boundary."""
        await self.write(regmap.PMC_PWE_INTERVAL, INTERVAL)
        for _ in range(3):
            await self.interval_boundary(self.cycle + 1)
        lengths = {b - a for a, b in zip(self.boundaries[-2:], self.boundaries[-1:])}
        self.expect(lengths == {INTERVAL}, f"interval lengths {lengths} after PWE_INTERVAL = {INTERVAL}")
        return self.boundaries[-1]

    async def alert_pulse(self, pin_cycle: int, hold: int) -> tuple[int, int]:
        """Set vr_alert_i inside pin_cycle and clear it hold cycles later."""
        await self.to_cycle(pin_cycle - 1)
        await self.env.alert.drive(1)
        set_cycle = self.cycle
        await self.to_cycle(set_cycle + hold - 1)
        await self.env.alert.drive(0)
        return set_cycle, self.cycle


# =============================================================================
# Model side
# =============================================================================


@dataclass
class Alert:
    pin: int
    release: int

    @property
    def start(self) -> int:
        return self.pin + ALERT_START_DELAY

    def high_at(self, cycle: int) -> bool:
        """Synchronized level in a cycle."""
        return self.pin + ALERT_SYNC_DELAY <= cycle < self.release + ALERT_SYNC_DELAY


def limiter_starts(limiter: LimiterModel, ticks: list[tuple[int, int]], alerts: list[Alert],
                   floor_sum: int, config_at=None) -> list[tuple[int, int, bool]]:
    """Limiter passes (start cycle, budget, alert) in cycle order.

    ticks holds (boundary, package power) of every estimate the limiter takes.
    config_at(cycle) sets the limiter configuration sampled in that cycle.
    """
    tick_starts = {b + TICK_START_DELAY for b, _ in ticks}
    events = [(b + TICK_START_DELAY, "tick", b, power) for b, power in ticks]
    events += [(a.start, "alert", a, 0) for a in alerts]
    events.sort(key=lambda e: (e[0], e[1] == "alert"))
    starts: list[tuple[int, int, bool]] = []
    for cycle, kind, item, power in events:
        if kind == "tick":
            if config_at is not None:
                config_at(item + ESTIMATE_DELAY)
            limiter.alert_level = any(a.high_at(item + TICK_ISSUE_DELAY) for a in alerts)

            # an alert edge in the issue cycle makes the tick pass an alert pass
            edge = any(a.start == cycle for a in alerts)
            result = limiter.estimate(power, [0] * (DOMAINS - 1) + [power], [VINV_UNKNOWN] * DOMAINS, True,
                                      HOTTEST, floor_sum, alert_edge=edge)
            starts.append((cycle, result.budget, edge))
        elif cycle not in tick_starts:
            result = limiter.alert_edge(floor_sum)
            starts.append((cycle, result.budget, True))
    limiter.alert_level = False
    return starts


def selections(timeline: list[Publication], tables: dict[int, list[Row]]) -> list[Selection]:
    """Goal entries after every grant pulse, with the raise hysteresis at its reset value."""
    selector = Selector(tables)
    requests = {domain: REQUEST for domain in tables}
    result = []
    for publication in timeline[1:]:
        chosen = selector.pulse(requests, publication.grants)
        entries = [chosen.get(d, 0) for d in range(DOMAINS)]
        result.append(Selection(publication.cycle + GOAL_DELAY, publication.cycle, entries, publication.drop))
    return result


def selection_at(chosen: list[Selection], cycle: int) -> Selection | None:
    """The selection whose goal entries SEQ_STATE shows in a cycle."""
    current = None
    for selection in chosen:
        if selection.cycle <= cycle:
            current = selection
    return current


def compare_samples(bench: Bench, samples: list[Sample], timeline: list[Publication], label: str,
                    after: int = 0) -> int:
    """BUD_BUDGET and BUD_GRANT samples against the published pair of the model."""
    mismatches = 0
    for sample in samples:
        if sample.cycle < after or not (sample.name == "budget" or sample.name.startswith("grant")):
            continue
        pair = pair_at(timeline, sample.cycle)
        expected = pair.budget if sample.name == "budget" else pair.grants[int(sample.name[5:])]
        if sample.value != expected:
            mismatches += 1
            if mismatches <= 6:
                bench.fail(f"{label}: BUD_{sample.name.upper()} read 0x{sample.value:X} in cycle {sample.cycle}, "
                           f"model 0x{expected:X} (pair of cycle {pair.cycle}, {'drop' if pair.drop else 'publish'})")
    return mismatches


# =============================================================================
# Held PL1 limit
# =============================================================================

UNCORE_DYN = 95_443               # about 50 W at 1.2 V
HELD_PL1 = 30 * WATTS
HELD_PL1_ALPHA = 0x8000           # alpha 1/2
HELD_PL1_KP = int(os.environ.get("PMC_HELD_PL1_KP", "0x000B4000"), 0)    # 0.125 W per W
HELD_ALERT_LEVEL = 0x4000
HELD_MAX_BUDGET = 0xC000
HELD_TICKS = int(os.environ.get("PMC_HELD_TICKS", "210"))
CHECK_FROM_TICK = 10
# After its first bind at 30 W the budget climbs for about 40 ticks, because
# only the uncore draws and it receives a ninth of the budget.
SETTLE_TICK = 50
# Settled ticks draw 0.42 regulator requests each at these settings and 3.5
# with the reset PL1 gain. A bound of 1.0 leaves room for a changed table and
# still fails a loop that chatters.
REQUESTS_PER_TICK = 1.0
ALERT_HOLD = 100
# tick index, alert start offset from its boundary, the SEQ_STATE sample delay;
# the alert of tick 90 starts once the register samples of its tick are done,
# and the alert of tick 120 has its edge in the tick issue cycle
HELD_ALERTS = ((90, 210, ALERT_GOAL_DELAY - 1), (120, TICK_START_DELAY, ALERT_GOAL_DELAY),
               (150, 100, ALERT_GOAL_DELAY))
FLOOR = 2 * WATTS


def held_limiter() -> LimiterConfig:
    """PL1 at 30 W with its window and proportional gain scaled, every other loop open at its reset limit."""
    gains = dict(RESET_GAINS)
    gains["pl1_kp"] = HELD_PL1_KP
    return LimiterConfig(pl1=HELD_PL1, pl2=regmap.PMC_LIM_POWER_RESET, current=regmap.PMC_LIM_CURRENT_RESET,
                         temp=regmap.PMC_LIM_TEMP_RESET, alert_level=HELD_ALERT_LEVEL,
                         min_budget=regmap.PMC_LIM_MIN_RESET, max_budget=HELD_MAX_BUDGET,
                         pl1_alpha=HELD_PL1_ALPHA, pl2_alpha=RESET_PL2_ALPHA, gains=gains)


def uncore_vsq_of(power: int, low: int, high: int) -> int | None:
    """The V squared from low to high at which the uncore draws exactly this power, if any."""
    while low < high:
        middle = (low + high) // 2
        if uncore_power(UNCORE_DYN, INTERVAL, middle) < power:
            low = middle + 1
        else:
            high = middle
    return low if uncore_power(UNCORE_DYN, INTERVAL, low) == power else None


def held_tables() -> dict[int, list[Row]]:
    """Cluster tables with one step inside the capped grant swing, and the uncore table.

    Each cluster has entry 15 at its own nominal power near the steady grant
    (about 38 W), so the clusters change entry at different budgets.
    """
    tables = {}
    for domain in range(DOMAINS - 1):
        step = 0x110
        tables[domain] = make_table(vid_base=16 + 2 * domain, vid_step=4, divider_base=6 + domain,
                                    divider_step=7, nominal_base=0x12EA + 4 * domain - 15 * step, nominal_step=step)
    tables[DOMAINS - 1] = make_table(vid_base=30, vid_step=4, divider_base=10, divider_step=7,
                                     nominal_base=0x200, nominal_step=0x100)
    return tables


def episodes(selection_list: list[Selection]) -> list[tuple[int, int]]:
    """Selection index ranges from an alert drop to the third ordinary selection after it."""
    result = []
    index = 0
    while index < len(selection_list):
        if selection_list[index].drop:
            first = index
            ordinary = 0
            index += 1
            while index < len(selection_list) and ordinary < 3:
                if selection_list[index].drop:
                    ordinary = 0
                else:
                    ordinary += 1
                index += 1
            result.append((first, index))
        else:
            index += 1
    return result


def recoveries(chosen: list[Selection], timeline: list[Publication]) -> set[int]:
    """Selection indices of every alert episode, extended until the budget regains its level before the drop."""
    indices = set()
    for begin, end in episodes(chosen):
        indices.update(range(begin, end))
        before = pair_at(timeline, chosen[begin].pulse - 1).budget
        index = end
        while (index < len(chosen) and not chosen[index].drop
               and pair_at(timeline, chosen[index].pulse).budget < before):
            indices.add(index)
            index += 1
    return indices


def check_requests(bench: Bench, tables: dict[int, list[Row]], chosen: list[Selection], check_from: int) -> dict:
    """Every divider and VID request against the goal entries around it; per-window counts."""
    in_episode = [False] * len(chosen)
    episode_of = [None] * len(chosen)
    for first, end in episodes(chosen):
        for index in range(first, end):
            in_episode[index] = True
            episode_of[index] = (first, end)
    starts = [s.cycle for s in chosen]

    def window(cycle: int) -> int:
        index = -1
        for position, begin in enumerate(starts):
            if begin <= cycle:
                index = position
        return index

    floor_visits = 0
    per_window = [[[], []] for _ in chosen]
    for domain, rows in tables.items():
        streams = (("divider", bench.divider_requests[domain], lambda row: row.divider),
                   ("VID", bench.rail_requests[domain], lambda row: row.vid))
        for kind, (name, log, field_of) in enumerate(streams):
            for cycle, value in log:
                if cycle < check_from:
                    continue
                index = window(cycle)
                if index < 1:
                    bench.fail(f"domain {domain}: {name} {value} requested in cycle {cycle} before any selection")
                    continue
                per_window[index][kind].append((domain, value))
                if in_episode[index]:
                    first, _ = episode_of[index]
                    allowed = {chosen[i].entries[domain] for i in range(first - 1, index + 1)}
                else:
                    allowed = {chosen[index - 1].entries[domain], chosen[index].entries[domain]}
                values = {field_of(rows[e]) for e in allowed}
                if value in values:
                    continue
                old, new = chosen[index - 1].entries[domain], chosen[index].entries[domain]
                if below_both(rows, old, new, **{"divider" if kind == 0 else "vid": value}):
                    floor_visits += 1
                    bench.fail(f"domain {domain}: floor visit, {name} {value} requested in cycle {cycle} while "
                               f"the goal moved from entry {old} to {new} (pulse {chosen[index].pulse}); "
                               f"allowed {sorted(values)}")
                else:
                    bench.fail(f"domain {domain}: {name} {value} requested in cycle {cycle}, goal entries "
                               f"{sorted(allowed)} allow {sorted(values)}")

    # exact moves and the request bound of ordinary windows
    ordinary = []
    for index in range(1, len(chosen)):
        if in_episode[index] or in_episode[index - 1] or chosen[index].cycle < check_from:
            continue
        if index + 1 < len(chosen) and in_episode[index + 1]:
            continue
        changed = 0
        bound = 0
        for domain, rows in tables.items():
            old, new = chosen[index - 1].entries[domain], chosen[index].entries[domain]
            dividers, vids = move_requests(rows, old, new)
            seen_dividers = [v for d, v in per_window[index][0] if d == domain]
            seen_vids = [v for d, v in per_window[index][1] if d == domain]
            changed += old != new
            bound += len(vids)
            if seen_dividers != dividers or seen_vids != vids:
                bench.fail(f"domain {domain}: goal {old} to {new} at pulse {chosen[index].pulse} requested dividers "
                           f"{seen_dividers} and VIDs {seen_vids}, the move needs {dividers} and {vids}")
        rail = len(per_window[index][1])
        bench.expect(rail <= bound, f"window of pulse {chosen[index].pulse}: {rail} rail requests, "
                                    f"only {bound} domains changed to a row with another VID")
        ordinary.append((chosen[index].pulse, changed, rail, bound))
    return {"floor_visits": floor_visits, "ordinary": ordinary, "per_window": per_window}


@cocotb.test()
async def allocation_held_pl1(dut):
    """Held PL1 limit over 200 ticks: straight moves between published grants, alerts drop to the floors.

    The PL1 average runs at alpha 1/2 so that it reaches the limit within the
    run, and LIM_PL1_KP is 0x000B4000 (0.125 W per W) so that kp x alpha keeps
    the recommended 256 W per W x 2^-12. Every other gain and alpha keeps its
    reset value.
    """
    bench = Bench(dut)
    limiter = LimiterModel()
    await bench.start()
    tables = held_tables()
    await bench.program_pstate(tables)
    entries = [BudgetEntry(0x1C00, 0x4000, FLOOR) for _ in range(DOMAINS)]
    await bench.program_budget(entries)
    floor_sum = sum(e.floor for e in entries)
    await bench.write(regmap.PMC_PWE_UNCORE_DYN, UNCORE_DYN)
    await bench.program_limiter(limiter, held_limiter())
    await bench.calibrate()
    boundary = await bench.settle_interval()
    await bench.to_cycle(boundary + 100)
    limiter.disabled()
    await bench.write(regmap.PMC_GLB_CTRL, regmap.PMC_CTRL_ENABLE)
    first = boundary + INTERVAL
    demand = [tables[d][REQUEST].nominal for d in range(DOMAINS)]

    ticks: list[tuple[int, int]] = []
    alerts: list[Alert] = []
    goal_reads: list[tuple[int, int, int, int]] = []      # alert index, domain, cycle read, target
    known_word = None
    for index in range(HELD_TICKS):
        b = first + index * INTERVAL
        await bench.interval_boundary(b)
        bench.expect(b in bench.boundaries, f"no boundary in cycle {b}: {bench.boundaries[-3:]}")
        bench.env.watchdog.kick()
        plan = next((p for p in HELD_ALERTS if p[0] == index), None)

        if plan is not None and plan[1] < 160:
            goal_reads += await held_alert(bench, alerts, b + plan[1], plan[2])

        # estimate of this boundary, limiter status and the published pair
        await bench.to_cycle(b + 165)
        low = (await bench.sample("package_lo", regmap.PMC_PWE_PACKAGE_LO)).value
        high = (await bench.sample("package_hi", regmap.PMC_PWE_PACKAGE_HI)).value
        ticks.append((b, high << 32 | low))
        await bench.sample("lim_budget", regmap.PMC_LIM_BUDGET)
        await bench.sample("budget", regmap.PMC_BUD_BUDGET)
        for domain in range(DOMAINS):
            await bench.sample(f"grant{domain}", regmap.PMC_BUD_GRANT(domain))
        if index == CHECK_FROM_TICK:
            known_word = [await bench.read(regmap.PMC_SEQ_STATE(d)) for d in range(DOMAINS)]
        elif plan is None:
            for domain in range(DOMAINS):
                await bench.sample(f"state{domain}", regmap.PMC_SEQ_STATE(domain))

        if plan is not None and plan[1] >= 160:
            goal_reads += await held_alert(bench, alerts, b + plan[1], plan[2])
    await bench.to_cycle(first + HELD_TICKS * INTERVAL + 40)

    # model: limiter on the estimates read back, allocator passes, selections
    lim_starts = limiter_starts(limiter, ticks, alerts, floor_sum)
    starts = [PassStart(c, budget, alert, entries, demand) for c, budget, alert in lim_starts]
    timeline = publications(starts, Publication(0, 0, [0] * DOMAINS))
    chosen = selections(timeline, tables)
    check_from = first + CHECK_FROM_TICK * INTERVAL

    bench.expect(known_word is not None and all(w & STATE_KNOWN for w in known_word),
                 f"operating points not known after {CHECK_FROM_TICK} ticks")

    # goal entries read every tick against the model's selections
    goal_checks = 0
    held_raises = 0
    for sample in bench.samples:
        if not sample.name.startswith("state") or sample.cycle < check_from:
            continue
        if any(alert.pin <= sample.cycle <= alert.release + PASS_LENGTH for alert in alerts):
            continue
        domain = int(sample.name[5:])
        selection = selection_at(chosen, sample.cycle)
        expected = selection.entries[domain] if selection is not None else 0
        goal_checks += 1
        bench.expect(target_of(sample.value) == expected,
                     f"SEQ_STATE[{domain}].target {target_of(sample.value)} in cycle {sample.cycle}, model {expected}")
    for before, after in zip(chosen, chosen[1:]):
        if after.drop or before.drop or after.cycle < check_from:
            continue
        plain = Selector(tables, shift=0)
        plain.previous = dict(enumerate(before.entries))
        unheld = plain.pulse({d: REQUEST for d in tables}, pair_at(timeline, after.pulse).grants)
        held_raises += sum(1 for d in tables if unheld[d] > after.entries[d])
    bench.expect(goal_checks >= 1000, f"only {goal_checks} goal entries compared with the model")

    # only the uncore draws, at an interval mean V squared between its rows and the unknown value
    uncore_vsq = [r.vsq for r in tables[DOMAINS - 1]] + [VSQ_UNKNOWN]
    odd = [(b, hex(power)) for b, power in ticks
           if uncore_vsq_of(power, min(uncore_vsq), max(uncore_vsq)) is None]
    bench.expect(not odd, f"{len(odd)} package powers match no uncore V squared in the table's range, "
                          f"first {odd[:3]}")
    compare_samples(bench, bench.samples, timeline, "held PL1")
    for sample in bench.samples:
        if sample.name == "lim_budget":
            expected = next((b for c, b, _ in reversed(lim_starts) if c <= sample.cycle), 0)
            bench.expect(sample.value == expected, f"LIM_BUDGET 0x{sample.value:X} in cycle {sample.cycle}, "
                                                   f"model 0x{expected:X}")

    # alert drop latency, SEQ_STATE and the first divider requests
    tick_starts = {b + TICK_START_DELAY for b, _ in ticks}
    merged = [number for number, alert in enumerate(alerts) if alert.start in tick_starts]
    bench.expect(len(merged) == 1, f"alerts {merged} start with a tick pass, planned one")
    for number, alert in enumerate(alerts):
        drop = next((i for i, s in enumerate(chosen) if s.drop and s.pulse == alert.start + 1), None)
        if drop is None:
            bench.fail(f"alert {number}: the model has no drop in cycle {alert.start + 1}")
            continue
        before, after = chosen[drop - 1].entries, chosen[drop].entries
        for which, domain, cycle, target in goal_reads:
            if which != number:
                continue
            delay = cycle - alert.pin
            expected = after[domain] if delay >= ALERT_GOAL_DELAY else before[domain]
            bench.expect(target == expected, f"alert {number}: SEQ_STATE[{domain}].target {target} in cycle "
                                             f"pin + {delay}, expected {expected} (goal from pin + {ALERT_GOAL_DELAY})")
        moving = [d for d in range(DOMAINS) if after[d] != before[d]]
        bench.expect(len(moving) == DOMAINS, f"alert {number}: only domains {moving} leave their entry")
        first_requests = {}
        for domain in moving:
            later = [(c, v) for c, v in bench.divider_requests[domain] if c > alert.start]
            if later:
                first_requests[domain] = later[0]
        cycles = sorted(c - alert.pin for c, _ in first_requests.values())
        expected_cycles = list(range(ALERT_DIVIDER_DELAY, ALERT_DIVIDER_DELAY + len(moving)))
        bench.expect(cycles == expected_cycles, f"alert {number}: first divider requests at pin + {cycles}, "
                                                f"expected pin + {expected_cycles}")
        for domain, (cycle, value) in first_requests.items():
            floor_divider = tables[domain][after[domain]].divider
            bench.expect(value == floor_divider, f"alert {number}: domain {domain} divider {value} in cycle {cycle}, "
                                                 f"floor entry {after[domain]} has {floor_divider}")
        LOG.info("alert %d: pin in cycle %d, goals %s -> %s, first divider requests at pin + %s", number,
                 alert.pin, before, after, cycles)

    # every request against the two selections around it
    result = check_requests(bench, tables, chosen, check_from)
    ordinary = result["ordinary"]
    requests = [rail for _, _, rail, _ in ordinary]
    changes = [changed for _, changed, _, _ in ordinary]
    published = [p.budget for p in timeline if not p.drop and p.cycle >= check_from]
    decreases = sum(1 for a, b in zip(published, published[1:]) if b < a)
    total = sum(requests)
    LOG.info("held PL1: %d ordinary ticks, %d budget decreases, %d rail requests (%.3f per tick, at most %d), "
             "%d entry changes (%.3f per tick), bound %d, %d goal entries compared, %d raises held back",
             len(ordinary), decreases, total, total / max(1, len(ordinary)), max(requests, default=0),
             sum(changes), sum(changes) / max(1, len(ordinary)), sum(b for _, _, _, b in ordinary),
             goal_checks, held_raises)
    bench.expect(len(ordinary) >= 150, f"only {len(ordinary)} ordinary ticks checked")
    bench.expect(decreases >= 20, f"only {decreases} budget decreases under the held limit")
    bench.expect(sum(1 for c in changes if c) >= 10, f"only {sum(1 for c in changes if c)} ticks changed an entry")
    bench.expect(result["floor_visits"] == 0, f"{result['floor_visits']} floor visits")

    # no floor entry after an ordinary decrease
    in_episode = {index for begin, end in episodes(chosen) for index in range(begin, end)}
    floor_entries = next((selection.entries for selection in chosen if selection.drop), [])
    bench.expect(len(floor_entries) == DOMAINS, "the model has no alert drop to give the floor entries")
    floor_decreases = 0
    for index in range(1, len(chosen)):
        selection = chosen[index]
        if index in in_episode or selection.pulse < check_from or not floor_entries:
            continue
        budget = pair_at(timeline, selection.pulse).budget
        before = pair_at(timeline, chosen[index - 1].pulse).budget
        floored = [d for d in range(DOMAINS) if selection.entries[d] == floor_entries[d]]
        if budget < before and floored:
            floor_decreases += 1
            bench.fail(f"budget 0x{before:X} to 0x{budget:X} at pulse {selection.pulse}: domains {floored} "
                       f"at their floor entries")

    # entries visited once settled, and rising entries while the budget recovers from an alert
    # The alert of tick 120 tracks the PL1 integrator down to the alert level, and
    # the budget then climbs for about 30 ticks, so the episode runs until it is back.
    recovering = recoveries(chosen, timeline)
    settled_from = first + SETTLE_TICK * INTERVAL
    visited = [set() for _ in range(DOMAINS)]
    settled = set()
    for index in range(1, len(chosen)):
        selection = chosen[index]
        if selection.pulse < settled_from:
            continue
        if index not in recovering:
            settled.add(selection.pulse)
            for domain in range(DOMAINS):
                visited[domain].add(selection.entries[domain])
        elif index - 1 not in in_episode and index not in in_episode:
            fallen = [d for d in range(DOMAINS) if selection.entries[d] < chosen[index - 1].entries[d]]
            bench.expect(not fallen, f"pulse {selection.pulse}: domains {fallen} fall from "
                                     f"{chosen[index - 1].entries} to {selection.entries} while the budget recovers")
    for sample in bench.samples:
        if not sample.name.startswith("state") or sample.cycle < settled_from:
            continue
        index = next((i for i in range(len(chosen) - 1, -1, -1) if chosen[i].cycle <= sample.cycle), None)
        if index is not None and index not in recovering:
            visited[int(sample.name[5:])].add(target_of(sample.value))
    for domain in range(DOMAINS):
        seen = sorted(visited[domain])
        bench.expect(bool(seen) and seen[-1] - seen[0] <= 1,
                     f"domain {domain}: goal entries {seen} from tick {SETTLE_TICK}, two adjacent allowed")
    LOG.info("entries visited from tick %d: %s, %d decreases to a floor entry", SETTLE_TICK,
             [sorted(v) for v in visited], floor_decreases)

    # regulator requests per settled tick
    settled_requests = [rail for pulse, _, rail, _ in ordinary if pulse in settled]
    rate = sum(settled_requests) / max(1, len(settled_requests))
    print(f"allocation_held_pl1: {rate:.3f} regulator requests per tick over {len(settled_requests)} ticks")
    bench.expect(len(settled_requests) >= 100, f"only {len(settled_requests)} settled ticks")
    bench.expect(rate <= REQUESTS_PER_TICK, f"{rate:.3f} regulator requests per settled tick, "
                                            f"at most {REQUESTS_PER_TICK} allowed")
    bench.finish()


async def held_alert(bench: Bench, alerts: list[Alert], start: int, goal_delay: int) -> list[tuple]:
    """An alert pass starting in cycle start; SEQ_STATE samples around the goal change."""
    pin = start - ALERT_START_DELAY
    task = cocotb.start_soon(bench.alert_pulse(pin, ALERT_HOLD))
    await bench.to_cycle(pin)
    reads = []
    order = list(range(DOMAINS))
    wanted = pin + goal_delay
    for domain in order:
        sample = await bench.sample(f"state{domain}", regmap.PMC_SEQ_STATE(domain), wanted)
        reads.append((len(alerts), domain, sample.cycle, target_of(sample.value)))
        wanted = sample.cycle + READ_PERIOD
    bench.expect(reads[0][2] == pin + goal_delay, f"SEQ_STATE read in cycle {reads[0][2]}, planned {pin + goal_delay}")
    set_cycle, release = await task
    bench.expect(set_cycle == pin, f"alert pin set in cycle {set_cycle}, planned {pin}")
    alerts.append(Alert(set_cycle, release))
    return reads


# =============================================================================
# Alert at every phase of a tick pass
# =============================================================================

PHASE_LOW = 0x3000
PHASE_HIGH = 0x6000
PHASE_ALERT_LEVEL = 0x4800
PHASE_KI = 0xFFFF                 # 1024 W per W and tick
PHASE_HOLD = 40
PHASE_DOMAINS = (0, 1, 2, 3)
PHASE_FIRST = -2
PHASE_LAST = PASS_LENGTH + 1
# alert passes that a tick pass starts into
PHASE_BEFORE = (-99, -75, -55, -40, -20, -5)


def phase_limiter() -> LimiterConfig:
    """Every loop open at its reset limit, so each tick requests LIM_MAX_BUDGET.

    The integrators reach a raised maximum in one tick, and the proportional
    gains are zero so that no loop error enters the request.
    """
    gains = {name: 0 if name.endswith("_kp") else PHASE_KI for name in LIMITER_GAINS}
    return LimiterConfig(pl1=regmap.PMC_LIM_POWER_RESET, pl2=regmap.PMC_LIM_POWER_RESET,
                         current=regmap.PMC_LIM_CURRENT_RESET, temp=regmap.PMC_LIM_TEMP_RESET,
                         alert_level=PHASE_ALERT_LEVEL, min_budget=regmap.PMC_LIM_MIN_RESET,
                         max_budget=PHASE_LOW, pl1_alpha=regmap.PMC_LIM_PL1_ALPHA_RESET,
                         pl2_alpha=regmap.PMC_LIM_PL2_ALPHA_RESET, gains=gains)


def phase_table(domain: int) -> list[Row]:
    return make_table(vid_base=16 + 2 * domain, vid_step=4, divider_base=6 + domain, divider_step=7,
                      nominal_base=0x200 + 0x40 * domain, nominal_step=0x180)


def phase_schedule(offset_to_alert: int) -> list[tuple[int, str]]:
    """Registers to sample, by cycle offset from the tick start.

    GRANT[0] differs between the tick pair, the drop and the alert pass pair in
    both directions, so it is sampled in cycle s+100, the one cycle in which a
    tick pass that the alert did not abort would show when the alert starts in
    cycle s+1.
    """
    rotation = ("grant0", "budget", "grant0", "grant1", "grant0", "grant2", "grant0", "grant3")
    schedule = []
    first = min(-24, offset_to_alert - 10)
    first -= (first - PASS_LENGTH) % READ_PERIOD
    last = max(offset_to_alert, 0) + PASS_LENGTH + 24
    for step, offset in enumerate(range(first, last, READ_PERIOD)):
        name = "grant0" if offset == PASS_LENGTH else rotation[step % len(rotation)]
        schedule.append((offset, name))
    return schedule


@cocotb.test()
async def allocation_alert_every_phase(dut):
    """Alert at every cycle offset of a running tick pass, raising and lowering ticks."""
    bench = Bench(dut)
    limiter = LimiterModel()
    await bench.start()
    tables = {d: phase_table(d) for d in PHASE_DOMAINS}
    await bench.program_pstate(tables)
    entries = [BudgetEntry(0x1C00, 0x4000, WATTS) for _ in range(DOMAINS)]
    await bench.program_budget(entries)
    floor_sum = sum(e.floor for e in entries)
    await bench.program_limiter(limiter, phase_limiter())
    await bench.calibrate()
    boundary = await bench.settle_interval()
    await bench.to_cycle(boundary + 100)
    limiter.disabled()
    await bench.write(regmap.PMC_GLB_CTRL, regmap.PMC_CTRL_ENABLE)
    demand = [tables[d][REQUEST].nominal if d in tables else 0 for d in range(DOMAINS)]

    step = int(os.environ.get("PMC_ALLOCATION_PHASE_STEP", "1"))
    phases = list(PHASE_BEFORE) + list(range(PHASE_FIRST, PHASE_LAST + 1, step))
    cases = [(k, direction) for k in phases for direction in ("raise", "lower")]
    alerts: list[Alert] = []
    case_log = []
    current = PHASE_LOW
    b = boundary + INTERVAL
    for k, direction in cases:
        # a tick that publishes the pair in force, then the tick under test
        new = PHASE_HIGH if current == PHASE_LOW else PHASE_LOW
        await bench.interval_boundary(b)
        bench.env.watchdog.kick()
        await bench.to_cycle(b + 170)
        await bench.write(regmap.PMC_LIM_MAX_BUDGET, new)
        b += INTERVAL
        s = b + TICK_START_DELAY
        pin = s + k - ALERT_START_DELAY
        task = cocotb.start_soon(bench.alert_pulse(pin, PHASE_HOLD))
        for offset, name in phase_schedule(k):
            register = regmap.PMC_BUD_BUDGET if name == "budget" else regmap.PMC_BUD_GRANT(int(name[5:]))
            await bench.sample(name, register, s + offset)
        set_cycle, release = await task
        bench.expect(set_cycle == pin, f"phase {k}: alert pin set in cycle {set_cycle}, planned {pin}")
        alerts.append(Alert(set_cycle, release))
        case_log.append((k, direction, s, current, new))
        current = new
        b += INTERVAL
    await bench.to_cycle(b + 200)

    # model over the whole run
    ticks = [(x, 0) for x in bench.boundaries if x >= boundary + INTERVAL]
    max_writes = [(c, v) for c, o, v in bench.writes if o == regmap.PMC_LIM_MAX_BUDGET]

    def config_at(cycle: int) -> None:
        limiter.config.max_budget = next((v for c, v in reversed(max_writes) if c < cycle), PHASE_LOW)

    lim_starts = limiter_starts(limiter, ticks, alerts, floor_sum, config_at)
    starts = [PassStart(c, budget, alert, entries, demand) for c, budget, alert in lim_starts]
    timeline = publications(starts, Publication(0, 0, [0] * DOMAINS))

    for k, direction, s, before, new in case_log:
        alert_start = s + k
        low, high = min(s, alert_start) - 30, max(s, alert_start) + PASS_LENGTH + 30
        window = [x for x in bench.samples if low <= x.cycle <= high]
        label = f"phase {k} {direction} (tick 0x{new:X} over 0x{before:X})"
        compare_samples(bench, window, timeline, label)

        # a tick pass that the alert aborts never shows its pair
        bench.expect(any(x.cycle == s + PASS_LENGTH and x.name == "grant0" for x in window),
                     f"{label}: no sample of cycle s + {PASS_LENGTH}")
        if 1 <= k < PASS_LENGTH:
            tick_budget = next(budget for c, budget, alert in lim_starts if c == s and not alert)
            tick_budget = max(tick_budget, floor_sum)
            tick_grants = water_fill(tick_budget, entries, demand, [False] * DOMAINS)
            for x in window:
                if not s + PASS_LENGTH <= x.cycle < alert_start + PASS_LENGTH:
                    continue
                pair = pair_at(timeline, x.cycle)
                if x.name == "budget":
                    stale, expected = tick_budget, pair.budget
                else:
                    stale, expected = tick_grants[int(x.name[5:])], pair.grants[int(x.name[5:])]
                if x.value == stale and x.value != expected:
                    bench.fail(f"{label}: the tick pass started in cycle {s} published its pre-alert pair, "
                               f"{x.name} 0x{x.value:X} in cycle {x.cycle} after the alert pass started in "
                               f"cycle {alert_start}, expected 0x{expected:X}")
        if k == 0:
            # one alert pass: a drop from the pair in force, then the lower of the two budgets
            held = pair_at(timeline, s)
            tick_budget = next(budget for c, budget, alert in lim_starts if c == s)
            tick_budget = max(tick_budget, floor_sum)
            tick_grants = water_fill(tick_budget, entries, demand, [False] * DOMAINS)
            for x in window:
                if not s + 1 <= x.cycle < s + PASS_LENGTH + 30:
                    continue
                pair = pair_at(timeline, x.cycle)
                index = None if x.name == "budget" else int(x.name[5:])
                if x.cycle < s + PASS_LENGTH:
                    stale = held.budget if index is None else held.grants[index]
                    text = "dropped no grant"
                else:
                    stale = tick_budget if index is None else tick_grants[index]
                    text = "published the clamped tick pair"
                expected = pair.budget if index is None else pair.grants[index]
                if x.value == stale and x.value != expected:
                    bench.fail(f"{label}: the pass with the alert edge in its issue cycle {text}, {x.name} "
                               f"0x{x.value:X} in cycle {x.cycle}, expected 0x{expected:X}")
        drop = next((p for p in timeline if p.drop and p.start == alert_start), None)
        bench.expect(drop is not None, f"{label}: the model has no alert drop for the pass of cycle {alert_start}")
        if drop is not None:
            LOG.info("%s: alert pass from 0x%X with 0x%X in force", label, drop.budget,
                     pair_at(timeline, alert_start).budget)
    drops = sum(1 for p in timeline if p.drop)
    LOG.info("%d cases, %d alert drops, %d samples", len(case_log), drops, len(bench.samples))
    bench.expect(drops == len(case_log), f"{drops} alert drops in {len(case_log)} cases")
    bench.finish()
