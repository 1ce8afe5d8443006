# =============================================================================
# top_corners_tests.py : timer, handshake and counter corners on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap as R  # noqa: E402
from env import as_int  # noqa: E402
from pmc_model import INT, apb_timing  # noqa: E402
from pmc_model.sequencer import make_table, select  # noqa: E402

LOG = logging.getLogger("cocotb.top_corners")
LOG.setLevel(logging.INFO)

PERIOD_PS = 2500
MASK32 = 0xFFFF_FFFF
DOMAINS = R.NUM_DOMAINS
CLUSTERS = R.NUM_CLUSTERS
DIVIDER_BITS = 8
SKIP_BITS = 4

TIMEOUT_MAX = 0xFF_FFFF           # SEQ_*_TIMEOUT field [23:0] at its maximum
TIMER_LEAD = 64                   # cycles from the timer preload to the firing cycle
TIMEOUT_IRQ = 3                   # timeout at the end of f, bit in f + 1, INT_STATUS f + 2, irq_o f + 3
RETRY_DELAY = 2                   # SEQ_ERROR clear in A, repeated divider request in A + 2
RAIL_RETRY_DELAY = 3              # SEQ_ERROR clear in A, new rail request on the channel from A + 3
DIVIDER_ANSWER = 4                # cycles from a divider request to the answer of the pin responder

ERROR_ACK = R.PMC_SEQ_ERR_ACK_LSB
ERROR_DIV = R.PMC_SEQ_ERR_DIV_LSB
DIV_TIMEOUT = 1 << INT["DIV_TIMEOUT"]
VR_TIMEOUT = 1 << INT["VR_TIMEOUT"]
VR_BAD_ACK = 1 << INT["VR_BAD_ACK"]


# =============================================================================
# Bench driven from the pins
# =============================================================================


class PinBench:
    """pmc_top with clock, reset and APB driven from the pins.

    No coroutine wakes in every cycle, so a run of 2^24 cycles costs only the
    simulator's own time. Cycles are counted from the simulation time of the
    rising edge that starts cycle 0.
    """

    def __init__(self, dut) -> None:
        self.dut = dut
        self.edge0 = 0
        self.problems: list[str] = []
        self.irq_rises: list[int] = []
        self.divider_requests: list[tuple[int, int, int]] = []
        self.skip_changes: list[tuple[int, int]] = []
        self.rail_requests: list[tuple[int, int, int, int]] = []
        self.answer_dividers = False

    # ---- time -------------------------------------------------------------------

    def cycle(self) -> int:
        return (int(get_sim_time("ps")) - self.edge0) // PERIOD_PS

    async def to_cycle(self, cycle: int) -> None:
        """Return 1 ps after the rising edge that starts the cycle."""
        target = self.edge0 + cycle * PERIOD_PS + 1
        now = int(get_sim_time("ps"))
        if target > now:
            await Timer(target - now, unit="ps")

    # ---- set-up -------------------------------------------------------------------

    async def start(self) -> None:
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i",
                     "tlm_tvalid_i", "tlm_tdata_i", "tlm_tlast_i", "tlm_tid_i", "tlm_tuser_i",
                     "ths_tvalid_i", "ths_tdata_i", "div_ack_i", "div_ack_value_i", "vr_ack_valid_i",
                     "vr_ack_rail_i", "vr_ack_tag_i", "vr_alert_i"):
            getattr(dut, name).value = 0
        dut.vr_req_ready_i.value = 1
        dut.mon_code_i.value = (1 << len(dut.mon_code_i)) - 1
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start())
        for _ in range(8):
            await RisingEdge(dut.clk_i)
        await Timer(200, unit="ps")
        dut.rst_ni.value = 1

        # the logic leaves reset on the second rising edge after rst_ni rises
        await RisingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)
        self.edge0 = int(get_sim_time("ps"))
        for task in (self._watch_irq(), self._watch_dividers(), self._watch_skips(), self._watch_rails()):
            cocotb.start_soon(task)
        await Timer(1, unit="ps")

    async def _watch_irq(self) -> None:
        while True:
            await RisingEdge(self.dut.irq_o)
            self.irq_rises.append(self.cycle())

    async def _watch_dividers(self) -> None:
        while True:
            await ValueChange(self.dut.div_req_o)
            requests, values = as_int(self.dut.div_req_o), as_int(self.dut.div_value_o)
            if requests < 0 or values < 0:
                self.expect(False, f"cycle {self.cycle()}: divider request or value unknown")
                continue
            for domain in range(DOMAINS):
                if requests >> domain & 1:
                    value = values >> (DIVIDER_BITS * domain) & 0xFF
                    self.divider_requests.append((self.cycle(), domain, value))
                    if self.answer_dividers:
                        cocotb.start_soon(self._answer(self.cycle() + DIVIDER_ANSWER, domain, value))

    async def _answer(self, cycle: int, domain: int, value: int) -> None:
        """Clock generator that applies every request and answers after a fixed delay."""
        field = 0xFF << (DIVIDER_BITS * domain)
        await self.to_cycle(cycle)
        self.dut.div_ack_i.value = as_int(self.dut.div_ack_i) | 1 << domain
        self.dut.div_ack_value_i.value = (as_int(self.dut.div_ack_value_i) & ~field) | value << (DIVIDER_BITS * domain)
        await self.to_cycle(cycle + 1)
        self.dut.div_ack_i.value = as_int(self.dut.div_ack_i) & ~(1 << domain)

    async def _watch_rails(self) -> None:
        """Requests on the channel; vr_req_ready_i stays high, so each is accepted in its first cycle."""
        while True:
            await RisingEdge(self.dut.vr_req_valid_o)
            while as_int(self.dut.vr_req_valid_o) == 1:
                self.rail_requests.append((self.cycle(), as_int(self.dut.vr_req_rail_o),
                                           as_int(self.dut.vr_req_vid_o), as_int(self.dut.vr_req_tag_o)))
                await RisingEdge(self.dut.clk_i)
                await Timer(1, unit="ps")

    async def _watch_skips(self) -> None:
        while True:
            await ValueChange(self.dut.skip_ratio_o)
            self.skip_changes.append((self.cycle(), as_int(self.dut.skip_ratio_o)))

    def skip_ratio(self, cluster: int) -> int:
        vector = as_int(self.dut.skip_ratio_o)
        return -1 if vector < 0 else vector >> (SKIP_BITS * cluster) & 0xF

    # ---- checks -----------------------------------------------------------------

    def expect(self, condition: bool, text: str) -> None:
        if not condition:
            self.problems.append(text)
            LOG.error(text)

    def finish(self) -> None:
        assert not self.problems, f"{len(self.problems)} mismatches:\n" + "\n".join(self.problems[:40])

    # ---- APB ----------------------------------------------------------------------

    async def access(self, address: int, write: bool, data: int = 0, setup: int | None = None,
                     error: bool = False) -> tuple[int, int, bool]:
        """One transfer whose setup cycle is the given one; returns data, completion cycle and PSLVERR.

        The completion cycle is checked against the rules for the expected error.
        """
        dut = self.dut
        setup = self.cycle() + 1 if setup is None else setup
        if int(get_sim_time("ps")) > self.edge0 + setup * PERIOD_PS + 1:
            raise AssertionError(f"setup cycle {setup} requested in cycle {self.cycle()}")
        await self.to_cycle(setup)
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = address
        dut.pwdata_i.value = data & MASK32
        dut.pstrb_i.value = 0xF
        await self.to_cycle(setup + 1)
        dut.penable_i.value = 1
        while True:
            await FallingEdge(dut.clk_i)
            if as_int(dut.pready_o) == 1:
                break
            if self.cycle() - setup > 200:
                raise AssertionError(f"no PREADY for 0x{address:04X} within 200 cycles")
        completion, rdata, refused = self.cycle(), as_int(dut.prdata_o), as_int(dut.pslverr_o) == 1
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ps")
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        expected = apb_timing.completion(setup, address, write, error)
        self.expect(expected.allows(completion), f"{'write' if write else 'read'} 0x{address:04X} set up in cycle "
                                                 f"{setup} completed in cycle {completion}, expected {expected}")
        return rdata, completion, refused

    async def write(self, address: int, data: int, setup: int | None = None) -> int:
        _, completion, error = await self.access(address, True, data, setup)
        self.expect(not error, f"write 0x{address:04X} = 0x{data & MASK32:08X}: PSLVERR")
        return completion

    async def read(self, address: int, setup: int | None = None) -> int:
        rdata, _, error = await self.access(address, False, 0, setup)
        self.expect(not error, f"read 0x{address:04X}: PSLVERR")
        return rdata

    async def check_read(self, address: int, expected: int, label: str, sample: int | None = None) -> None:
        """Read that returns the value of the given cycle, or of the next free one."""
        setup = None if sample is None else apb_timing.capture_for_sample(sample)
        seen = await self.read(address, setup)
        self.expect(seen == expected, f"{label}: 0x{address:04X} reads 0x{seen & MASK32:08X}, "
                                      f"expected 0x{expected:08X}")


# =============================================================================
# Divider timeout at the largest SEQ_DIV_TIMEOUT
# =============================================================================


# the timeout counters sit in the domain's rail and divider handshake modules
TIMER_OWNERS = {"ack_timer_q": "u_rail", "ready_timer_q": "u_rail", "div_timer_q": "u_divider"}


def timer_handle(dut, domain: int, name: str):
    domain_handle = dut.u_seq.gen_domain[domain].u_domain
    return getattr(getattr(domain_handle, TIMER_OWNERS[name]), name)


async def enable_one_domain(bench: PinBench, domain: int, rows) -> None:
    """One valid table, then enable; nothing else runs."""
    for entry, row in enumerate(rows):
        word0, word1 = row.words()
        await bench.write(R.PMC_PSTATE_W0(domain, entry), word0)
        await bench.write(R.PMC_PSTATE_W1(domain, entry), word1)
    await bench.write(R.PMC_GLB_PST_COMMIT, 1 << domain)
    for _ in range(100):
        if not await bench.read(R.PMC_GLB_PST_COMMIT) & (1 << domain):
            break
        await bench.to_cycle(bench.cycle() + 20)
    await bench.check_read(R.PMC_GLB_PST_DONE, 1 << domain, "PST_DONE after the first commit")
    await bench.write(R.PMC_GLB_PST_DONE, 1 << domain)
    await bench.write(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)


async def advance_timer(bench: PinBench, handle, cycle: int) -> int:
    """Move a timer to TIMER_LEAD counts before the maximum in the given cycle; returns the counts skipped."""
    await bench.to_cycle(cycle)
    await FallingEdge(bench.dut.clk_i)
    count = as_int(handle)
    jump = TIMEOUT_MAX - TIMER_LEAD - count
    handle.value = count + jump
    LOG.info("timer at %d in cycle %d, preloaded to 0x%06X", count, bench.cycle(), count + jump)
    return jump


async def divider_timeout_at_maximum(dut, preload: bool) -> None:
    """SEQ_DIV_TIMEOUT at 2^24 - 1 and a clock generator that never answers.

    The first transition after reset requests the divider of entry 0 in cycle
    s. The timeout fires at the end of cycle s + T, so SEQ_ERROR shows the
    bit from s + T + 1 and irq_o rises in s + T + 3. With preload the timer
    is moved ahead by J counts in one cycle, through the simulator, as the
    32-bit counter tests do, and every expected cycle moves J earlier.
    """
    bench = PinBench(dut)
    await bench.start()
    domain = 0
    rows = make_table()

    await bench.check_read(R.PMC_SEQ_DIV_TIMEOUT, R.PMC_SEQ_TIMEOUT_RESET, "SEQ_DIV_TIMEOUT after reset")
    await bench.write(R.PMC_SEQ_DIV_TIMEOUT, MASK32)
    await bench.check_read(R.PMC_SEQ_DIV_TIMEOUT, TIMEOUT_MAX, "SEQ_DIV_TIMEOUT written with all ones")
    await bench.write(R.PMC_GLB_INT_ENABLE, DIV_TIMEOUT)
    await enable_one_domain(bench, domain, rows)

    # first transition: the divider of entry 0, and no answer
    limit = bench.cycle() + 4_000
    while not bench.divider_requests and bench.cycle() < limit:
        await bench.to_cycle(bench.cycle() + 16)
    if not bench.divider_requests:
        raise AssertionError("no divider request within 4,000 cycles of enable")
    start, requested, value = bench.divider_requests[0]
    bench.expect(requested == domain and value == rows[0].divider,
                 f"first divider request domain {requested} value {value}, expected domain {domain} "
                 f"value {rows[0].divider}")
    LOG.info("divider request of domain %d in cycle %d", domain, start)

    jump = await advance_timer(bench, timer_handle(dut, domain, "div_timer_q"), start + 100) if preload else 0
    fire = start + TIMEOUT_MAX - jump

    # clear before f, set from f + 1; reads sample at least three cycles apart
    await bench.check_read(R.PMC_SEQ_ERROR, 0, "SEQ_ERROR before the firing cycle", sample=fire - 2)
    await bench.check_read(R.PMC_SEQ_ERROR, 1 << (ERROR_DIV + domain), "SEQ_ERROR after the firing cycle",
                           sample=fire + 1)
    await bench.to_cycle(fire + 8)
    bench.expect(bench.irq_rises == [fire + TIMEOUT_IRQ],
                 f"irq_o rose in cycles {bench.irq_rises}, expected {fire + TIMEOUT_IRQ} (timeout fires in {fire})")
    status = await bench.read(R.PMC_GLB_INT_STATUS)
    bench.expect(status & DIV_TIMEOUT != 0, f"INT_STATUS 0x{status:05X} without DIV_TIMEOUT")

    # the error holds cluster 0 at its fallback skip ratio and stops retries
    await bench.to_cycle(fire + 200)
    fallback = R.PMC_DRP_FALLBACK_RESET
    bench.expect(bench.skip_ratio(domain) == fallback,
                 f"skip_ratio_o[0] {bench.skip_ratio(domain)} with the divider error set, expected {fallback}")
    bench.expect(all(bench.skip_ratio(c) == 0 for c in range(1, CLUSTERS)),
                 f"skip_ratio_o 0x{as_int(dut.skip_ratio_o):08X}, expected other clusters at 0")
    bench.expect(len(bench.divider_requests) == 1, f"divider requests {bench.divider_requests[1:6]} "
                                                   f"while the divider error is set")

    # clear in A: the same value is requested again in A + 2
    cleared = await bench.write(R.PMC_SEQ_ERROR, 1 << (ERROR_DIV + domain))
    await bench.to_cycle(cleared + 20)
    retry = [(cycle, d, v) for cycle, d, v in bench.divider_requests[1:]]
    bench.expect(retry[:1] == [(cleared + RETRY_DELAY, domain, rows[0].divider)],
                 f"requests after the SEQ_ERROR clear in cycle {cleared}: {retry[:4]}, expected "
                 f"{(cleared + RETRY_DELAY, domain, rows[0].divider)}")
    await bench.check_read(R.PMC_SEQ_ERROR, 0, "SEQ_ERROR after the clear")
    bench.expect(bench.skip_ratio(domain) == 0, f"skip_ratio_o[0] {bench.skip_ratio(domain)} after the clear")
    bench.finish()


@cocotb.test()
async def corners_divider_timeout_at_maximum(dut):
    """SEQ_DIV_TIMEOUT at its maximum, the timer moved to 64 counts before it through the simulator."""
    await divider_timeout_at_maximum(dut, preload=True)


@cocotb.test()
async def corners_divider_timeout_full_count(dut):
    """SEQ_DIV_TIMEOUT at its maximum, all 2^24 - 1 cycles simulated (about an hour)."""
    await divider_timeout_at_maximum(dut, preload=False)


@cocotb.test()
async def corners_rail_timeout_at_maximum(dut):
    """SEQ_ACK_TIMEOUT at its maximum and a regulator that accepts but never answers.

    The divider is answered, so the first transition requests the rail in
    cycle s, and the request is accepted there. The acknowledge timeout fires
    at the end of s + T. The timer is moved ahead through the simulator as in
    the divider test.
    """
    bench = PinBench(dut)
    await bench.start()
    bench.answer_dividers = True
    domain = 3
    rows = make_table(vid_base=30)

    await bench.check_read(R.PMC_SEQ_ACK_TIMEOUT, R.PMC_SEQ_TIMEOUT_RESET, "SEQ_ACK_TIMEOUT after reset")
    await bench.write(R.PMC_SEQ_ACK_TIMEOUT, TIMEOUT_MAX)
    await bench.check_read(R.PMC_SEQ_ACK_TIMEOUT, TIMEOUT_MAX, "SEQ_ACK_TIMEOUT at its maximum")
    await bench.write(R.PMC_GLB_INT_ENABLE, VR_TIMEOUT)
    await enable_one_domain(bench, domain, rows)

    limit = bench.cycle() + 4_000
    while not bench.rail_requests and bench.cycle() < limit:
        await bench.to_cycle(bench.cycle() + 16)
    if not bench.rail_requests:
        raise AssertionError("no rail request within 4,000 cycles of enable")
    start, rail, vid, tag = bench.rail_requests[0]
    bench.expect((rail, vid, tag) == (domain, rows[0].vid, 0),
                 f"first rail request rail {rail} VID {vid} tag {tag}, expected rail {domain} VID {rows[0].vid} tag 0")
    bench.expect([d for _, d, _ in bench.divider_requests] == [domain],
                 f"divider requests {bench.divider_requests}, expected one of domain {domain} before the rail")
    LOG.info("rail %d request VID %d accepted in cycle %d", rail, vid, start)

    jump = await advance_timer(bench, timer_handle(dut, domain, "ack_timer_q"), start + 100)
    fire = start + TIMEOUT_MAX - jump
    await bench.check_read(R.PMC_SEQ_ERROR, 0, "SEQ_ERROR before the firing cycle", sample=fire - 2)
    await bench.check_read(R.PMC_SEQ_ERROR, 1 << (ERROR_ACK + domain), "SEQ_ERROR after the firing cycle",
                           sample=fire + 1)
    await bench.to_cycle(fire + 8)
    bench.expect(bench.irq_rises == [fire + TIMEOUT_IRQ],
                 f"irq_o rose in cycles {bench.irq_rises}, expected {fire + TIMEOUT_IRQ} (timeout fires in {fire})")
    status = await bench.read(R.PMC_GLB_INT_STATUS)
    bench.expect(status & VR_TIMEOUT != 0, f"INT_STATUS 0x{status:05X} without VR_TIMEOUT")

    # the range keeps the VID that timed out, and no rail request runs while the bit is set
    await bench.to_cycle(fire + 200)
    state = await bench.read(R.PMC_SEQ_STATE(domain))
    low, high = state >> R.PMC_SEQ_STATE_VID_LOW_LSB & 0xFF, state >> R.PMC_SEQ_STATE_VID_HIGH_LSB & 0xFF
    bench.expect(low <= vid <= high, f"SEQ_STATE range {low} to {high} lost the VID {vid} that timed out")
    bench.expect(not state & R.PMC_SEQ_STATE_KNOWN, f"SEQ_STATE 0x{state:08X} shows a known point")
    bench.expect(len(bench.rail_requests) == 1, f"rail requests {bench.rail_requests[1:4]} while the bit is set")

    # clear in A: a new request with the next tag, on the channel from A + 3 at the earliest
    cleared = await bench.write(R.PMC_SEQ_ERROR, 1 << (ERROR_ACK + domain))
    await bench.to_cycle(cleared + 40)
    retry = bench.rail_requests[1:]
    bench.expect(len(retry) == 1 and retry[0][1:] == (domain, vid, 1) and
                 cleared + RAIL_RETRY_DELAY <= retry[0][0] <= cleared + RAIL_RETRY_DELAY + 4,
                 f"rail requests after the SEQ_ERROR clear in cycle {cleared}: {retry[:4]}, expected one of "
                 f"rail {domain} VID {vid} tag 1 from cycle {cleared + RAIL_RETRY_DELAY}")
    bench.finish()


# =============================================================================
# Divider acknowledge in the cycle of a higher request
# =============================================================================


async def answer_with_request(bench, domain: int, value: int) -> int:
    """Drive an acknowledge of value in the first cycle that shows a request of the domain; returns that cycle.

    The clock generator model drives its outputs at the rising edge, so this
    write 1 ps later replaces them for exactly one cycle.
    """
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ps")
        if as_int(dut.div_req_o) >> domain & 1:
            break
    field = 0xFF << (DIVIDER_BITS * domain)
    dut.div_ack_i.value = as_int(dut.div_ack_i) | 1 << domain
    dut.div_ack_value_i.value = (as_int(dut.div_ack_value_i) & ~field) | value << (DIVIDER_BITS * domain)
    return bench.cycle


@cocotb.test()
async def corners_ack_with_higher_request(dut):
    """The acknowledge of a timed-out raise arrives with the request of a higher divider.

    The acknowledge belongs to the request before, matches it and is not
    counted, and the new request is left waiting, so its own timer fires T
    cycles after it.
    """
    from top_capping_tests import (Bench as CappingBench, ERROR_DIV as CAPPING_ERROR_DIV, after_next_pass,
                                   bring_up, check_selection, model_ticks, settle, wait_error, wait_for)

    bench = CappingBench(dut)
    domain = 1
    requests = {domain: 4}
    tables = await bring_up(bench, [domain], requests, max_budget=0x3000)
    rows = tables[domain]
    budget = model_ticks(bench)
    await settle(bench, [domain])
    await check_selection(bench, requests, budget)
    log = bench.logs[domain]
    clock = bench.env.clock_generator
    timeout = 100
    bit = 1 << (CAPPING_ERROR_DIV + domain)

    # a raise that is never answered
    await bench.set_timeouts(divider=timeout)
    clock.withhold.add(domain)
    await bench.write(R.PMC_SEQ_REQUEST(domain), 10)
    count = len(log.divider_requests)
    await after_next_pass(bench)
    await wait_for(bench, lambda: len(log.divider_requests) > count, 3_000, "divider raise")
    first_cycle, first_value = log.divider_requests[-1]
    grant = (await bench.published())[1][domain]
    bench.expect(first_value == rows[select(rows, 10, grant)].divider,
                 f"raise to divider {first_value}, expected {rows[select(rows, 10, grant)].divider}")
    await wait_error(bench, CAPPING_ERROR_DIV + domain)

    # a higher goal: the rail rises, the divider raise waits for the clear
    count = len(log.divider_requests)
    await bench.write(R.PMC_SEQ_REQUEST(domain), 20)
    await after_next_pass(bench)
    grant = (await bench.published())[1][domain]
    goal = select(rows, 20, grant)
    bench.expect(rows[goal].divider > first_value, f"goal entry {goal} does not raise the divider")
    for _ in range(100):
        state = await bench.state(domain)
        if state["vid_low"] == rows[goal].vid:
            break
        await bench.cycles(16)
    bench.expect(state["vid_low"] == state["vid_high"] == rows[goal].vid,
                 f"rail range {state['vid_low']} to {state['vid_high']}, expected {rows[goal].vid}")
    bench.expect(len(log.divider_requests) == count,
                 f"divider requests {log.divider_requests[count:]} while the divider error is set")

    # clear in A: the raise in A + 2 meets the acknowledge of the old request
    await bench.write(R.PMC_GLB_INT_STATUS, MASK32)
    await bench.write(R.PMC_GLB_INT_ENABLE, DIV_TIMEOUT | VR_BAD_ACK)
    bad_before = await bench.read(R.PMC_SEQ_BAD_ACK)
    answer = cocotb.start_soon(answer_with_request(bench, domain, first_value))
    irq_before = len(bench.irq_rises)
    cleared = await bench.write(R.PMC_SEQ_ERROR, bit)
    await bench.cycles(8)
    bench.expect(answer.done(), "no divider request after the clear")
    if not answer.done():
        answer.cancel()
        bench.finish()
        return
    request_cycle = answer.result()
    LOG.info("SEQ_ERROR cleared in cycle %d, divider %d requested and %d acknowledged in cycle %d", cleared,
             rows[goal].divider, first_value, request_cycle)
    bench.expect(request_cycle == cleared + RETRY_DELAY,
                 f"divider request in cycle {request_cycle}, SEQ_ERROR cleared in {cleared}")
    bench.expect(log.divider_requests[count:] == [(request_cycle, rows[goal].divider)],
                 f"divider requests {log.divider_requests[count:]}, expected "
                 f"{[(request_cycle, rows[goal].divider)]}")

    # taken, not counted, and the new request times out on its own
    await bench.to_cycle(request_cycle + timeout + 10)
    bad_after = await bench.read(R.PMC_SEQ_BAD_ACK)
    bench.expect(bad_after == bad_before, f"SEQ_BAD_ACK {bad_before} to {bad_after} for an acknowledge that matches")
    status = await bench.read(R.PMC_GLB_INT_STATUS)
    bench.expect(not status & VR_BAD_ACK, f"INT_STATUS 0x{status:05X} has VR_BAD_ACK")
    bench.expect(status & DIV_TIMEOUT != 0, f"INT_STATUS 0x{status:05X} without DIV_TIMEOUT for the new request")
    rises = bench.irq_rises[irq_before:]
    bench.expect(rises[:1] == [request_cycle + timeout + TIMEOUT_IRQ],
                 f"irq_o rose in {rises}, expected {request_cycle + timeout + TIMEOUT_IRQ} for a timer from "
                 f"cycle {request_cycle}")
    bench.expect(len(log.divider_requests) == count + 1,
                 f"divider requests {log.divider_requests[count + 1:]} while the new request waits")

    # the late answer of the new request is still taken, then the domain settles
    clock.withhold.discard(domain)
    await bench.cycles(20)
    await bench.write(R.PMC_SEQ_ERROR, bit)
    await bench.set_timeouts()
    await bench.wait_idle([domain])
    bad_after = await bench.read(R.PMC_SEQ_BAD_ACK)
    bench.expect(bad_after == bad_before, f"SEQ_BAD_ACK {bad_before} to {bad_after} after the late answer")
    await bench.check_settled(domain, goal, rows)
    bench.finish()


# =============================================================================
# Unused words of the droop group
# =============================================================================


DROOP_SETTINGS = ("DRP_LEVEL", "DRP_HOLD", "DRP_RELEASE", "DRP_DWELL", "DRP_ESCALATE", "DRP_THROTTLE",
                  "DRP_FALLBACK", "DRP_THROTTLE_STEP")


@cocotb.test()
async def corners_droop_group_holes(dut):
    """Every unmapped word from 0x900 to 0x9FC refuses a write, and the droop settings keep their values."""
    from top_coverage_tests import Bench as RegisterBench

    bench = RegisterBench(dut)
    await bench.env.start()
    generator = random.Random(5)
    mapped = {getattr(R, f"PMC_{name}") for name in DROOP_SETTINGS}
    for name, value in zip(DROOP_SETTINGS, (3, 0x20, 2, 0x30, 1, 0x15, 6, 5)):
        await bench.write(getattr(R, f"PMC_{name}"), value)

    holes = 0
    for address in range(0x900, 0xA00, 4):
        if address in mapped or not bench.registers.write_error(address) == "unmapped":
            continue
        await bench.write(address, generator.getrandbits(32))
        holes += 1
    for address in sorted(mapped):
        await bench.read(address)
    if holes < 16:
        bench.fail(f"only {holes} unmapped words found in the droop group")
    bench.finish()


# =============================================================================
# Counter clear in the cycle an event reaches or passes the maximum
# =============================================================================


async def clear_as_crossing(bench, counter, stimulus, lead: int, below: int, expected: int, port_offset: int = 0,
                            prepare=None, sensor_phase: bool = False, label: str = "") -> None:
    """Count at COUNT_MAX - below, then its clear and events that would reach the maximum in one cycle."""
    from top_saturation_tests import COUNT_MAX, clear_meets

    # the preparation goes first, because its own records may count
    await bench.write(R.PMC_GLB_INT_ENABLE, counter.interrupt)
    context = await prepare() if prepare is not None else None
    await bench.preload(counter, COUNT_MAX - below)
    await bench.write(R.PMC_GLB_INT_STATUS, MASK32)
    cycle = await clear_meets(bench, counter.clear, lambda: stimulus(context), lead, port_offset, sensor_phase)
    await bench.check_event(counter, expected, cycle, f"{counter.name} clear as the count crosses {label}")
    bench.env.watchdog.kick()


@cocotb.test()
async def corners_clear_crossing_telemetry(dut):
    """Each telemetry counter one below its maximum, then EVT_CLEAR and its event in one cycle: 1."""
    from top_saturation_tests import ACCEPTED, DUPLICATE, GAP, LATE, LATE_DISTANCE, MALFORMED, Bench

    bench = Bench(dut)
    await bench.start()
    await bench.next_strobe()

    async def collecting() -> int:
        return await bench.read(R.PMC_EVT_STATUS) & 0xFF

    async def first_record() -> int:
        number = await bench.next_strobe()
        await bench.send_record(0, number)
        return number

    async def skip_one() -> int:
        number = await bench.next_strobe()
        await bench.send_record(2, number)
        await bench.next_strobe()
        return await bench.next_strobe()

    await clear_as_crossing(bench, ACCEPTED, lambda number: bench.queue_record(5, number), lead=2, below=1,
                            expected=1, prepare=bench.next_strobe)
    await clear_as_crossing(bench, DUPLICATE, lambda number: bench.queue_record(0, number), lead=2, below=1,
                            expected=1, prepare=first_record)
    await clear_as_crossing(bench, LATE, lambda number: bench.queue_record(9, (number + LATE_DISTANCE) & 0xFF),
                            lead=2, below=1, expected=1, prepare=collecting)
    await clear_as_crossing(bench, GAP, lambda number: bench.queue_record(2, number), lead=2, below=1,
                            expected=1, prepare=skip_one)
    await clear_as_crossing(bench, MALFORMED, lambda number: bench.queue_malformed(11, number), lead=0, below=1,
                            expected=1, prepare=collecting)
    bench.finish()


@cocotb.test()
async def corners_clear_crossing_bad_index(dut):
    """TSN_BAD_INDEX one below its maximum, then TSN_CLEAR as a dropped record is counted: 1."""
    from top_saturation_tests import BAD_INDEX, FIRST_BAD_SENSOR, Bench

    bench = Bench(dut)
    await bench.start()
    await clear_as_crossing(bench, BAD_INDEX, lambda _: bench.queue_bad_sensor(FIRST_BAD_SENSOR + 9), lead=1,
                            below=1, expected=1, port_offset=1, sensor_phase=True)
    await clear_as_crossing(bench, BAD_INDEX, lambda _: bench.queue_bad_sensor(250), lead=1,
                            below=1, expected=1, port_offset=1, sensor_phase=True, label="again")
    bench.finish()


@cocotb.test()
async def corners_clear_crossing_bad_ack(dut):
    """SEQ_BAD_ACK below its maximum, then SEQ_CLEAR with drops that reach or pass it: the drops of that cycle."""
    from top_saturation_tests import BAD_ACK, Bench, burst

    bench = Bench(dut)
    await bench.start()

    # below the maximum, drops in the cycle of the clear
    steps = [
        ("one drop reaches", 1, 1),
        ("two drops reach", 2, 2),
        ("three drops pass by one", 2, 3),
        ("ten drops pass by seven", 3, 10),
    ]
    for label, below, count in steps:
        regulator, dividers = burst(count, rail=6 if count % 2 else 2)
        await clear_as_crossing(bench, BAD_ACK, lambda _: bench.queue_acks(regulator, dividers, label), lead=0,
                                below=below, expected=count, label=label)
    bench.finish()
