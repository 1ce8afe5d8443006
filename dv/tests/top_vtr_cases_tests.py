# =============================================================================
# top_vtr_cases_tests.py : voltage trimming review cases on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import os
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge, Lock, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402
from env import RegulatorConfig, TopConfig, TopEnv, as_int  # noqa: E402
from env.coverage import hit  # noqa: E402
from pmc_model import apb_timing  # noqa: E402
from pmc_model.sequencer import ENTRIES, Row, make_row, minimum_vid  # noqa: E402
from pmc_model.vtr import backoff_trim as model_backoff_trim  # noqa: E402
from pmc_model.vtr import implied_trim, slower_entry_trim, target_refused, window_refused  # noqa: E402
from top_reg_tests import raw_apb  # noqa: E402

R = regmap
LOG = logging.getLogger("cocotb.top_vtr")
LOG.setLevel(logging.INFO)

MASK32          = 0xFFFF_FFFF
COUNT_MAX       = MASK32
DOMAINS         = R.NUM_DOMAINS
CLUSTERS        = R.NUM_CLUSTERS
MONITORS        = 16
INTERVAL        = 256

# entry 12 at VID 90 and entry 11 at VID 80, as in the review cases
FAST            = 12
SLOW            = 11
VIDS            = [25 + 5 * e for e in range(12)] + [90, 95] + [min(150, 100 + 5 * e) for e in range(18)]
DIVIDERS        = [4 + 2 * e for e in range(ENTRIES)]
NOMINAL_STEP    = 0x40

# budget: full package budget, and a cut that fits entry 11 of domain 0 but not entry 12
BUDGET_WEIGHT   = 0x1C71
BUDGET_CAP      = 0xFA00
FULL_BUDGET     = 0xFA00
CUT_BUDGET      = 0x320
TEMP_LIMIT_MAX  = 0x7FF

# thresholds and targets, calibrated codes
WARNING_LEVEL   = 100
EMERGENCY_LEVEL = 40
LOWER           = 150
UPPER           = 200
MARGIN          = 240
INBAND          = 180
BELOW_BAND      = 130
WARN            = 90
EMERGENCY       = 30

SETTLE_SLACK    = 8
MAX_FAILURES    = 100


def trim_rows(nominal: bool) -> list[Row]:
    step = NOMINAL_STEP if nominal else 0
    return [make_row(VIDS[e], DIVIDERS[e], step * (e + 1)) for e in range(ENTRIES)]


def carried(trim: int, old: int, new: int) -> int:
    """Trim kept on a move to a slower entry."""
    return slower_entry_trim(trim, VIDS[old], VIDS[new])


def backoff_trim(entry: int, high: int, step: int, trim: int) -> int:
    """Trim after a back-off from t with the rail range's high end at the given VID."""
    return model_backoff_trim(VIDS[entry], high, step, trim)


def supported_entry(vid: int) -> int:
    """Highest entry whose untrimmed VID the given rail VID meets."""
    return max(e for e in range(ENTRIES) if VIDS[e] <= vid)


def window_word(window: int, backoff: int, holdoff: int) -> int:
    return (window & 0x1FF) | (backoff & 0x1F) << 16 | (holdoff & 0xFF) << 24


def target_word(lower: int, upper: int) -> int:
    return (lower & 0xFF) | (upper & 0xFF) << 8


# =============================================================================
# Port log: rail and divider handshakes, strobes and the safety rule
# =============================================================================


@dataclass
class RailRequest:
    rail: int
    vid: int
    tag: int
    raised: int
    accepted: int | None = None
    acked: int | None = None


class PortLog:
    """Every handshake at the ports, sampled at the falling edge.

    It keeps its own range of each rail from the acceptances and the matching
    acknowledges, and the highest divider that may be applied, and checks the
    voltage safety rule on them for every domain whose point is known.
    """

    def __init__(self, bench) -> None:
        self.bench = bench
        self.dut = bench.dut
        self.env = bench.env
        self.requests: list[RailRequest] = []
        self.waiting: RailRequest | None = None
        self.newest: dict[int, RailRequest] = {}
        self.acks: list[tuple[int, int, int]] = []
        self.div_requests: list[tuple[int, int, int]] = []
        self.div_acks: list[tuple[int, int, int]] = []
        self.strobes: list[int] = []
        initial = self.env.regulator_config.initial_vid
        self.low = [initial] * DOMAINS
        self.high = [initial] * DOMAINS
        self.div_high = [1] * DOMAINS
        self.div_pending: list[list[int]] = [[] for _ in range(DOMAINS)]
        self.violations: list[str] = []
        # PMC_VTR_TRACE=0,1 logs every handshake of those domains as it happens, which survives an RTL $stop
        traced = os.environ.get("PMC_VTR_TRACE", "")
        self.traced = {int(d) for d in traced.split(",") if d.strip()}
        self.task = cocotb.start_soon(self._run())

    def trace(self, domain: int, text: str) -> None:
        if domain in self.traced:
            LOG.info("cycle %d: domain %d %s", self.env.cycle, domain, text)

    async def _run(self) -> None:
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if self.env.clock_reset.in_reset:
                self.waiting = None
                continue
            cycle = self.env.cycle
            self._rail(cycle)
            self._divider(cycle)
            if as_int(dut.interval_strobe_o) == 1:
                self.strobes.append(cycle)
            self._safety(cycle)

    def _rail(self, cycle: int) -> None:
        dut = self.dut
        if as_int(dut.vr_ack_valid_i) == 1:
            rail, tag = as_int(dut.vr_ack_rail_i), as_int(dut.vr_ack_tag_i)
            self.acks.append((cycle, rail, tag))
            self.trace(rail, f"rail acknowledge tag {tag}")
            newest = self.newest.get(rail)
            if newest is not None and newest.tag == tag and newest.acked is None:
                newest.acked = cycle
                self.low[rail] = self.high[rail] = newest.vid
        if as_int(dut.vr_req_valid_o) == 1:
            fields = (as_int(dut.vr_req_rail_o), as_int(dut.vr_req_vid_o), as_int(dut.vr_req_tag_o))
            if self.waiting is None or (self.waiting.rail, self.waiting.vid, self.waiting.tag) != fields:
                self.waiting = RailRequest(*fields, raised=cycle)
                self.requests.append(self.waiting)
                self.trace(fields[0], f"rail request VID {fields[1]} tag {fields[2]}")
            if as_int(dut.vr_req_ready_i) == 1:
                request = self.waiting
                request.accepted = cycle
                self.trace(request.rail, f"rail VID {request.vid} accepted")
                self.newest[request.rail] = request
                self.low[request.rail] = min(self.low[request.rail], request.vid)
                self.high[request.rail] = max(self.high[request.rail], request.vid)
                self.waiting = None
        else:
            self.waiting = None

    def _divider(self, cycle: int) -> None:
        dut = self.dut
        acks, ack_values = as_int(dut.div_ack_i), as_int(dut.div_ack_value_i)
        requests, values = as_int(dut.div_req_o), as_int(dut.div_value_o)
        for domain in range(DOMAINS):
            if acks > 0 and acks >> domain & 1:
                value = ack_values >> (8 * domain) & 0xFF
                self.div_acks.append((cycle, domain, value))
                self.trace(domain, f"divider acknowledge {value}")
                pending = self.div_pending[domain]
                if value in pending:
                    del pending[:pending.index(value) + 1]
                self.div_high[domain] = max([value] + pending)
            if requests > 0 and requests >> domain & 1:
                value = values >> (8 * domain) & 0xFF
                self.div_requests.append((cycle, domain, value))
                self.trace(domain, f"divider request {value}")
                if value > self.div_high[domain]:
                    self._check_raise(cycle, domain, value)
                self.div_pending[domain].append(value)
                self.div_high[domain] = max(self.div_high[domain], value)

    def _check_raise(self, cycle: int, domain: int, value: int) -> None:
        if not self.bench.known[domain]:
            return
        needed = minimum_vid(self.bench.rows[domain], value)
        if needed is not None and self.low[domain] < needed:
            self.violations.append(f"cycle {cycle}: divider {value} of domain {domain} raised with the rail "
                                   f"possibly at {self.low[domain]}, below the untrimmed minimum {needed}")

    def _safety(self, cycle: int) -> None:
        for domain in range(CLUSTERS):
            if not self.bench.known[domain]:
                continue
            needed = minimum_vid(self.bench.rows[domain], self.div_high[domain])
            if needed is not None and self.low[domain] < needed - self.bench.limits[domain]:
                self.violations.append(f"cycle {cycle}: rail {domain} possibly at {self.low[domain]} under "
                                       f"divider {self.div_high[domain]}, below {needed} less L = "
                                       f"{self.bench.limits[domain]}")
                self.bench.known[domain] = False

    # ---- queries

    def rail_requests(self, rail: int, since: int) -> list[RailRequest]:
        return [r for r in self.requests if r.rail == rail and r.raised >= since]

    def accepted_since(self, since: int) -> list[RailRequest]:
        done = [r for r in self.requests if r.accepted is not None and r.accepted >= since]
        return sorted(done, key=lambda r: r.accepted)

    def divider_requests(self, domain: int, since: int) -> list[tuple[int, int]]:
        return [(c, v) for c, d, v in self.div_requests if d == domain and c >= since]

    def last_handshake(self, domain: int, since: int) -> int:
        """Last acknowledge of the domain's rail or divider since a cycle."""
        cycles = [c for c, d, _ in self.div_acks if d == domain and c >= since]
        cycles += [c for c, r, _ in self.acks if r == domain and c >= since]
        return max(cycles, default=since)


# =============================================================================
# Bench
# =============================================================================


class TrimBench:
    """pmc_top with trim tables, an even budget and the port log."""

    def __init__(self, dut, seed: int, nominal_domain: int | None = None) -> None:
        config = TopConfig(seed=seed, watchdog_cycles=400_000,
                           regulator=RegulatorConfig(settle_cycles=4, cycles_per_step=1))
        self.dut = dut
        self.env = TopEnv(dut, config)
        self.lock = Lock()
        self.failures: list[str] = []
        self.rows = {d: trim_rows(d == nominal_domain) for d in range(DOMAINS)}
        self.limits = [0] * DOMAINS
        self.known = [False] * DOMAINS
        self.env.clock_reset.on_reset(self._on_reset)
        self.log = PortLog(self)
        self.codes = [0xFF] * CLUSTERS
        self.follow_task = None

    def _on_reset(self, asserted: bool) -> None:
        if asserted:
            self.known = [False] * DOMAINS
            self.limits = [0] * DOMAINS

    @property
    def now(self) -> int:
        return self.env.cycle

    def fail(self, text: str) -> None:
        self.failures.append(text)
        LOG.error(text)
        if len(self.failures) > MAX_FAILURES:
            raise AssertionError("; ".join(self.failures[:20]))

    def expect(self, condition: bool, text: str) -> bool:
        if not condition:
            self.fail(text)
        return condition

    async def cycles(self, count: int) -> None:
        await self.env.cycles(count)

    # ---- APB

    async def write(self, offset: int, data: int, error: bool = False):
        async with self.lock:
            completion = await self.env.apb.write(offset, data)
        if completion.error != error:
            self.fail(f"write 0x{offset:04X} = 0x{data & MASK32:08X}: PSLVERR {int(completion.error)}, "
                      f"expected {int(error)}")
        return completion

    async def read(self, offset: int) -> int:
        async with self.lock:
            completion = await self.env.apb.read(offset)
        if completion.error:
            self.fail(f"read 0x{offset:04X}: PSLVERR")
        return completion.rdata & MASK32

    async def raw(self, setup_cycle: int, offset: int, write: bool, data: int = 0) -> tuple[int, int, int]:
        """One transfer driven by hand with its setup phase in the given cycle."""
        async with self.lock:
            await self.env.apb.idle()
            if self.now >= setup_cycle:
                raise AssertionError(f"setup cycle {setup_cycle} already passed at {self.now}")
            return await raw_apb(self.env, setup_cycle, offset, write, data)

    # ---- monitors

    def set_codes(self, cluster: int, code: int) -> None:
        self.codes[cluster] = code
        for monitor in range(MONITORS * cluster, MONITORS * (cluster + 1)):
            self.env.monitors.codes[monitor] = code
        self.env.monitors.apply()

    async def pulse_codes(self, cluster: int, code: int, cycles: int, after: int) -> None:
        self.set_codes(cluster, code)
        await self.cycles(cycles)
        self.set_codes(cluster, after)

    # ---- status

    async def status(self, cluster: int) -> tuple[int, int]:
        value = await self.read(R.PMC_VTR_STATUS(cluster))
        return value >> R.PMC_VTR_TRIM_LSB & 0x1F, value >> R.PMC_VTR_IMPLIED_LSB & 0xFF

    async def seq_state(self, domain: int) -> dict[str, int]:
        value = await self.read(R.PMC_SEQ_STATE(domain))
        return {
            "applied": value & 0x1F,
            "target": value >> R.PMC_SEQ_STATE_TARGET_LSB & 0x1F,
            "busy": int(bool(value & R.PMC_SEQ_STATE_BUSY)),
            "known": int(bool(value & R.PMC_SEQ_STATE_KNOWN)),
            "low": value >> R.PMC_SEQ_STATE_VID_LOW_LSB & 0xFF,
            "high": value >> R.PMC_SEQ_STATE_VID_HIGH_LSB & 0xFF,
        }

    async def wait_idle(self, domain: int, entry: int, trim: int | None = None, limit: int = 60_000) -> dict:
        """Wait until the domain sits idle on the entry, at VID_e - t for the given t if one is given."""
        start = self.now
        state = None
        while self.now - start < limit:
            state = await self.seq_state(domain)
            vid = None if trim is None else VIDS[entry] - trim
            if state["known"] and not state["busy"] and state["applied"] == entry and state["target"] == entry \
                    and state["low"] == state["high"] and (vid is None or state["low"] == vid):
                self.known[domain] = True
                return state
            await self.cycles(16)
            self.env.watchdog.kick()
        raise AssertionError(f"domain {domain} not idle on entry {entry} (trim {trim}) within {limit} cycles: "
                             f"{state}")

    async def wait_trim(self, cluster: int, trim: int, entry: int = FAST, limit: int = 200_000) -> None:
        start = self.now
        seen = None
        while self.now - start < limit:
            seen, _ = await self.status(cluster)
            if seen == trim:
                break
            await self.cycles(32)
            self.env.watchdog.kick()
        else:
            raise AssertionError(f"cluster {cluster} trim {seen}, never reached {trim} within {limit} cycles")
        await self.wait_idle(cluster, entry, trim)

    async def next_strobe(self) -> int:
        count = len(self.log.strobes)
        while len(self.log.strobes) == count:
            await FallingEdge(self.dut.clk_i)
        return self.log.strobes[-1]

    def strobe_after(self, cycle: int, count: int = 1) -> int:
        """Cycle of the count-th strobe after a cycle, from the strobe period."""
        last = self.log.strobes[-1]
        while last <= cycle:
            last += INTERVAL
        return last + INTERVAL * (count - 1)

    async def wait_for(self, predicate, limit: int, text: str) -> None:
        """Return in the cycle in which the predicate holds, after the port log has sampled it."""
        for _ in range(limit):
            if predicate():
                return
            await FallingEdge(self.dut.clk_i)
            await Timer(1, unit="ps")
        raise AssertionError(f"{text} not seen within {limit} cycles")

    # ---- settings

    async def configure(self, cluster: int, window: int = 1, backoff: int = 2, holdoff: int = 0,
                        lower: int = LOWER, upper: int = UPPER) -> None:
        await self.write(R.PMC_VTR_TARGET(cluster), target_word(lower, upper))
        await self.write(R.PMC_VTR_WINDOW(cluster), window_word(window, backoff, holdoff))

    async def enable(self, cluster: int, on: bool) -> None:
        await self.write(R.PMC_VTR_CTRL(cluster), int(on))

    async def set_limit(self, cluster: int, limit: int) -> None:
        """L written while trimming is disabled and the rail is untrimmed, so it is accepted."""
        await self.write(R.PMC_VTR_LIMIT(cluster), limit)
        self.limits[cluster] = limit
        seen = await self.read(R.PMC_VTR_LIMIT(cluster))
        self.expect(seen == limit, f"VTR_LIMIT[{cluster}] reads {seen} after writing {limit}")

    async def start_trim(self, cluster: int, limit: int, window: int = 1, backoff: int = 2,
                         holdoff: int = 0, code: int = MARGIN) -> None:
        """Disable, wait for the untrimmed rail, write L and the settings, and enable with the given codes."""
        await self.enable(cluster, False)
        await self.wait_untrimmed(cluster)
        await self.set_limit(cluster, limit)
        await self.configure(cluster, window, backoff, holdoff)
        self.set_codes(cluster, code)
        await self.enable(cluster, True)

    async def wait_untrimmed(self, cluster: int, limit: int = 20_000) -> None:
        start = self.now
        while self.now - start < limit:
            trim, implied = await self.status(cluster)
            if trim == 0 and implied == 0:
                return
            await self.cycles(16)
        raise AssertionError(f"VTR_STATUS[{cluster}] never read TRIM 0 and IMPLIED 0 after the disable")

    async def budget(self, value: int) -> None:
        """Package budget held at value by the limiter's minimum and maximum."""
        if value < FULL_BUDGET:
            await self.write(R.PMC_LIM_MIN_BUDGET, value)
            await self.write(R.PMC_LIM_MAX_BUDGET, value)
        else:
            await self.write(R.PMC_LIM_MAX_BUDGET, value)
            await self.write(R.PMC_LIM_MIN_BUDGET, value)

    # ---- bring-up

    async def start(self) -> None:
        await self.env.start()

    async def bring_up(self, entry: int = FAST) -> None:
        """Tables, budget and thresholds, then every domain idle and untrimmed on the entry."""
        await self.write(R.PMC_PWE_INTERVAL, INTERVAL)
        for cluster in range(CLUSTERS):
            await self.write(R.PMC_CPM_THRESHOLD(cluster), WARNING_LEVEL | EMERGENCY_LEVEL << 8)
        for domain in range(DOMAINS):
            for e, row in enumerate(self.rows[domain]):
                word0, word1 = row.words()
                await self.write(R.PMC_PSTATE_W0(domain, e), word0)
                await self.write(R.PMC_PSTATE_W1(domain, e), word1)
            self.env.watchdog.kick()
        mask = (1 << DOMAINS) - 1
        await self.write(R.PMC_GLB_PST_COMMIT, mask)
        await self.poll(R.PMC_GLB_PST_DONE, mask, "P-state commits")
        await self.write(R.PMC_GLB_PST_DONE, mask)
        for domain in range(DOMAINS):
            await self.write(R.PMC_BUD_WEIGHT(domain), BUDGET_WEIGHT)
            await self.write(R.PMC_BUD_CAP(domain), BUDGET_CAP)
            await self.write(R.PMC_BUD_FLOOR(domain), 0)
        await self.write(R.PMC_GLB_TBL_COMMIT, R.PMC_TBL_BUDGET)
        await self.poll(R.PMC_GLB_TBL_DONE, R.PMC_TBL_BUDGET, "budget commit")
        await self.write(R.PMC_LIM_MAX_BUDGET, FULL_BUDGET)
        await self.write(R.PMC_LIM_MIN_BUDGET, FULL_BUDGET)
        await self.write(R.PMC_LIM_ALERT_LEVEL, FULL_BUDGET)
        await self.write(R.PMC_LIM_TEMP, TEMP_LIMIT_MAX)
        await self.write(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
        for domain in range(DOMAINS):
            await self.write(R.PMC_SEQ_REQUEST(domain), entry)
        for domain in range(DOMAINS):
            await self.wait_idle(domain, entry, 0, limit=200_000)

    async def poll(self, offset: int, mask: int, text: str, limit: int = 40_000) -> None:
        start = self.now
        while self.now - start < limit:
            if await self.read(offset) & mask == mask:
                return
            await self.cycles(16)
        raise AssertionError(f"{text} not done within {limit} cycles")

    # ---- monitor codes that follow the rail

    def follow_rail(self, cluster: int, code_at, stop: list[bool]) -> None:
        """Drive the cluster's codes from the newest accepted VID of its rail in every cycle.

        The codes move when a request is accepted, as the rail starts to ramp,
        so the minimum pipeline holds the new codes by the time the request is
        acknowledged and the next window starts.
        """
        async def run() -> None:
            while not stop[0]:
                await FallingEdge(self.dut.clk_i)
                newest = self.log.newest.get(cluster)
                vid = newest.vid if newest is not None else self.log.low[cluster]
                code = max(0, min(255, code_at(vid)))
                if code != self.codes[cluster]:
                    self.set_codes(cluster, code)
        self.follow_task = cocotb.start_soon(run())

    # ---- end

    def finish(self) -> None:
        for text in self.log.violations[:20]:
            self.fail(text)
        self.env.finish()
        if self.failures:
            raise AssertionError(f"{len(self.failures)} failures, first: " + "; ".join(self.failures[:10]))


async def trim_bench(dut, seed: int, nominal_domain: int | None = None) -> TrimBench:
    bench = TrimBench(dut, seed, nominal_domain)
    await bench.start()
    await bench.bring_up()
    return bench


# =============================================================================
# Design review R23: a budget cut on a trimmed rail
# =============================================================================


@cocotb.test()
async def vtr_cut_on_trimmed_rail(dut):
    """A budget cut from entry 12 to entry 11 on a trimmed rail never raises the rail.

    With t = 31 the rail stays at VID 59 and the carried trim is 21, with t = 5
    the rail is lowered to the untrimmed VID 80 and the carried trim is 0. Every
    regulator request of the domain after the cut is checked. Restoring the
    budget moves the rail to the untrimmed VID 90, acknowledged, before the
    divider of entry 12 is requested. The memory of entry 12 then holds the
    trim of before the cut, so the domain climbs back to it by one step per
    acknowledged request, each raised after the acknowledge of the one before.
    """
    bench = await trim_bench(dut, seed=25, nominal_domain=0)
    cluster = 0
    for limit in (31, 5):
        await bench.start_trim(cluster, limit)
        await bench.wait_trim(cluster, limit)
        bench.set_codes(cluster, INBAND)
        await bench.cycles(2 * INTERVAL)
        level = VIDS[FAST] - limit
        expected = carried(limit, FAST, SLOW)

        # cut
        start = bench.now
        await bench.budget(CUT_BUDGET)
        await bench.wait_idle(cluster, SLOW, expected)
        requests = bench.log.rail_requests(cluster, start)
        raised = [r.vid for r in requests if r.vid > level]
        bench.expect(not raised, f"t = {limit}: cut to entry {SLOW} raised rail {cluster} from {level} to {raised}")
        wanted = VIDS[SLOW] - expected
        if wanted == level:
            bench.expect(not requests, f"t = {limit}: rail kept at {level}, yet requests {[r.vid for r in requests]}")
            hit("top.vtr.transition", "slower_carry")
        else:
            bench.expect([r.vid for r in requests] == [wanted],
                         f"t = {limit}: cut requests {[r.vid for r in requests]}, expected one to {wanted}")
            hit("top.vtr.transition", "slower_lowered")
        dividers = [v for _, v in bench.log.divider_requests(cluster, start)]
        LOG.info("t = %d: cut from VID %d, rail requests %s, divider requests %s", limit, level,
                 [r.vid for r in requests], dividers)
        bench.expect(dividers == [DIVIDERS[SLOW]], f"t = {limit}: divider requests {dividers} on the cut, "
                                                   f"expected [{DIVIDERS[SLOW]}]")
        trim, implied = await bench.status(cluster)
        bench.expect(trim == expected and implied == expected,
                     f"t = {limit}: VTR_STATUS after the cut TRIM {trim} IMPLIED {implied}, expected {expected}")

        # raise back to the faster entry, then the climb to its memory
        start = bench.now
        await bench.budget(FULL_BUDGET)
        await bench.wait_idle(cluster, FAST, limit)
        requests = bench.log.rail_requests(cluster, start)
        dividers = bench.log.divider_requests(cluster, start)
        LOG.info("t = %d: raise, rail requests %s, divider requests %s", limit,
                 [(r.vid, r.raised, r.acked) for r in requests], dividers)
        climb = [VIDS[FAST] - step for step in range(1, limit + 1)]
        bench.expect([r.vid for r in requests] == [VIDS[FAST]] + climb,
                     f"t = {limit}: raise requests {[r.vid for r in requests]}, expected [{VIDS[FAST]}] untrimmed "
                     f"and the climb {climb}")
        bench.expect([v for _, v in dividers] == [DIVIDERS[FAST]],
                     f"t = {limit}: raise divider requests {dividers}, expected [{DIVIDERS[FAST]}]")
        if requests and dividers:
            acked = requests[0].acked
            bench.expect(acked is not None and acked < dividers[0][0],
                         f"t = {limit}: divider {DIVIDERS[FAST]} requested in cycle {dividers[0][0]}, rail "
                         f"acknowledged in cycle {acked}")
            bench.expect(len(requests) < 2 or requests[1].raised > dividers[0][0],
                         f"t = {limit}: climb request in cycle {requests[1].raised if len(requests) > 1 else None} "
                         f"ahead of the divider request in cycle {dividers[0][0]}")
            hit("top.vtr.transition", "faster_untrimmed")
        for before, after in zip(requests, requests[1:]):
            bench.expect(before.acked is not None and before.acked < after.raised,
                         f"t = {limit}: request {after.vid} raised in cycle {after.raised} before the acknowledge "
                         f"of {before.vid} (cycle {before.acked})")
        trim, implied = await bench.status(cluster)
        bench.expect(trim == limit and implied == limit, f"t = {limit}: VTR_STATUS after the raise TRIM {trim} "
                                                         f"IMPLIED {implied}, expected the memory {limit}")
    bench.finish()


# =============================================================================
# Design review R24: a warning in every phase of a trim move
# =============================================================================


async def settle_clusters(bench: TrimBench, clusters: list[int], trim: int) -> dict[int, int]:
    """Lower each cluster with margin until its t reaches the given value, then hold it in band."""
    reached: dict[int, int] = {}
    for cluster in clusters:
        bench.set_codes(cluster, MARGIN)
    start = bench.now
    while len(reached) < len(clusters):
        for cluster in clusters:
            if cluster in reached:
                continue
            seen, _ = await bench.status(cluster)
            if seen >= trim:
                bench.set_codes(cluster, INBAND)
                reached[cluster] = seen
        await bench.cycles(8)
        bench.env.watchdog.kick()
        if bench.now - start > 100_000:
            raise AssertionError(f"clusters {clusters} did not reach t = {trim}: {reached}")
    for cluster in clusters:
        await bench.wait_idle(cluster, FAST, reached[cluster])
    return reached


def round_robin_after(first: int, clusters: list[int]) -> list[int]:
    return sorted((c for c in clusters if c != first), key=lambda c: (c - first) % DOMAINS)


async def warning_waiting(bench: TrimBench, backoff: int) -> None:
    """Three decreases at one window end behind a regulator that is not ready, the last one warned."""
    clusters = [0, 1, 2]
    trims = await settle_clusters(bench, clusters, 3)
    levels = {c: VIDS[FAST] - trims[c] for c in clusters}
    counts = {c: await bench.read(R.PMC_VTR_BACKOFFS(c)) for c in clusters}

    await bench.next_strobe()
    bench.env.regulator.hold_ready = True
    for cluster in clusters:
        bench.set_codes(cluster, MARGIN)
    start = bench.now
    await bench.wait_for(lambda: as_int(bench.dut.vr_req_valid_o) == 1, 4 * INTERVAL, "a trim decrease")
    await bench.cycles(2)
    first = as_int(bench.dut.vr_req_rail_o)
    if first not in clusters:
        raise AssertionError(f"rail {first} on the channel, expected one of {clusters}")
    second, warned = round_robin_after(first, clusters)
    bench.set_codes(first, INBAND)
    bench.set_codes(second, INBAND)
    await bench.pulse_codes(warned, WARN, 4, INBAND)
    await bench.cycles(12)
    bench.env.regulator.hold_ready = False
    for cluster in clusters:
        await bench.wait_idle(cluster, FAST)

    accepted = [(r.rail, r.vid) for r in bench.log.accepted_since(start)][:3]
    LOG.info("waiting: t %s, channel %d, round robin %d, warned %d, accepted %s", trims, first, second, warned,
             [(r.rail, r.vid, r.accepted) for r in bench.log.accepted_since(start)][:5])
    raise_vid = VIDS[FAST] - backoff_trim(FAST, levels[warned], backoff, trims[warned] + 1)
    expected = [(first, levels[first] - 1), (warned, raise_vid), (second, levels[second] - 1)]
    bench.expect(accepted == expected, f"waiting: accepted {accepted}, expected {expected} (back-off raise of "
                                       f"rail {warned} ahead of the decrease of rail {second})")
    lowered = [r.vid for r in bench.log.rail_requests(warned, start) if r.vid < levels[warned]]
    bench.expect(not lowered, f"waiting: the dropped decrease of rail {warned} went out as {lowered}")
    backoffs = await bench.read(R.PMC_VTR_BACKOFFS(warned))
    bench.expect(backoffs == counts[warned] + 1, f"waiting: VTR_BACKOFFS[{warned}] {backoffs}, "
                                                 f"expected {counts[warned] + 1}")
    if accepted == expected:
        hit("top.vtr.warning", "waiting")
        hit("top.vtr.backoff", "ahead_of_decrease")
        hit("top.vtr.backoff", "dropped_decrease")


async def warning_in_move(bench: TrimBench, phase: str, backoff: int) -> None:
    """One trim decrease of cluster 0 with a warning while it is raised, accepted or acknowledged."""
    cluster = 0
    trims = await settle_clusters(bench, [cluster], 3)
    level = VIDS[FAST] - trims[cluster]
    count = await bench.read(R.PMC_VTR_BACKOFFS(cluster))
    await bench.next_strobe()
    regulator = bench.env.regulator
    start = bench.now

    if phase == "raised":
        regulator.hold_ready = True
        bench.set_codes(cluster, MARGIN)
        await bench.wait_for(lambda: as_int(bench.dut.vr_req_valid_o) == 1, 4 * INTERVAL, "a trim decrease")
        high = level
    elif phase == "accepted":
        regulator.withhold_ack.add(cluster)
        bench.set_codes(cluster, MARGIN)
        await bench.wait_for(lambda: any(r.accepted for r in bench.log.rail_requests(cluster, start)),
                             4 * INTERVAL, "an accepted trim decrease")
        high = level
    else:
        bench.set_codes(cluster, MARGIN)
        await bench.wait_for(lambda: any(r.acked for r in bench.log.rail_requests(cluster, start)),
                             4 * INTERVAL, "an acknowledged trim decrease")
        high = level - 1
    bench.set_codes(cluster, INBAND)
    decrease = bench.log.rail_requests(cluster, start)
    await bench.pulse_codes(cluster, WARN, 4, INBAND)
    if phase == "raised":
        await bench.cycles(8)
        regulator.hold_ready = False
    elif phase == "accepted":
        await bench.wait_for(lambda: len([r for r in bench.log.rail_requests(cluster, start) if r.accepted]) >= 2,
                             200, "the back-off raise")
        regulator.withhold_ack.discard(cluster)
    expected_trim = backoff_trim(FAST, high, backoff, trims[cluster] + 1)
    await bench.wait_for(lambda: any(r.acked for r in bench.log.rail_requests(cluster, start)[1:]),
                         400, "the acknowledge of the back-off raise")
    trim, _ = await bench.status(cluster)

    vids = [r.vid for r in bench.log.rail_requests(cluster, start)]
    expected = [level - 1, VIDS[FAST] - expected_trim]
    LOG.info("%s: level %d, requests %s, TRIM %d", phase, level,
             [(r.vid, r.raised, r.accepted, r.acked) for r in bench.log.rail_requests(cluster, start)], trim)
    bench.expect(vids[:2] == expected and decrease and decrease[0].vid == level - 1,
                 f"{phase}: rail {cluster} requests {vids}, expected {expected} first")
    bench.expect(trim == expected_trim, f"{phase}: VTR_STATUS TRIM {trim} after the back-off, "
                                        f"expected {expected_trim} from R = {high}")
    backoffs = await bench.read(R.PMC_VTR_BACKOFFS(cluster))
    bench.expect(backoffs == count + 1, f"{phase}: VTR_BACKOFFS {backoffs}, expected {count + 1}")
    if vids[:2] == expected:
        hit("top.vtr.warning", phase)
    await bench.wait_idle(cluster, FAST)


async def warning_persisting(bench: TrimBench, backoff: int) -> None:
    """A warning held from t = 7 walks the rail up by B per acknowledged raise to the table VID."""
    cluster = 0
    trims = await settle_clusters(bench, [cluster], 7)
    level = VIDS[FAST] - trims[cluster]
    count = await bench.read(R.PMC_VTR_BACKOFFS(cluster))
    start = bench.now
    bench.set_codes(cluster, WARN)
    await bench.wait_idle(cluster, FAST, 0)
    await bench.cycles(4 * INTERVAL)
    vids = [r.vid for r in bench.log.rail_requests(cluster, start)]
    bench.set_codes(cluster, INBAND)

    expected, vid = [], level
    while vid < VIDS[FAST]:
        vid = min(VIDS[FAST], vid + backoff)
        expected.append(vid)
    backoffs = await bench.read(R.PMC_VTR_BACKOFFS(cluster))
    LOG.info("persisting: from %d, requests %s, back-offs %d to %d", level, vids, count, backoffs)
    bench.expect(vids == expected, f"persisting: rail {cluster} requests {vids}, expected {expected}")
    bench.expect(backoffs == count + len(expected) + 1,
                 f"persisting: VTR_BACKOFFS {backoffs}, expected {count + len(expected) + 1} (one per raise "
                 f"and one at the last acknowledge)")
    for request in bench.log.rail_requests(cluster, start)[1:]:
        previous = [r for r in bench.log.rail_requests(cluster, start) if r.raised < request.raised][-1]
        bench.expect(previous.acked is not None and previous.acked < request.raised,
                     f"persisting: request {request.vid} raised in cycle {request.raised} before the acknowledge "
                     f"of {previous.vid}")
    if vids == expected:
        hit("top.vtr.warning", "persisting")


async def warning_raise_pending(bench: TrimBench) -> None:
    """A warning edge in the cycle after a TrimRaise, before its raise is on the range, with B = 1.

    The back-off then meets R = VID_e - t of the old trim, so max(0, VID_e - R
    - B) equals the base t - 1. The sequencer's rule takes at least one step
    and gives t - 2.
    """
    cluster = 0
    await bench.write(R.PMC_VTR_WINDOW(cluster), window_word(1, 1, 0))
    trims = await settle_clusters(bench, [cluster], 4)
    old = trims[cluster]
    counts = [await bench.read(R.PMC_VTR_RAISED(cluster)), await bench.read(R.PMC_VTR_BACKOFFS(cluster))]
    strobe = await bench.next_strobe()
    bench.set_codes(cluster, BELOW_BAND)

    # the window ending at the next strobe w gives TrimRaise, and the flag rises in w+1
    end = strobe + INTERVAL
    await bench.env.clock_reset.to_cycle(end - 1)
    bench.set_codes(cluster, WARN)
    await bench.cycles(4)
    bench.set_codes(cluster, INBAND)
    await bench.cycles(40)
    trim, _ = await bench.status(cluster)
    after = [await bench.read(R.PMC_VTR_RAISED(cluster)), await bench.read(R.PMC_VTR_BACKOFFS(cluster))]
    expected = backoff_trim(FAST, VIDS[FAST] - old, 1, old - 1)
    LOG.info("raise pending: t %d, TrimRaise at %d, TRIM %d after the back-off, RAISED and BACKOFFS %s to %s",
             old, end, trim, counts, after)
    bench.expect(after == [counts[0] + 1, counts[1] + 1],
                 f"raise pending: RAISED and BACKOFFS {counts} to {after}, expected one of each")
    bench.expect(trim == expected, f"raise pending: TRIM {trim} after a back-off on the TrimRaise of t = {old} "
                                   f"with B = 1, expected {expected}")
    if trim == expected and after == [counts[0] + 1, counts[1] + 1]:
        hit("top.vtr.warning", "raise_pending")
    await bench.wait_idle(cluster, FAST)
    await bench.write(R.PMC_VTR_WINDOW(cluster), window_word(1, 2, 0))


@cocotb.test()
async def vtr_warning_phases(dut):
    """A warning in every phase of a trim decrease: waiting, raised, accepted and acknowledged.

    The queued decrease is dropped, and the back-off raise, taken from the
    high end of the rail range, goes out ahead of another cluster's decrease
    that the round robin would serve first. A warning edge in the cycle after
    a TrimRaise with B = 1 still lowers t by one step more. A held warning then
    walks the rail to its table VID, one back-off per acknowledged raise.
    """
    bench = await trim_bench(dut, seed=26)
    backoff = 2
    for cluster in (0, 1, 2):
        await bench.start_trim(cluster, 31, backoff=backoff, code=INBAND)
    await warning_waiting(bench, backoff)
    for phase in ("raised", "accepted", "acknowledged"):
        await warning_in_move(bench, phase, backoff)
    await warning_raise_pending(bench)
    await warning_persisting(bench, backoff)
    bench.finish()


# =============================================================================
# Design review R25 and rail timeouts on trim moves
# =============================================================================


async def rail_timeout(bench: TrimBench, trim: int, backoff: int, warn: bool) -> None:
    """A trim move whose acknowledge never comes, the divider bound after it, then an error clear."""
    cluster = 0
    await bench.start_trim(cluster, trim if warn else 31, backoff=backoff, code=MARGIN if warn else INBAND)
    if warn:
        await bench.wait_trim(cluster, trim)
        bench.set_codes(cluster, INBAND)
        await bench.cycles(2 * INTERVAL)
    else:
        await bench.wait_idle(cluster, FAST, 0)
    level = VIDS[FAST] - (trim if warn else 0)
    await bench.write(R.PMC_SEQ_ACK_TIMEOUT, 64)
    bench.env.regulator.withhold_ack.add(cluster)
    start = bench.now

    if warn:
        await bench.pulse_codes(cluster, WARN, 4, INBAND)
        moved = min(VIDS[FAST], level + backoff)
    else:
        await bench.next_strobe()
        bench.set_codes(cluster, MARGIN)
        await bench.wait_for(lambda: bench.log.rail_requests(cluster, start), 4 * INTERVAL, "a trim decrease")
        bench.set_codes(cluster, INBAND)
        moved = level - 1
    await bench.poll(R.PMC_SEQ_ERROR, 1 << (R.PMC_SEQ_ERR_ACK_LSB + cluster), "the acknowledge timeout")
    await bench.cycles(200)

    # blocked: range from the old level to the timed-out request, divider on the entry the low end supports
    low, high = min(level, moved), max(level, moved)
    entry = supported_entry(low)
    state = await bench.seq_state(cluster)
    requests = [r.vid for r in bench.log.rail_requests(cluster, start)]
    dividers = [v for _, v in bench.log.divider_requests(cluster, start)]
    trim_now, implied = await bench.status(cluster)
    label = "back-off raise" if warn else "trim decrease"
    bench.expect(requests == [moved], f"{label} timeout: rail requests {requests}, expected [{moved}] only")
    bench.expect((state["low"], state["high"]) == (low, high),
                 f"{label} timeout: SEQ_STATE range {state['low']} to {state['high']}, expected {low} to {high}")
    bench.expect(dividers == [DIVIDERS[entry]] and bench.env.clock_generator.applied[cluster] == DIVIDERS[entry],
                 f"{label} timeout: divider requests {dividers}, applied "
                 f"{bench.env.clock_generator.applied[cluster]}, expected entry {entry} divider {DIVIDERS[entry]}")
    goal = state["target"]
    expected_implied = implied_trim(VIDS[goal], low, True)
    bench.expect(goal == FAST, f"{label} timeout: goal entry {goal}, expected {FAST} kept")
    bench.expect(implied == expected_implied, f"{label} timeout: IMPLIED {implied}, expected {expected_implied} "
                                              f"from goal entry {goal} and low end {low}")
    bench.expect(trim_now == 0, f"{label} timeout: TRIM {trim_now} with the divider on the floor entry, "
                                f"expected 0")
    LOG.info("%s timeout: SEQ_STATE %s, TRIM %d, IMPLIED %d, rail requests %s, divider requests %s", label, state,
             trim_now, implied, requests, dividers)
    hit("top.vtr.error", "backoff_timeout" if warn else "trim_timeout")

    # clear the error; the rail must reach the untrimmed VID before the divider goes back up
    clear = bench.now
    await bench.write(R.PMC_SEQ_ERROR, 1 << (R.PMC_SEQ_ERR_ACK_LSB + cluster))
    await bench.cycles(20)
    bench.env.regulator.withhold_ack.discard(cluster)
    await bench.wait_idle(cluster, FAST)
    raises = [(c, v) for c, v in bench.log.divider_requests(cluster, clear) if v > DIVIDERS[entry]]
    reached = [r for r in bench.log.rail_requests(cluster, clear) if r.vid >= VIDS[FAST] and r.acked is not None]
    bench.expect(raises and reached and reached[0].acked < raises[0][0],
                 f"{label} resume: divider raises {raises}, rail requests "
                 f"{[(r.vid, r.acked) for r in bench.log.rail_requests(cluster, clear)]}")
    trim_now, implied = await bench.status(cluster)
    state = await bench.seq_state(cluster)
    LOG.info("%s resume: divider raises %s, rail requests %s, SEQ_STATE %s", label, raises,
             [(r.vid, r.raised, r.acked) for r in bench.log.rail_requests(cluster, clear)], state)
    bench.expect(state["low"] == VIDS[FAST] - trim_now and implied == trim_now,
                 f"{label} resume: rail at {state['low']} with TRIM {trim_now} IMPLIED {implied}")
    if raises and reached:
        hit("top.vtr.error", "resumed")
    await bench.write(R.PMC_SEQ_ACK_TIMEOUT, 0xFFFF)


@cocotb.test()
async def vtr_backoff_raise_timeout(dut):
    """A back-off raise from t = 20 (rail 70, B = 4) times out, as in design review case R25.

    The range stays 70 to 74, no further rail request goes out, the divider is
    lowered to entry 9, the highest entry whose untrimmed VID 70 meets, and
    VTR_STATUS.IMPLIED reads the trim that the range implies. After the error
    clear the rail reaches the untrimmed VID 90, acknowledged, before the
    divider of entry 12 is requested.
    """
    bench = await trim_bench(dut, seed=27)
    await rail_timeout(bench, 20, 4, warn=True)
    bench.finish()


@cocotb.test()
async def vtr_trim_move_timeout(dut):
    """A trim decrease from VID 90 to 89 times out.

    The range widens to 89 to 90, voltage changes stop, the divider goes down
    to entry 11, the highest entry whose untrimmed VID 89 meets, and IMPLIED
    reads 1. The error clear resumes with the rail at the untrimmed VID ahead
    of the divider raise.
    """
    bench = await trim_bench(dut, seed=28)
    await rail_timeout(bench, 0, 2, warn=False)
    bench.finish()


@cocotb.test()
async def vtr_divider_timeout(dut):
    """A divider timeout on a cut from entry 12 at t = 15 clears t.

    The cut keeps the rail at VID 75 with a carried trim of 5 and lowers the
    divider, whose acknowledge is withheld. After the divider timeout TRIM
    reads 0, the rail goes to the untrimmed VID 80 of entry 11 by an ordinary
    raise, the cluster runs at its fallback skip ratio, and after the clear
    the domain settles on entry 11 untrimmed with no divider raise.
    """
    bench = await trim_bench(dut, seed=36, nominal_domain=0)
    cluster, limit = 0, 15
    await bench.start_trim(cluster, limit)
    await bench.wait_trim(cluster, limit)
    bench.set_codes(cluster, INBAND)
    await bench.cycles(2 * INTERVAL)
    await bench.write(R.PMC_SEQ_DIV_TIMEOUT, 64)
    bench.env.clock_generator.withhold.add(cluster)
    start = bench.now
    await bench.budget(CUT_BUDGET)
    await bench.poll(R.PMC_SEQ_ERROR, 1 << (R.PMC_SEQ_ERR_DIV_LSB + cluster), "the divider timeout")
    await bench.cycles(100)

    trim, implied = await bench.status(cluster)
    state = await bench.seq_state(cluster)
    skip = await bench.read(R.PMC_DRP_SKIP(cluster))
    fallback = await bench.read(R.PMC_DRP_FALLBACK)
    requests = [(r.vid, r.acked) for r in bench.log.rail_requests(cluster, start)]
    dividers = [v for _, v in bench.log.divider_requests(cluster, start)]
    LOG.info("divider timeout: TRIM %d IMPLIED %d, SEQ_STATE %s, rail requests %s, divider requests %s, skip %d",
             trim, implied, state, requests, dividers, skip)
    bench.expect(dividers == [DIVIDERS[SLOW]], f"divider timeout: divider requests {dividers}, "
                                               f"expected [{DIVIDERS[SLOW]}]")
    bench.expect(trim == 0, f"divider timeout: TRIM {trim}, expected 0")
    bench.expect([vid for vid, _ in requests] == [VIDS[SLOW]] and requests[0][1] is not None,
                 f"divider timeout: rail requests {requests}, expected one acknowledged raise to {VIDS[SLOW]}")
    bench.expect(skip == fallback, f"divider timeout: DRP_SKIP {skip}, expected the fallback ratio {fallback}")

    clear = bench.now
    bench.env.clock_generator.withhold.discard(cluster)
    await bench.cycles(20)
    await bench.write(R.PMC_SEQ_ERROR, 1 << (R.PMC_SEQ_ERR_DIV_LSB + cluster))
    await bench.wait_idle(cluster, SLOW, 0)
    raises = [v for _, v in bench.log.divider_requests(cluster, clear) if v > DIVIDERS[SLOW]]
    above = [r.vid for r in bench.log.rail_requests(cluster, clear) if r.vid > VIDS[SLOW]]
    bench.expect(not raises and not above, f"after the divider clear: divider raises {raises}, rail requests above "
                                           f"{VIDS[SLOW]} {above}")
    trim, implied = await bench.status(cluster)
    bench.expect(trim == 0 and implied == 0, f"after the divider clear: TRIM {trim} IMPLIED {implied}")
    if not raises and not above and trim == 0:
        hit("top.vtr.error", "divider_timeout")
    await bench.write(R.PMC_SEQ_DIV_TIMEOUT, 0xFFFF)
    bench.finish()


async def cut_with_slow_divider(dut, seed: int, cause: str) -> None:
    """A cut from entry 12 at t = 15 whose divider acknowledge comes 300 cycles late, and t cleared meanwhile."""
    bench = await trim_bench(dut, seed=seed, nominal_domain=0)
    cluster, limit = 0, 15
    await bench.start_trim(cluster, limit)
    await bench.wait_trim(cluster, limit)
    bench.set_codes(cluster, INBAND)
    await bench.cycles(2 * INTERVAL)
    bench.env.clock_generator.delay[cluster] = 300
    start = bench.now
    await bench.budget(CUT_BUDGET)
    await bench.wait_for(lambda: bench.log.divider_requests(cluster, start), 4 * INTERVAL, "the divider request")
    await bench.cycles(20)
    if cause == "disable":
        await bench.enable(cluster, False)
    else:
        await bench.pulse_codes(cluster, EMERGENCY, 2, INBAND)
    await bench.wait_idle(cluster, SLOW, 0)
    requests = [(r.vid, r.accepted, r.acked) for r in bench.log.rail_requests(cluster, start)]
    dividers = bench.log.divider_requests(cluster, start)
    acks = [(c, v) for c, d, v in bench.log.div_acks if d == cluster and c >= start]
    LOG.info("slow divider, %s: rail requests %s, divider requests %s, acknowledges %s", cause, requests,
             dividers, acks)
    bench.expect([vid for vid, _, _ in requests] == [VIDS[SLOW]],
                 f"slow divider, {cause}: rail requests {requests}, expected one raise to {VIDS[SLOW]}")
    if [vid for vid, _, _ in requests] == [VIDS[SLOW]]:
        hit("top.vtr.transition", "slower_slow_divider")
    bench.env.clock_generator.delay[cluster] = bench.env.config.divider_delay
    bench.finish()


@cocotb.test()
async def vtr_cut_with_slow_divider(dut):
    """A cut from entry 12 at t = 15 with a slow divider acknowledge, and trimming disabled meanwhile.

    The cut keeps the rail at VID 75 and requests the divider of entry 11,
    which the clock generator applies 300 cycles later. Trimming is disabled
    20 cycles after the divider request, so t falls to 0 and the rail is
    raised to the untrimmed VID 80 of entry 11 before the divider acknowledge.
    The voltage safety assertions of the sequencer and the port log must hold
    throughout, and the domain settles untrimmed on entry 11.
    """
    await cut_with_slow_divider(dut, 37, "disable")


@cocotb.test()
async def vtr_cut_with_slow_divider_emergency(dut):
    """As vtr_cut_with_slow_divider, with an emergency of the cluster clearing t instead of the disable."""
    await cut_with_slow_divider(dut, 38, "emergency")


# =============================================================================
# Design review R26: controller reset in mid-trim
# =============================================================================

VTR_RESETS = [
    ("VTR_CTRL", R.PMC_VTR_CTRL, R.PMC_VTR_CTRL_RESET),
    ("VTR_LIMIT", R.PMC_VTR_LIMIT, R.PMC_VTR_LIMIT_RESET),
    ("VTR_TARGET", R.PMC_VTR_TARGET, R.PMC_VTR_TARGET_RESET),
    ("VTR_WINDOW", R.PMC_VTR_WINDOW, R.PMC_VTR_WINDOW_RESET),
    ("VTR_STATUS", R.PMC_VTR_STATUS, 0),
    ("VTR_LOWERED", R.PMC_VTR_LOWERED, 0),
    ("VTR_RAISED", R.PMC_VTR_RAISED, 0),
    ("VTR_BACKOFFS", R.PMC_VTR_BACKOFFS, 0),
]


async def check_reset_values(bench: TrimBench, label: str) -> None:
    for name, offset, reset in VTR_RESETS:
        for cluster in range(CLUSTERS):
            seen = await bench.read(offset(cluster))
            bench.expect(seen == reset, f"{label}: {name}[{cluster}] reads 0x{seen:08X}, reset value 0x{reset:08X}")
    seen = await bench.read(R.PMC_VTR_CLEAR)
    bench.expect(seen == 0, f"{label}: VTR_CLEAR (WO) reads 0x{seen:08X}")


@cocotb.test()
async def vtr_reset_mid_trim(dut):
    """Controller reset while a trim decrease is on the regulator, as in design review case R26.

    The regulator and clock generator keep the trimmed rail and the divider. An
    APB read of VTR_STATUS set up in cycle 0 completes in cycle 1 with the
    reset value, every VTR register reads its reset value, and the point is
    unknown. The first transition after enable lowers the divider to entry 0
    before any rail request, then moves the rail to the untrimmed VID of the
    goal entry, acknowledged, before the divider of that entry.
    """
    bench = await trim_bench(dut, seed=29)
    cluster = 0
    await bench.start_trim(cluster, 31)
    await settle_clusters(bench, [cluster], 6)
    bench.set_codes(cluster, MARGIN)
    start = bench.now
    await bench.wait_for(lambda: any(r.accepted for r in bench.log.rail_requests(cluster, start)),
                         4 * INTERVAL, "an accepted trim decrease")
    moving = [r for r in bench.log.rail_requests(cluster, start) if r.accepted][0]
    hit("top.vtr.reset", "mid_trim")

    # reset with the decrease ramping, release, and a read set up in cycle 0
    env = bench.env
    await env.clock_reset.assert_reset()
    await env.cycles(5)
    await RisingEdge(dut.clk_i)
    await Timer(200, unit="ps")
    cycle0 = env.clock_reset.begin_release()
    completion, error, data = await raw_apb(env, cycle0, R.PMC_VTR_STATUS(cluster), write=False)
    cycles = apb_timing.completion(0, R.PMC_VTR_STATUS(cluster), write=False, error=False)
    bench.expect(cycles.allows(completion - cycle0) and error == 0 and data == 0,
                 f"first-cycle read of VTR_STATUS: completed in cycle {completion - cycle0}, PSLVERR {error}, "
                 f"data 0x{data & MASK32:08X}, expected cycle {cycles}, 0, 0")
    if cycles.allows(completion - cycle0):
        hit("top.vtr.reset", "first_cycle_access")
    await check_reset_values(bench, "after reset")
    state = await bench.seq_state(cluster)
    bench.expect(not state["known"], f"after reset: SEQ_STATE {state}, point known")
    rail = env.regulator.rails[cluster]
    kept_level = rail.level
    bench.expect(rail.level == moving.vid and rail.target is None,
                 f"after reset: regulator rail {cluster} at {rail.level}, expected the trimmed {moving.vid}")
    kept_divider = env.clock_generator.applied[cluster]

    # first transition after enable
    restart = bench.now
    await bench.bring_up()
    dividers = bench.log.divider_requests(cluster, restart)
    requests = bench.log.rail_requests(cluster, restart)
    LOG.info("reset with %s in flight, rail kept at %d, divider %d; first transition dividers %s, rail %s",
             moving, kept_level, kept_divider, dividers, [(r.vid, r.raised, r.acked) for r in requests])
    bench.expect(len(dividers) >= 2 and dividers[0][1] == DIVIDERS[0] and dividers[-1][1] == DIVIDERS[FAST],
                 f"first transition: divider requests {dividers} from {kept_divider}, expected entry 0 "
                 f"({DIVIDERS[0]}) first and entry {FAST} last")
    first_ack = min((c for c, d, v in bench.log.div_acks if d == cluster and c >= restart and v == DIVIDERS[0]),
                    default=None)
    bench.expect(requests and first_ack is not None and requests[0].raised > first_ack,
                 f"first transition: rail requests {[(r.vid, r.raised) for r in requests]} with the entry 0 divider "
                 f"acknowledged in cycle {first_ack}")
    bench.expect([r.vid for r in requests] == [VIDS[FAST]],
                 f"first transition: rail requests {[r.vid for r in requests]}, expected [{VIDS[FAST]}] untrimmed")
    if requests and dividers and requests[0].acked is not None:
        bench.expect(requests[0].acked < dividers[-1][0],
                     f"first transition: divider {DIVIDERS[FAST]} in cycle {dividers[-1][0]} before the rail "
                     f"acknowledge in cycle {requests[0].acked}")
        hit("top.vtr.transition", "first_after_reset")
    trim, implied = await bench.status(cluster)
    bench.expect(trim == 0 and implied == 0, f"after the first transition TRIM {trim} IMPLIED {implied}")
    bench.finish()


# =============================================================================
# Windows: restarts in mid-window, decisions at the targets, a narrow band
# =============================================================================


class StrobeCounts:
    """VTR_LOWERED of one cluster read in the cycle after every strobe."""

    def __init__(self, bench: TrimBench, cluster: int) -> None:
        self.bench = bench
        self.cluster = cluster
        self.counts: dict[int, int] = {}
        self.stop = False
        self.task = cocotb.start_soon(self._run())

    async def _run(self) -> None:
        bench = self.bench
        while not self.stop:
            strobe = await bench.next_strobe()
            async with bench.lock:
                completion = await bench.env.apb.read(R.PMC_VTR_LOWERED(self.cluster))
            # the cycle whose value the read returns must follow the strobe
            if completion.sample <= strobe or completion.sample > strobe + 64:
                bench.fail(f"LOWERED read for strobe {strobe} returned the value of cycle {completion.sample}")
            self.counts[strobe] = completion.rdata & MASK32

    def decisions(self, since: int) -> list[int]:
        strobes = sorted(s for s in self.counts if s >= since)
        return [s for s, previous in zip(strobes[1:], strobes) if self.counts[s] != self.counts[previous]]

    async def until_decisions(self, count: int, since: int, limit: int = 40) -> list[int]:
        for _ in range(limit * INTERVAL // 32):
            found = self.decisions(since)
            if len(found) >= count:
                return found
            await self.bench.cycles(32)
        raise AssertionError(f"fewer than {count} window ends with TrimLower after cycle {since}")


async def restart_case(bench: TrimBench, counts: StrobeCounts, kind: str, window: int) -> None:
    cluster = 0
    baseline = await counts.until_decisions(2, bench.now)
    bench.expect(baseline[1] - baseline[0] == window * INTERVAL,
                 f"{kind}: window ends {baseline} not {window} intervals apart")
    last = baseline[1]
    partial_end = last + window * INTERVAL
    # a new request is selected at the pass after the next strobe, so it is written one interval earlier
    event_at = last + (INTERVAL if kind == "transition" else 2 * INTERVAL) + (20 if kind == "commit" else 100)
    await bench.env.clock_reset.to_cycle(event_at)
    event = bench.now

    if kind == "transition":
        entry = await bench.seq_state(cluster)
        new_entry = SLOW if entry["target"] == FAST else FAST
        await bench.write(R.PMC_SEQ_REQUEST(cluster), new_entry)
        await bench.cycles(40)
        await bench.wait_idle(cluster, new_entry)
    elif kind == "commit":
        entry = (await bench.seq_state(cluster))["target"]
        await bench.write(R.PMC_GLB_PST_COMMIT, 1 << cluster)
        await bench.poll(R.PMC_GLB_PST_DONE, 1 << cluster, "the P-state commit")
        await bench.write(R.PMC_GLB_PST_DONE, 1 << cluster)
        requests = [r.vid for r in bench.log.rail_requests(cluster, event)]
        bench.expect(requests[:1] == [VIDS[entry]],
                     f"commit: rail requests {requests}, expected the untrimmed VID {VIDS[entry]} first")
        await bench.wait_idle(cluster, entry)
        trim, _ = await bench.status(cluster)
        bench.expect(trim == 0, f"commit: TRIM {trim} after the commit, expected 0")
    else:
        # the codes cross both thresholds, and the warning outlasts the emergency
        backoffs = await bench.read(R.PMC_VTR_BACKOFFS(cluster))
        await bench.pulse_codes(cluster, EMERGENCY, 2, WARN)
        await bench.pulse_codes(cluster, WARN, 4, MARGIN)
        trim, _ = await bench.status(cluster)
        bench.expect(trim == 0, f"emergency: TRIM {trim} after the emergency, expected 0")
        seen = await bench.read(R.PMC_VTR_BACKOFFS(cluster))
        bench.expect(seen == backoffs, f"emergency with a warning edge: VTR_BACKOFFS {backoffs} to {seen}, "
                                       f"expected no back-off")
        while (await bench.read(R.PMC_DRP_STATUS)) >> (2 * cluster) & 3:
            await bench.cycles(4)
        idle_seen = bench.now
        await bench.wait_idle(cluster, (await bench.seq_state(cluster))["target"])

    quiet_from = max(event, bench.log.last_handshake(cluster, event)) + 1
    if kind == "emergency":
        quiet_from = max(quiet_from, idle_seen - 8)
    expected = bench.strobe_after(quiet_from, window)
    near = any(quiet_from <= s <= quiet_from + SETTLE_SLACK for s in range(expected - window * INTERVAL, expected,
                                                                           INTERVAL))
    found = await counts.until_decisions(1, event)
    LOG.info("%s at %d: window ends before %s, partial end %d, quiet from %d, next TrimLower %s, expected %d",
             kind, event, baseline, partial_end, quiet_from, found[:2], expected)
    bench.expect(partial_end not in found, f"{kind}: TrimLower at {partial_end}, the end of the window cut at "
                                           f"{event}")
    allowed = (expected, expected + INTERVAL) if near or kind == "emergency" else (expected,)
    bench.expect(found[0] in allowed, f"{kind} in cycle {event}: first window end with TrimLower at {found[0]}, "
                                      f"expected {allowed} ({window} strobes after the domain was quiet at "
                                      f"{quiet_from})")
    if partial_end not in found and found[0] in allowed:
        hit("top.vtr.restart", kind)
        hit("top.vtr.window", "lower")


@cocotb.test()
async def vtr_window_restart(dut):
    """A transition, a commit and an emergency in mid-window, with K = 4.

    The window in progress ends without a decision, and the next TrimLower comes
    exactly K strobes after the cluster is quiet again. The commit also sets
    the rail to the untrimmed VID of the goal entry, and the emergency clears t.
    """
    bench = await trim_bench(dut, seed=30)
    cluster, window = 0, 4
    await bench.start_trim(cluster, 31, window=window)
    counts = StrobeCounts(bench, cluster)
    for kind in ("transition", "commit", "emergency"):
        await restart_case(bench, counts, kind, window)
    counts.stop = True
    bench.finish()


async def hold_codes(bench: TrimBench, cluster: int, code: int, windows: int) -> tuple[int, int, int]:
    """Codes held for a number of windows; returns the change of t, LOWERED and RAISED."""
    before = [(await bench.status(cluster))[0], await bench.read(R.PMC_VTR_LOWERED(cluster)),
              await bench.read(R.PMC_VTR_RAISED(cluster))]
    bench.set_codes(cluster, code)
    await bench.next_strobe()
    for _ in range(windows):
        await bench.next_strobe()
    await bench.cycles(64)
    after = [(await bench.status(cluster))[0], await bench.read(R.PMC_VTR_LOWERED(cluster)),
             await bench.read(R.PMC_VTR_RAISED(cluster))]
    return tuple(a - b for a, b in zip(after, before))


@cocotb.test()
async def vtr_window_decisions(dut):
    """Window ends with each decision, K = 1: a minimum exactly at UPPER or at LOWER keeps t.

    UPPER + 1 lowers the rail by one step per window, LOWER - 1 raises it, and
    inside the band t stays. Each case holds its codes for four windows and
    compares t and the two counts. A back-off with HOLDOFF 2 then blocks
    TrimLower at the next two window ends.
    """
    bench = await trim_bench(dut, seed=31)
    cluster = 0
    await bench.start_trim(cluster, 31)
    bench.set_codes(cluster, INBAND)
    await bench.wait_idle(cluster, FAST, 0)
    cases = [
        ("above UPPER", UPPER + 1, (4, 4, 0), "lower"),
        ("at UPPER", UPPER, (0, 0, 0), "keep_at_upper"),
        ("inside", INBAND, (0, 0, 0), "keep"),
        ("at LOWER", LOWER, (0, 0, 0), "keep_at_lower"),
        ("below LOWER", LOWER - 1, (-3, 0, 3), "raise"),
    ]
    for label, code, expected, name in cases:
        change = await hold_codes(bench, cluster, code, 3 if name == "raise" else 4)
        # the first window after a code change may end before the new codes fill it
        if name == "lower":
            ok = change in ((4, 4, 0), (3, 3, 0), (5, 5, 0))
        elif name == "raise":
            ok = change in ((-3, 0, 3), (-4, 0, 4), (-2, 0, 2))
        else:
            ok = change == expected
        LOG.info("%s (code %d): t, LOWERED, RAISED changed by %s", label, code, change)
        bench.expect(ok, f"{label} (code {code}): t, LOWERED, RAISED changed by {change}, expected {expected}")
        if ok:
            hit("top.vtr.window", name)
        await bench.wait_idle(cluster, FAST)

    # hold-off of two windows after a back-off, with margin throughout
    await bench.write(R.PMC_VTR_WINDOW(cluster), window_word(1, 2, 2))
    await settle_clusters(bench, [cluster], 3)
    strobe = await bench.next_strobe()
    bench.set_codes(cluster, MARGIN)
    await bench.env.clock_reset.to_cycle(strobe + 50)
    await bench.pulse_codes(cluster, WARN, 4, MARGIN)
    counts = [await bench.read(R.PMC_VTR_LOWERED(cluster))]
    for _ in range(4):
        await bench.next_strobe()
        await bench.cycles(40)
        counts.append(await bench.read(R.PMC_VTR_LOWERED(cluster)))
    steps = [b - a for a, b in zip(counts, counts[1:])]
    LOG.info("hold-off 2: LOWERED before and after the next four window ends %s", counts)
    bench.expect(steps == [0, 0, 1, 1], f"hold-off 2: LOWERED after the window ends following a back-off {counts}, "
                                     f"expected no TrimLower at the first two ends")
    if steps == [0, 0, 1, 1]:
        hit("top.vtr.window", "held_off")
    bench.finish()


@cocotb.test()
async def vtr_narrow_band(dut):
    """A band narrower than one VID step: t alternates between two values every window.

    The codes follow the rail at 4 codes per VID step, with LOWER 170 and UPPER
    171, so the rail hunts between VID 84 (t = 6) and VID 83 (t = 7), and the
    lowered and raised counts both grow by one every two windows.
    """
    bench = await trim_bench(dut, seed=32)
    cluster = 0
    stop = [False]
    bench.follow_rail(cluster, lambda vid: 172 + 4 * (vid - 84), stop)
    await bench.enable(cluster, False)
    await bench.set_limit(cluster, 31)
    await bench.configure(cluster, lower=170, upper=171)
    await bench.enable(cluster, True)
    await bench.wait_trim(cluster, 7, limit=40 * INTERVAL)

    trims, counts = [], []
    for _ in range(12):
        await bench.next_strobe()
        await bench.cycles(40)
        trims.append((await bench.status(cluster))[0])
        counts.append((await bench.read(R.PMC_VTR_LOWERED(cluster)), await bench.read(R.PMC_VTR_RAISED(cluster))))
    LOG.info("narrow band: t %s, LOWERED and RAISED %s", trims, counts)
    alternating = all(a != b for a, b in zip(trims, trims[1:])) and set(trims) == {6, 7}
    bench.expect(alternating, f"narrow band: t after each window {trims}, expected 6 and 7 alternating")
    for (lowered, raised), (next_lowered, next_raised), trim in zip(counts, counts[1:], trims[1:]):
        step = (next_lowered - lowered, next_raised - raised)
        bench.expect(step == ((1, 0) if trim == 7 else (0, 1)),
                     f"narrow band: counts moved by {step} in a window that ended at t = {trim}")
    if alternating:
        hit("top.vtr.window", "hunting")
    stop[0] = True
    bench.finish()


# =============================================================================
# Registers
# =============================================================================


async def write_at_strobe(bench: TrimBench, offset: int, data: int, shift: int = 0) -> tuple[int, int, int]:
    """A write whose completion cycle is the next strobe plus shift; returns (completion, PSLVERR, strobe)."""
    strobe = bench.strobe_after(bench.now + 40)
    setup = strobe + shift - 1
    completion, error, _ = await bench.raw(setup, offset, True, data)
    expected = apb_timing.completion(setup, offset, write=True, error=bool(error))
    if not expected.allows(completion) or completion != strobe + shift:
        raise AssertionError(f"write completed in cycle {completion}, aimed at {strobe + shift}, "
                             f"expected {expected}")
    return completion, error, strobe


@cocotb.test()
async def vtr_register_rules(dut):
    """Reset values, refused writes, VTR_LIMIT in every state, VTR_CLEAR with a count, and the lock.

    VTR_LIMIT is refused while enabled (also when it completes in the cycle of
    a TrimLower), refused while disabled with the rail still trimmed, accepted
    only once the disable's raise is acknowledged, and refused under lock.
    VTR_TARGET with LOWER above UPPER and VTR_WINDOW with K or B out of range
    are refused and change nothing. A clear completing in the cycle of a count
    leaves 1, one cycle later it leaves 0, and VTR_CLEAR works under lock.
    """
    bench = TrimBench(dut, seed=33)
    await bench.start()
    await check_reset_values(bench, "reset")
    await bench.bring_up()
    cluster = 0

    # read-only words
    for name, offset, _ in VTR_RESETS[4:]:
        await bench.write(offset(cluster), 1, error=True)

    # refused settings leave the register unchanged
    window = window_word(8, 3, 7)
    await bench.write(R.PMC_VTR_WINDOW(cluster), window)
    for bad in (window_word(0, 3, 7), window_word(257, 3, 7), window_word(511, 3, 7), window_word(8, 0, 7)):
        await bench.write(R.PMC_VTR_WINDOW(cluster), bad, error=window_refused(bad))
        hit("top.vtr.register", "refused_window")
    for good in (window_word(256, 31, 255), window_word(1, 1, 0)):
        await bench.write(R.PMC_VTR_WINDOW(cluster), good, error=window_refused(good))
        seen = await bench.read(R.PMC_VTR_WINDOW(cluster))
        bench.expect(seen == good, f"VTR_WINDOW reads 0x{seen:08X} after 0x{good:08X}")
    await bench.write(R.PMC_VTR_WINDOW(cluster), window)
    seen = await bench.read(R.PMC_VTR_WINDOW(cluster))
    bench.expect(seen == window, f"VTR_WINDOW reads 0x{seen:08X}, expected 0x{window:08X}")
    await bench.write(R.PMC_VTR_TARGET(cluster), target_word(120, 121))
    await bench.write(R.PMC_VTR_TARGET(cluster), target_word(122, 121), error=target_refused(target_word(122, 121)))
    hit("top.vtr.register", "refused_target")
    seen = await bench.read(R.PMC_VTR_TARGET(cluster))
    bench.expect(seen == target_word(120, 121), f"VTR_TARGET reads 0x{seen:08X} after a refused write")
    await bench.write(R.PMC_VTR_TARGET(cluster), target_word(121, 121))
    seen = await bench.read(R.PMC_VTR_TARGET(cluster))
    bench.expect(seen == target_word(121, 121), f"VTR_TARGET reads 0x{seen:08X} after LOWER = UPPER")

    # L disabled and untrimmed, then enabled
    await bench.set_limit(cluster, 31)
    hit("top.vtr.limit", "disabled_untrimmed")
    await bench.configure(cluster, window=1)
    bench.set_codes(cluster, MARGIN)
    await bench.enable(cluster, True)
    await bench.write(R.PMC_VTR_LIMIT(cluster), 9, error=True)
    hit("top.vtr.limit", "enabled")
    await settle_clusters(bench, [cluster], 4)
    bench.set_codes(cluster, MARGIN)
    await bench.next_strobe()

    # L in the cycle of a TrimLower, and a clear in, before and after the cycle of a count
    for shift, expected_count in ((0, None), (0, 1), (-1, 1), (1, 0)):
        await bench.cycles(INTERVAL // 2)
        trim_before, _ = await bench.status(cluster)
        lowered = await bench.read(R.PMC_VTR_LOWERED(cluster))
        if expected_count is None:
            _, error, strobe = await write_at_strobe(bench, R.PMC_VTR_LIMIT(cluster), 2, shift)
            bench.expect(error == 1, f"VTR_LIMIT write in the TrimLower cycle {strobe} accepted")
            await bench.cycles(40)
            seen = await bench.read(R.PMC_VTR_LIMIT(cluster))
            trim, _ = await bench.status(cluster)
            bench.expect(seen == 31 and trim == trim_before + 1,
                         f"VTR_LIMIT {seen} and TRIM {trim} after a refused write at the window end, expected "
                         f"31 and {trim_before + 1}")
            if error == 1:
                hit("top.vtr.limit", "with_trim_request")
            continue
        _, error, strobe = await write_at_strobe(bench, R.PMC_VTR_CLEAR, 1 << cluster, shift)
        bench.expect(error == 0, "VTR_CLEAR refused")
        await bench.cycles(8)
        seen = await bench.read(R.PMC_VTR_LOWERED(cluster))
        bench.expect(seen == expected_count, f"VTR_LOWERED {seen} after a clear completing {shift:+d} cycles from "
                                             f"the count in cycle {strobe} (was {lowered}), expected "
                                             f"{expected_count}")
        others = [await bench.read(R.PMC_VTR_RAISED(cluster)), await bench.read(R.PMC_VTR_BACKOFFS(cluster))]
        bench.expect(others == [0, 0], f"VTR_RAISED and VTR_BACKOFFS read {others} after the clear")
        if shift == 0 and seen == 1:
            hit("top.vtr.register", "clear_with_count")

    # disable in the cycle of a TrimLower with the regulator not ready, then L while the rail is trimmed
    await bench.cycles(INTERVAL // 2)
    lowered = await bench.read(R.PMC_VTR_LOWERED(cluster))
    trim_before_disable, _ = await bench.status(cluster)
    bench.env.regulator.hold_ready = True
    _, error, strobe = await write_at_strobe(bench, R.PMC_VTR_CTRL(cluster), 0)
    bench.set_codes(cluster, INBAND)
    await bench.cycles(4)
    trim, _ = await bench.status(cluster)
    seen = await bench.read(R.PMC_VTR_LOWERED(cluster))
    bench.expect(error == 0 and seen == lowered + 1 and trim == 0,
                 f"disable in the TrimLower cycle {strobe}: PSLVERR {error}, LOWERED {lowered} to {seen}, TRIM {trim}, "
                 f"expected the decision counted and TRIM 0")
    await bench.write(R.PMC_VTR_LIMIT(cluster), 7, error=True)
    hit("top.vtr.limit", "disabled_trimmed")
    bench.env.regulator.hold_ready = False
    await bench.wait_idle(cluster, FAST, 0)
    level = VIDS[FAST] - trim_before_disable
    vids = [r.vid for r in bench.log.rail_requests(cluster, strobe)]
    LOG.info("disable in the TrimLower cycle from VID %d: rail requests %s", level, vids)
    bench.expect(vids in ([VIDS[FAST]], [level - 1, VIDS[FAST]]),
                 f"disable in the TrimLower cycle from VID {level}: rail requests {vids}, expected the table VID "
                 f"last, after the decrease if it was raised")
    accepted_at = None
    for _ in range(200):
        rail_low = bench.env.regulator.rails[cluster].vid
        async with bench.lock:
            completion = await bench.env.apb.write(R.PMC_VTR_LIMIT(cluster), 7)
        if not completion.error:
            accepted_at = completion.cycle
            bench.expect(rail_low >= VIDS[FAST], f"VTR_LIMIT accepted in cycle {completion.cycle} with the rail "
                                                 f"possibly at {rail_low}")
            break
    bench.expect(accepted_at is not None, "VTR_LIMIT never accepted after the disable")
    bench.limits[cluster] = 7
    seen = await bench.read(R.PMC_VTR_LIMIT(cluster))
    bench.expect(seen == 7, f"VTR_LIMIT reads {seen}, expected 7")

    # lock: settings refused, clears still work
    await bench.write(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE | R.PMC_CTRL_LOCK)
    for offset, data in ((R.PMC_VTR_LIMIT(cluster), 3), (R.PMC_VTR_CTRL(cluster), 1),
                         (R.PMC_VTR_TARGET(cluster), target_word(1, 2)), (R.PMC_VTR_WINDOW(cluster), window)):
        before = await bench.read(offset)
        await bench.write(offset, data, error=True)
        seen = await bench.read(offset)
        bench.expect(seen == before, f"0x{offset:04X} changed from 0x{before:08X} to 0x{seen:08X} under lock")
    hit("top.vtr.limit", "locked")
    await bench.write(R.PMC_VTR_CLEAR, 0xFF)
    for name, offset, _ in VTR_RESETS[5:]:
        seen = await bench.read(offset(cluster))
        bench.expect(seen == 0, f"{name}[{cluster}] reads {seen} after VTR_CLEAR under lock")
    hit("top.vtr.register", "clear_locked")
    bench.finish()


async def limit_at_acknowledge(bench: TrimBench, cluster: int, offset: int, value: int) -> tuple[int, int, int]:
    """Disable a trimmed cluster with the raise withheld, then write L set up at the raise's acknowledge plus offset.

    Returns the acknowledge cycle, the setup cycle and PSLVERR.
    """
    env = bench.env
    await settle_clusters(bench, [cluster], 3)
    env.regulator.withhold_ack.add(cluster)
    start = bench.now
    await bench.enable(cluster, False)
    await bench.wait_for(lambda: any(r.accepted for r in bench.log.rail_requests(cluster, start)), 200,
                         "the raise to the table VID")
    await bench.cycles(20)
    await bench.write(R.PMC_VTR_LIMIT(cluster), value, error=True)

    async with bench.lock:
        await env.apb.idle()
        env.regulator.withhold_ack.discard(cluster)
        raise_request = [r for r in bench.log.rail_requests(cluster, start) if r.accepted][-1]
        await bench.wait_for(lambda: raise_request.acked is not None, 200, "the acknowledge of the raise")
        acked = raise_request.acked
        setup = acked + offset
        if bench.now > setup:
            raise AssertionError(f"acknowledge seen in cycle {acked}, setup {setup} already passed")
        completion, error, _ = await raw_apb(env, setup, R.PMC_VTR_LIMIT(cluster), True, value)
    expected = apb_timing.completion(setup, R.PMC_VTR_LIMIT(cluster), write=True, error=bool(error))
    if not expected.allows(completion):
        raise AssertionError(f"VTR_LIMIT write set up in {setup} completed in {completion}, expected {expected}")
    return acked, setup, error


@cocotb.test()
async def vtr_limit_at_untrimmed_edge(dut):
    """VTR_LIMIT decided on the untrimmed state of its setup cycle, around the raise's acknowledge.

    A disabled cluster's raise back to the table VID is acknowledged in cycle
    a. The trim in force becomes zero at the end of cycle a, so a write set up
    in cycle a is refused and one set up in cycle a + 1 is accepted.
    """
    bench = await trim_bench(dut, seed=35)
    cluster = 0
    await bench.start_trim(cluster, 31)
    results = []
    for offset, refused in ((0, 1), (1, 0)):
        await bench.enable(cluster, True)
        acked, setup, error = await limit_at_acknowledge(bench, cluster, offset, 5 + offset)
        limit = await bench.read(R.PMC_VTR_LIMIT(cluster))
        expected_limit = 5 + offset if not refused else 31
        results.append((acked, setup, error, limit))
        bench.expect(error == refused and limit == expected_limit,
                     f"VTR_LIMIT set up {offset} cycles after the acknowledge in cycle {acked}: PSLVERR {error}, "
                     f"reads {limit}, expected PSLVERR {refused} and {expected_limit}")
        if not error:
            bench.limits[cluster] = limit
        await bench.write(R.PMC_VTR_LIMIT(cluster), 31)
        bench.limits[cluster] = 31
    LOG.info("VTR_LIMIT around the acknowledge (acknowledge, setup, PSLVERR, LIMIT): %s", results)
    if [error for _, _, error, _ in results] == [1, 0]:
        hit("top.vtr.limit", "at_untrimmed_edge")
    bench.finish()


def count_handle(dut, name: str):
    """The 32-bit count flops of pmc_vtr found by name, as a list of (path, handle)."""
    found = []
    queue = [(child._name, child) for child in dut if isinstance(child, HierarchyObject) and "vtr" in child._name]
    while queue:
        path, unit = queue.pop(0)
        if isinstance(unit, HierarchyArrayObject):
            queue += [(f"{path}[{index}]", unit[index]) for index in range(len(unit))]
            continue
        for child in unit:
            child_path = f"{path}.{child._name}"
            if isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                queue.append((child_path, child))
            elif child._name.endswith("_q") and name in child._name:
                found.append((child_path, child))
    return found


@cocotb.test()
async def vtr_count_saturation(dut):
    """VTR_LOWERED saturates at 2^32 - 1, and a clear in the cycle of a count leaves 1.

    The count is preloaded to 2^32 - 2 through the simulator, on the lowered
    count flop of pmc_vtr found by name, because 2^32 windows cannot be run.
    """
    bench = await trim_bench(dut, seed=34)
    cluster = 0
    candidates = count_handle(dut, "lowered")
    if not candidates:
        raise AssertionError("no flop named *lowered*_q below the pmc_vtr instance")
    path, handle = candidates[0]
    width = len(handle)
    LOG.info("count flop %s, %d bits, among %s", path, width, [p for p, _ in candidates])
    await bench.start_trim(cluster, 31)
    bench.set_codes(cluster, INBAND)
    await bench.wait_idle(cluster, FAST)

    async def preload(value: int) -> None:
        async with bench.lock:
            await bench.env.apb.idle()
            await FallingEdge(dut.clk_i)
            if width == 32:
                handle.value = value
            else:
                word = int(handle.value)
                word &= ~(MASK32 << (32 * cluster))
                handle.value = word | value << (32 * cluster)
            await RisingEdge(dut.clk_i)
        seen = await bench.read(R.PMC_VTR_LOWERED(cluster))
        if seen != value:
            raise AssertionError(f"0x{value:08X} deposited on {path}, VTR_LOWERED reads 0x{seen:08X}")

    await preload(COUNT_MAX - 1)
    bench.set_codes(cluster, MARGIN)
    for expected in (COUNT_MAX, COUNT_MAX):
        await bench.next_strobe()
        await bench.next_strobe()
        await bench.cycles(16)
        seen = await bench.read(R.PMC_VTR_LOWERED(cluster))
        bench.expect(seen == expected, f"VTR_LOWERED 0x{seen:08X}, expected 0x{expected:08X}")
    hit("top.vtr.register", "saturated")
    _, error, _ = await write_at_strobe(bench, R.PMC_VTR_CLEAR, 1 << cluster)
    await bench.cycles(8)
    seen = await bench.read(R.PMC_VTR_LOWERED(cluster))
    bench.expect(not error and seen == 1, f"VTR_LOWERED {seen} after a clear in the cycle of a count at 2^32 - 1")
    bench.finish()
