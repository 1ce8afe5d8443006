# =============================================================================
# top_cases_tests.py : thermal period, reset, wrap and error cases on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, Lock, RisingEdge, Timer
from cocotbext.axi import AxiStreamFrame

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap as R  # noqa: E402
from env import TopConfig, TopEnv, as_int, pack_record  # noqa: E402
from pmc_model import INT, apb_timing  # noqa: E402
from pmc_model.estimator import (  # noqa: E402
    COPY_FIRST_FREE, INTERVAL_MAX, INTERVAL_MIN, NUM_CLUSTERS, NUM_DOMAINS, VSQ_UNKNOWN, CappingInputModel, clamp,
    copy_done_window, core_energy, domain_result, reciprocal)
from pmc_model.allocator import BudgetEntry, water_fill  # noqa: E402
from pmc_model.evt import NUM_CORES, NUM_EVENTS, Beat  # noqa: E402
from pmc_model.thermal import ThermalModel  # noqa: E402

LOG = logging.getLogger("cocotb.top_cases")
LOG.setLevel(logging.INFO)

MASK32 = 0xFFFF_FFFF
SHORT = 256
TEMP_MIN = -2048
MAX_FAILURES = 100

TLM_ERROR = 1 << INT["TLM_ERROR"]
TLM_GAP = 1 << INT["TLM_GAP"]
TLM_STALE = 1 << INT["TLM_STALE"]
TELEMETRY_BITS = TLM_ERROR | TLM_GAP | TLM_STALE
COEF_DONE = 1 << INT["COEF_DONE"]

# alert pin set inside cycle s - 3 starts its pass in s, which publishes in s + 100
PASS_PUBLISH = 100


class ColdThermal:
    """No sensor reports, so every domain temperature stays at the reset value."""

    def step(self, cycle: int, boundary: bool, thermal: bool) -> list[int]:
        return [TEMP_MIN] * NUM_DOMAINS


# =============================================================================
# Telemetry and estimator bench
# =============================================================================


class Harness:
    """pmc_top with the ingest and estimator model in step, and irq_o predicted from the telemetry bits.

    irq_o is compared in every cycle while check_irq is set, which needs
    INT_ENABLE to hold telemetry bits only.
    """

    def __init__(self, dut, watchdog: int = 300_000) -> None:
        self.dut = dut
        self.env = TopEnv(dut, TopConfig(watchdog_cycles=watchdog))
        self.model = CappingInputModel(ColdThermal())
        self.lock = Lock()
        self.failures: list[str] = []
        self.cycle0: int | None = None
        self.beats: dict[int, Beat] = {}
        self.strobes: dict[int, int] = {}
        self.irq: dict[int, int] = {}
        self.expected_irq: dict[int, int] = {}
        self.check_irq = True
        self.irq_checked = 0
        self.status = 0
        self.enable = 0
        self.clears: dict[int, int] = {}
        self.enables: dict[int, int] = {}
        self.recorder = None

    # ---- clock and reset --------------------------------------------------

    async def start(self) -> None:
        self.cycle0 = await self.env.start()
        self.recorder = cocotb.start_soon(self._record())

    @property
    def now(self) -> int:
        return self.env.cycle - self.cycle0

    def _restart(self) -> None:
        self.beats.clear()
        self.strobes.clear()
        self.irq.clear()
        self.expected_irq.clear()
        self.clears.clear()
        self.enables.clear()
        self.status = self.enable = 0
        self.model.reset()

    async def reset_assert(self) -> None:
        """Pull rst_ni low inside the next cycle; the model stops here."""
        self.advance()
        await self.lock.acquire()
        await self.env.clock_reset.assert_reset(phase_ps=300)
        self.cycle0 = None

    async def reset_release(self, hold: int = 6, leftover=None) -> int:
        """Release after hold cycles; leftover(cycle0) drives the bus before the first cycle."""
        await self.env.clock_reset.edges(hold)
        self._restart()
        await RisingEdge(self.dut.clk_i)
        await Timer(200, unit="ps")
        cycle0 = self.env.clock_reset.begin_release()
        if leftover is not None:
            leftover(cycle0)
        self.cycle0 = cycle0
        self.lock.release()
        await self.env.clock_reset.to_cycle(cycle0)
        await Timer(1, unit="ps")
        return cycle0

    async def _record(self) -> None:
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if self.cycle0 is None or self.env.clock_reset.in_reset or self.env.cycle < self.cycle0:
                for name in ("tlm_tready_o", "interval_strobe_o", "irq_o", "pready_o"):
                    if as_int(getattr(dut, name)) != 0:
                        self.fail(f"{name} not low during reset")
                continue
            t = self.now
            if as_int(dut.tlm_tvalid_i) == 1 and as_int(dut.tlm_tready_o) == 1:
                self.beats[t] = Beat(as_int(dut.tlm_tdata_i), as_int(dut.tlm_tlast_i) == 1,
                                     as_int(dut.tlm_tid_i), as_int(dut.tlm_tuser_i))
            if as_int(dut.interval_strobe_o) == 1:
                self.strobes[t] = as_int(dut.interval_number_o)
            self.irq[t] = as_int(dut.irq_o)

    # ---- model in step ------------------------------------------------------

    def advance(self) -> None:
        if self.cycle0 is None:
            return
        model = self.model
        last = self.now - 1
        while model.cycle <= last:
            t = model.cycle
            count = len(model.boundaries)
            mark = len(model.interrupts)
            model.step(self.beats.pop(t, None))
            expected = model.boundaries[-1][1] if len(model.boundaries) > count else None
            seen = self.strobes.pop(t, None)
            if expected != seen:
                self.fail(f"cycle {t}: interval strobe number {seen}, expected {expected}")

            # INT_STATUS telemetry bits of cycle t+1 and irq_o of cycle t+2
            sets = 0
            for cycle, bits in model.interrupts[mark:]:
                assert cycle == t + 1
                sets |= bits
            self.status = (self.status & ~self.clears.pop(t, 0)) | sets
            self.enable = self.enables.pop(t, self.enable)
            self.expected_irq[t + 2] = int(bool(self.status & self.enable))
        if self.check_irq:
            for cycle in sorted(c for c in self.expected_irq if c in self.irq):
                expected = self.expected_irq.pop(cycle)
                seen = self.irq.pop(cycle)
                self.irq_checked += 1
                if seen != expected:
                    self.fail(f"cycle {cycle}: irq_o {seen}, expected {expected} (telemetry status 0x{self.status:X})")
        else:
            self.expected_irq.clear()

    def fail(self, text: str) -> None:
        self.failures.append(text)
        LOG.error(text)
        if len(self.failures) > MAX_FAILURES:
            raise AssertionError("too many mismatches, first: " + "; ".join(self.failures[:20]))

    def expect(self, condition: bool, text: str) -> None:
        if not condition:
            self.fail(f"cycle {self.now if self.cycle0 is not None else '-'}: {text}")

    # ---- APB ----------------------------------------------------------------

    def model_cycle(self, completion) -> int:
        return completion.cycle - self.cycle0

    async def write(self, offset: int, data: int, error: bool = False):
        async with self.lock:
            completion = await self.env.apb.write(offset, data)
        if completion.error != error:
            self.fail(f"write 0x{offset:04X} = 0x{data & MASK32:08X}: PSLVERR {int(completion.error)}")
        if not completion.error:
            cycle = self.model_cycle(completion)
            if offset == R.PMC_GLB_INT_STATUS:
                self.clears[cycle] = self.clears.get(cycle, 0) | data
            elif offset == R.PMC_GLB_INT_ENABLE:
                self.enables[cycle] = data & MASK32
        return completion

    async def read(self, offset: int):
        async with self.lock:
            completion = await self.env.apb.read(offset)
        if completion.error:
            self.fail(f"read 0x{offset:04X}: PSLVERR")
        return completion

    async def configure(self, offset: int, data: int):
        completion = await self.write(offset, data)
        start = self.model_cycle(completion) + 1
        config = self.model.estimator.config
        if offset == R.PMC_PWE_INTERVAL:
            action = lambda m: setattr(config, "interval_len", clamp(data, INTERVAL_MIN, INTERVAL_MAX))  # noqa: E731
        elif offset == R.PMC_GLB_CTRL:
            action = lambda m: setattr(config, "enable", bool(data & R.PMC_CTRL_ENABLE))  # noqa: E731
        else:
            raise ValueError(f"0x{offset:04X} is not modelled here")
        self.model.schedule(start, action)
        return completion

    async def write_coefficient(self, address: int, value: int) -> None:
        completion = await self.write(R.PMC_TBL_COEF_BASE + 4 * address, value)
        if not completion.error:
            self.model.schedule(self.model_cycle(completion) + 1,
                                lambda m: m.estimator.write_coefficient(address, value))

    async def program_cluster(self, cluster: int, value) -> None:
        for address in range(128 * cluster, 128 * (cluster + 1)):
            await self.write_coefficient(address, value(address))
        self.env.watchdog.kick()

    async def commit_coefficients(self, clusters: list[int]):
        completion = await self.write(R.PMC_GLB_COEF_COMMIT, sum(1 << c for c in clusters))

        def action(m):
            for c in clusters:
                m.estimator.coef_pending[c] = True
        self.model.schedule(self.model_cycle(completion) + 1, action)
        return completion

    async def clear_counters(self) -> None:
        completion = await self.write(R.PMC_EVT_CLEAR, 1)
        cycle = self.model_cycle(completion)
        self.model.schedule(cycle, lambda m: m.clear_cycles.add(cycle))

    # ---- checks -------------------------------------------------------------

    async def check_registers(self, domains=range(NUM_DOMAINS)) -> dict[str, int]:
        """Telemetry counters, stale flags and domain powers against the model."""
        names = ("EVT_ACCEPTED", "EVT_DUPLICATE", "EVT_LATE", "EVT_GAP", "EVT_MALFORMED")
        reads = []
        for index, name in enumerate(names):
            reads.append((name, "counter", index, await self.read(getattr(R, f"PMC_{name}"))))
        reads.append(("EVT_STALE_LO", "stale", 0, await self.read(R.PMC_EVT_STALE_LO)))
        reads.append(("EVT_STALE_HI", "stale", 1, await self.read(R.PMC_EVT_STALE_HI)))
        reads.append(("EVT_STATUS", "collecting", 0, await self.read(R.PMC_EVT_STATUS)))
        for domain in domains:
            reads.append((f"PWE_POWER_LO[{domain}]", "power", (domain, 0), await self.read(R.PMC_PWE_POWER_LO(domain))))
            reads.append((f"PWE_POWER_HI[{domain}]", "power", (domain, 32), await self.read(R.PMC_PWE_POWER_HI(domain))))
        self.advance()
        values = {}
        for name, kind, index, completion in reads:
            sample = completion.sample - self.cycle0
            counters, stale, collecting, view = self.model.view_at(sample)
            if kind == "counter":
                expected = counters[index]
            elif kind == "stale":
                expected = stale[index]
            elif kind == "collecting":
                expected = collecting
            else:
                expected = (view.power[index[0]] >> index[1]) & MASK32
            values[name] = completion.rdata
            if completion.rdata != expected:
                self.fail(f"cycle {sample}: {name} 0x{completion.rdata & MASK32:08X}, expected 0x{expected:08X}")
        return values

    def finish(self) -> None:
        self.advance()
        self.env.finish()
        LOG.info("irq_o compared in %d cycles, %d strobes", self.irq_checked, len(self.model.boundaries))
        assert not self.failures, f"{len(self.failures)} mismatches:\n" + "\n".join(self.failures[:40])


# =============================================================================
# Helpers
# =============================================================================


async def strobe(harness: Harness) -> tuple[int, int]:
    """Wait for the next interval strobe; return its cycle after reset and its number."""
    dut = harness.dut
    while True:
        await FallingEdge(dut.clk_i)
        if harness.cycle0 is not None and not harness.env.clock_reset.in_reset and as_int(dut.interval_strobe_o) == 1:
            return harness.now, as_int(dut.interval_number_o)


async def short_intervals(harness: Harness) -> tuple[int, int]:
    """N = 256 in force; returns the first strobe of the new length."""
    await harness.configure(R.PMC_PWE_INTERVAL, SHORT)
    previous, _ = await strobe(harness)
    while True:
        cycle, number = await strobe(harness)
        if cycle - previous == SHORT:
            return cycle, number
        previous = cycle


def coefficient(address: int) -> int:
    return (address * 2_654_435_761 >> 7) & 0xFFFF


def deltas_for(core: int, salt: int = 0) -> list[int]:
    return [(37 * core + 11 * event + 101 * salt) % 4096 for event in range(NUM_EVENTS)]


async def to_model_cycle(harness: Harness, cycle: int) -> None:
    await harness.env.clock_reset.to_cycle(harness.cycle0 + cycle)


# =============================================================================
# TLM_STALE once per silence
# =============================================================================


@cocotb.test()
async def cases_stale_once(dut):
    """A core silent for many intervals raises TLM_STALE once, and again only after it reported."""
    harness = Harness(dut)
    await harness.start()
    await harness.write(R.PMC_GLB_INT_ENABLE, TLM_STALE)
    await short_intervals(harness)

    await harness.write(R.PMC_GLB_INT_STATUS, MASK32)

    # every core reports except the silent one in its silences
    silent_core = 21
    plan = ["all"] * 3 + ["silent"] * 8 + ["all"] * 2 + ["silent"] * 4 + ["all"] * 3
    rises: list[int] = []
    for step, phase in enumerate(plan):
        _, number = await strobe(harness)
        for core in range(NUM_CORES):
            if phase == "all" or core != silent_core:
                harness.env.telemetry.send_nowait(core, number, deltas_for(core, step))
        await harness.env.telemetry.idle()
        await harness.env.cycles(8)
        harness.advance()
        if as_int(dut.irq_o) == 1:
            rises.append(step)
            await harness.write(R.PMC_GLB_INT_STATUS, TLM_STALE)
        harness.env.watchdog.kick()
    await harness.check_registers(domains=[])

    # a silence that starts at step s is closed by the boundary of step s + 1
    starts = [index for index, phase in enumerate(plan) if phase == "silent" and plan[index - 1] == "all"]
    expected = [index + 1 for index in starts]
    harness.expect(rises == expected, f"TLM_STALE raised irq_o after steps {rises}, expected {expected}")
    LOG.info("stale events in model cycles %s", harness.model.stale_boundaries)
    harness.finish()


# =============================================================================
# Interval number wrap on one core
# =============================================================================


@cocotb.test()
async def cases_interval_wrap_gap(dut):
    """Silences of 255, 256 and 257 intervals: only a whole number of wraps hides the gap."""
    harness = Harness(dut, watchdog=100_000)
    await harness.start()
    await harness.write(R.PMC_GLB_INT_ENABLE, TLM_GAP | TLM_STALE)
    await short_intervals(harness)

    # every core reports once, then stays silent for its count of intervals
    silences = {8: 256, 9: 255, 10: 257}
    steady = 11
    numbers = []
    for step in range(max(silences.values()) + 3):
        _, number = await strobe(harness)
        numbers.append(number)
        for core in (8, 9, 10, steady):
            if core == steady or step == 0 or step > silences[core]:
                harness.env.telemetry.send_nowait(core, number, deltas_for(core, step))
        await harness.env.telemetry.idle()
        # cleared every interval, so a repeated event would raise irq_o again
        await harness.write(R.PMC_GLB_INT_STATUS, MASK32)
        harness.advance()
        if step % 16 == 0:
            harness.env.watchdog.kick()
    await harness.env.cycles(20)
    values = await harness.check_registers(domains=[])

    LOG.info("wrap run: numbers %d to %d over %d strobes, counters %s", numbers[0], numbers[-1], len(numbers),
             {k: v for k, v in values.items() if k.startswith("EVT")})
    wraps = sum(1 for a, b in zip(numbers, numbers[1:]) if b < a)
    harness.expect(wraps >= 1, f"interval numbers {numbers[0]} to {numbers[-1]} never wrapped")
    harness.expect(values["EVT_GAP"] == 2, f"EVT_GAP {values['EVT_GAP']}, expected 2 (silences of 255 and 257)")
    gap_cores = sorted({record.core for cycle, outcome, record in harness.model.outcomes
                        if outcome == "accepted" and cycle in harness.model.gaps})
    harness.expect(gap_cores == [9, 10], f"model counts gaps for cores {gap_cores}")
    LOG.info("stale events in model cycles %s, gaps in %s", harness.model.stale_boundaries, harness.model.gaps)
    harness.finish()


# =============================================================================
# Errors table, telemetry rows
# =============================================================================


async def cluster_zero_traffic(harness: Harness, number: int, step: int, skip=()) -> None:
    for core in range(8):
        if core not in skip:
            harness.env.telemetry.send_nowait(core, number, deltas_for(core, step % 3))
    await harness.env.telemetry.idle()


@cocotb.test()
async def cases_errors_telemetry(dut):
    """Duplicate, late, ahead, malformed, gap and stale records: counter, status, irq_o and held energy."""
    harness = Harness(dut)
    await harness.start()
    await harness.program_cluster(0, coefficient)
    await harness.commit_coefficients([0])
    await harness.configure(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    await harness.write(R.PMC_GLB_INT_ENABLE, TELEMETRY_BITS)
    await short_intervals(harness)
    telemetry = harness.env.telemetry

    async def interval(step: int, skip=()) -> int:
        _, number = await strobe(harness)
        await cluster_zero_traffic(harness, number, step, skip)
        return number

    # let the first stale event of the silent cores pass, then clear it
    for step in range(4):
        await interval(step)
    await harness.write(R.PMC_GLB_INT_STATUS, MASK32)
    before = await harness.check_registers(domains=[0])
    harness.expect(before["PWE_POWER_LO[0]"] != 0, "cluster 0 power zero after its commit")

    cases = [
        ("duplicate", lambda n: telemetry.send_nowait(3, n, [4095] * NUM_EVENTS), "EVT_DUPLICATE", TLM_ERROR),
        ("late", lambda n: telemetry.send_nowait(4, (n - 1) & 0xFF, [4095] * NUM_EVENTS), "EVT_LATE", TLM_ERROR),
        ("ahead", lambda n: telemetry.send_nowait(5, (n + 5) & 0xFF, [4095] * NUM_EVENTS), "EVT_LATE", TLM_ERROR),
        ("one beat with TLAST", lambda n: telemetry.send_raw(pack_record([1] * 16)[:8], 6, n), "EVT_MALFORMED", TLM_ERROR),
        ("two beats", lambda n: telemetry.send_raw(pack_record([1] * 16)[:16], 6, n), "EVT_MALFORMED", TLM_ERROR),
        ("four beats", lambda n: telemetry.send_raw(pack_record([1] * 16) + pack_record([1] * 16)[:8], 6, n),
         "EVT_MALFORMED", TLM_ERROR),
        ("TID change", lambda n: telemetry.source.send_nowait(
            AxiStreamFrame(pack_record([2] * 16), tid=[7] * 8 + [6] * 8 + [7] * 8, tuser=n)), "EVT_MALFORMED", TLM_ERROR),
        ("TUSER change", lambda n: telemetry.source.send_nowait(
            AxiStreamFrame(pack_record([2] * 16), tid=7, tuser=[n] * 16 + [(n + 1) & 0xFF] * 8)),
         "EVT_MALFORMED", TLM_ERROR),
    ]
    step = 4
    for label, send, counter, bit in cases:
        # the error record comes after the good ones of the interval, so it cannot be taken
        number = await interval(step)
        step += 1
        start = await harness.check_registers(domains=[0])
        send(number)
        await telemetry.idle()
        # a good record of another core right after a malformed one is framed from BEAT0
        if counter == "EVT_MALFORMED":
            telemetry.send_nowait(40 + step, number, deltas_for(40 + step))
            await telemetry.idle()
        await harness.env.cycles(6)
        after = await harness.check_registers(domains=[0])
        LOG.info("%s: %s %d -> %d, accepted %d -> %d", label, counter, start[counter], after[counter],
                 start["EVT_ACCEPTED"], after["EVT_ACCEPTED"])
        harness.expect(after[counter] == start[counter] + 1,
                       f"{label}: {counter} {start[counter]} -> {after[counter]}, expected one more")
        status = (await harness.read(R.PMC_GLB_INT_STATUS)).rdata
        harness.expect(status & bit, f"{label}: INT_STATUS 0x{status:X} without bit 0x{bit:X}")
        harness.expect(as_int(dut.irq_o) == 1, f"{label}: irq_o low with the bit enabled")
        if counter == "EVT_MALFORMED":
            harness.expect(after["EVT_ACCEPTED"] == start["EVT_ACCEPTED"] + 1,
                           f"{label}: the record after the malformed one was not accepted")
        else:
            harness.expect(after["EVT_ACCEPTED"] == start["EVT_ACCEPTED"],
                           f"{label}: a dropped record was accepted")
        await harness.write(R.PMC_GLB_INT_STATUS, MASK32)
        # the published power after the next pass uses the first record of each core
        await interval(step)
        step += 1
        await harness.env.cycles(50)
        await harness.check_registers(domains=[0])
        await harness.write(R.PMC_GLB_INT_STATUS, MASK32)

    # an interval left out by core 2 is a gap, and core 2 is stale with its energy held
    start = await harness.check_registers(domains=[0])
    await interval(step, skip=(2,))
    step += 1
    await interval(step)
    step += 1
    await harness.env.cycles(50)
    after = await harness.check_registers(domains=[0])
    harness.expect(after["EVT_GAP"] == start["EVT_GAP"] + 1, f"gap: EVT_GAP {start['EVT_GAP']} -> {after['EVT_GAP']}")
    status = (await harness.read(R.PMC_GLB_INT_STATUS)).rdata
    harness.expect(status & TLM_GAP and status & TLM_STALE, f"gap and stale: INT_STATUS 0x{status:X}")
    harness.expect(bool(harness.model.stale_boundaries), "the model saw no stale boundary")

    # with the enable clear the status still sets and irq_o stays low
    await harness.write(R.PMC_GLB_INT_STATUS, MASK32)
    await harness.write(R.PMC_GLB_INT_ENABLE, 0)
    number = await interval(step)
    telemetry.send_nowait(1, number, [5] * NUM_EVENTS)
    await telemetry.idle()
    await harness.env.cycles(6)
    status = (await harness.read(R.PMC_GLB_INT_STATUS)).rdata
    harness.expect(status & TLM_ERROR, f"duplicate with the enable clear: INT_STATUS 0x{status:X}")
    harness.expect(as_int(dut.irq_o) == 0, "irq_o high with INT_ENABLE clear")
    harness.finish()


# =============================================================================
# Reset while a coefficient commit is in flight
# =============================================================================


def drive_access(dut, address: int, write: bool, data: int, enable: int) -> None:
    dut.psel_i.value = 1
    dut.penable_i.value = enable
    dut.pwrite_i.value = int(write)
    dut.paddr_i.value = address
    dut.pwdata_i.value = data
    dut.pstrb_i.value = 0xF if write else 0


async def finish_access(harness: Harness, start: int, limit: int) -> tuple[int, int, int]:
    """Hold the access driven by hand until pready_o; returns completion cycle, PSLVERR and PRDATA."""
    dut = harness.dut
    if as_int(dut.penable_i) != 1:
        await RisingEdge(dut.clk_i)
        dut.penable_i.value = 1
    for _ in range(limit + 4):
        await FallingEdge(dut.clk_i)
        if harness.env.cycle >= start and as_int(dut.pready_o) == 1:
            result = (harness.now, as_int(dut.pslverr_o), as_int(dut.prdata_o))
            await RisingEdge(dut.clk_i)
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            dut.pwrite_i.value = 0
            return result
    raise AssertionError("access driven by hand never completed")


async def commit_state(harness: Harness, label: str) -> None:
    """Every commit, answer and valid register is back at its reset value."""
    for name, offset in (("COEF_COMMIT", R.PMC_GLB_COEF_COMMIT), ("COEF_DONE", R.PMC_GLB_COEF_DONE),
                         ("TABLE_VALID", R.PMC_GLB_TABLE_VALID)):
        value = (await harness.read(offset)).rdata
        harness.expect(value == 0, f"{label}: {name} 0x{value:X} after reset, expected 0")
    status = (await harness.read(R.PMC_GLB_INT_STATUS)).rdata
    harness.expect(not status & COEF_DONE, f"{label}: INT_STATUS 0x{status:X} has COEF_DONE after reset")


async def quiet_after_reset(harness: Harness, label: str, boundaries: int = 2) -> None:
    """COEF_DONE enabled: no answer of the cut commit reaches the registers or irq_o."""
    await harness.write(R.PMC_GLB_INT_ENABLE, COEF_DONE)
    for _ in range(boundaries):
        await strobe(harness)
    await harness.env.cycles(200)
    done = (await harness.read(R.PMC_GLB_COEF_DONE)).rdata
    harness.expect(done == 0, f"{label}: COEF_DONE 0x{done:X} without a commit after reset")
    harness.expect(as_int(harness.dut.irq_o) == 0, f"{label}: irq_o high without a commit after reset")
    await harness.write(R.PMC_GLB_INT_ENABLE, 0)


async def check_done_times(harness: Harness, boundary: int, clusters: int, label: str) -> None:
    """Poll COEF_DONE with the port free; a read of the value of cycle s shows every answer given before s."""
    answers = [copy_done_window(boundary, index)[0] for index in range(clusters)]
    await to_model_cycle(harness, answers[0] - 8)
    while True:
        completion = await harness.read(R.PMC_GLB_COEF_DONE)
        sample = completion.sample - harness.cycle0
        expected = sum(1 << index for index, answer in enumerate(answers) if answer < sample)
        if completion.rdata != expected:
            harness.fail(f"{label}: COEF_DONE 0x{completion.rdata:X} in cycle b+{sample - boundary}, expected "
                         f"0x{expected:X} from answers in b+{[a - boundary for a in answers]}")
            return
        if sample > answers[-1] + 2:
            LOG.info("%s: COEF_DONE polled up to b+%d, answers in b+%s", label, sample - boundary,
                     [a - boundary for a in answers])
            return


@cocotb.test()
async def cases_reset_in_coef_commit(dut):
    """Reset with a commit pending, and again during its copy; APB in cycle 0; the next commit and estimate."""
    harness = Harness(dut)
    harness.check_irq = False
    await harness.start()
    irq = harness.env.trace("irq_o")

    # reset with the commit pending, before its boundary
    for cluster in (0, 1):
        await harness.program_cluster(cluster, coefficient)
    await harness.write(R.PMC_GLB_INT_ENABLE, COEF_DONE)
    await harness.commit_coefficients([0, 1])
    pending = (await harness.read(R.PMC_GLB_COEF_COMMIT)).rdata
    harness.expect(pending == 0x3, f"COEF_COMMIT 0x{pending:X} before the boundary, expected 0x3")
    await harness.reset_assert()
    await harness.reset_release()
    drive_access(dut, R.PMC_GLB_COEF_COMMIT, False, 0, 0)
    completion = apb_timing.completion(0, R.PMC_GLB_COEF_COMMIT, write=False, error=False)
    completed, error, data = await finish_access(harness, harness.cycle0, completion.high + 2)
    harness.expect(completion.allows(completed) and (error, data) == (0, 0),
                   f"COEF_COMMIT read set up in cycle 0: completed in {completed}, PSLVERR {error}, data 0x{data:X}; "
                   f"expected cycle {completion}, no error, 0")
    await commit_state(harness, "pending commit")
    await quiet_after_reset(harness, "pending commit", boundaries=1)

    # a new commit, and a reset while the copy of the second cluster runs
    await short_intervals(harness)
    for cluster in (0, 1, 2):
        await harness.program_cluster(cluster, lambda a: coefficient(a + 7))
    await harness.write(R.PMC_GLB_INT_STATUS, MASK32)
    await harness.write(R.PMC_GLB_INT_ENABLE, COEF_DONE)
    written = await harness.commit_coefficients([0, 1, 2])
    boundary, _ = await strobe(harness)
    harness.expect(boundary >= harness.model_cycle(written) + 1, "commit written after the boundary it waited for")
    await check_done_times(harness, boundary, 1, "before the reset")
    await to_model_cycle(harness, boundary + COPY_FIRST_FREE + 20)
    first = harness.cycle0 + boundary + COPY_FIRST_FREE + 2
    harness.expect(irq.values.get(first - 1) == 0 and irq.values.get(first) == 1,
                   f"first done: irq_o {irq.values.get(first - 1)}, {irq.values.get(first)} in cycles "
                   f"b+{COPY_FIRST_FREE + 1}, b+{COPY_FIRST_FREE + 2}, expected 0, 1")
    await harness.reset_assert()
    word = 128 * 1 + 37
    value = 0xBEEF

    def leftover(cycle0: int) -> None:
        # setup phase in the last reset cycle, so PENABLE is already high in cycle 0
        drive_access(dut, R.PMC_COEF(word // 16, word % 16), True, value, 1)
    cycle0 = await harness.reset_release(leftover=leftover)
    # cycle 0 is the capture cycle of an access left over from reset
    completion = apb_timing.completion(0, R.PMC_COEF(word // 16, word % 16), write=True, error=False)
    completed, error, _ = await finish_access(harness, cycle0, completion.high + 2)
    harness.expect(error == 0 and completion.allows(completed),
                   f"coefficient write in cycle 0 completed in cycle {completed} with PSLVERR {error}, "
                   f"expected cycle {completion}")
    LOG.info("coefficient write left over from reset completed in cycle %d", completed)
    readback = (await harness.read(R.PMC_COEF(word // 16, word % 16))).rdata
    harness.expect(readback == value, f"COEF[{word // 16}][{word % 16}] 0x{readback:X} after the write in cycle 0")
    await commit_state(harness, "copy in flight")
    await quiet_after_reset(harness, "copy in flight")

    # every entry written again, commit, done timing with the port free, estimates
    await short_intervals(harness)
    for cluster in (0, 1):
        await harness.program_cluster(cluster, lambda a: coefficient(a + 3))
    await harness.configure(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    await harness.write(R.PMC_GLB_INT_STATUS, MASK32)
    await harness.write(R.PMC_GLB_INT_ENABLE, COEF_DONE)
    await harness.commit_coefficients([0, 1])
    boundary, _ = await strobe(harness)
    await check_done_times(harness, boundary, 2, "after the reset")
    first = harness.cycle0 + boundary + COPY_FIRST_FREE + 2
    harness.expect(irq.values.get(first - 1) == 0 and irq.values.get(first) == 1,
                   f"done after the reset: irq_o {irq.values.get(first - 1)}, {irq.values.get(first)} "
                   f"in b+{COPY_FIRST_FREE + 1}, b+{COPY_FIRST_FREE + 2}, expected 0, 1")
    valid = (await harness.read(R.PMC_GLB_TABLE_VALID)).rdata
    harness.expect(valid == 0x3 << R.PMC_VALID_COEF_LSB, f"TABLE_VALID 0x{valid:X}, expected clusters 0 and 1")

    # records of clusters 0, 1 and 2; cluster 2 was committed before the reset only, so it counts zero
    for step in range(4):
        _, number = await strobe(harness)
        for core in list(range(24)):
            harness.env.telemetry.send_nowait(core, number, deltas_for(core))
        await harness.env.telemetry.idle()
    await harness.env.cycles(60)
    values = await harness.check_registers(domains=[0, 1, 2])
    harness.expect(values["PWE_POWER_LO[2]"] == 0 and values["PWE_POWER_HI[2]"] == 0,
                   "cluster 2 estimates with coefficients committed before the reset")

    # the model's estimate agrees with the formula at the reset operating point
    coefficients = [coefficient(a + 3) for a in range(128)]
    total = sum(core_energy(coefficients[16 * k:16 * k + 16], deltas_for(k)) for k in range(8))
    power = domain_result(total, VSQ_UNKNOWN, SHORT, reciprocal(SHORT), 0).power
    seen = values["PWE_POWER_LO[0]"] | values["PWE_POWER_HI[0]"] << 32
    LOG.info("cluster 0 power 0x%X, cluster 1 power 0x%X", seen,
             values["PWE_POWER_LO[1]"] | values["PWE_POWER_HI[1]"] << 32)
    harness.expect(seen == power, f"cluster 0 power 0x{seen:X}, expected 0x{power:X} from the formula")
    harness.finish()


# =============================================================================
# Thermal period bench
# =============================================================================


THERMAL_LAG = 4
HOT_CHANGE = 1 << INT["HOT_CHANGE"]
SENSOR_ERROR = 1 << INT["SENSOR_ERROR"]
CRIT_TRIP = 1 << INT["CRIT_TRIP"]
THERMAL_EVENTS = HOT_CHANGE | SENSOR_ERROR | CRIT_TRIP


class PeriodTimer:
    """Thermal flag of each boundary from the decision-cycle rule of the interval timer."""

    def __init__(self) -> None:
        self.length = 1
        self.count = 0

    def boundary(self, wanted: int) -> bool:
        wanted = clamp(wanted, 1, 256)
        if wanted != self.length:
            self.length, self.count = wanted, 0
            return True
        if self.count == self.length - 1:
            self.count = 0
            return True
        self.count += 1
        return False


class ThermalPeriodBench:
    """ThermalModel one cycle behind the ports, fed with the thermal flag of the timer rule.

    Register reads of the thermal group and irq_o (with INT_ENABLE holding
    thermal bits only) are compared with the model.
    """

    def __init__(self, env: TopEnv) -> None:
        self.env = env
        self.dut = env.dut
        self.model = ThermalModel()
        self.timer = PeriodTimer()
        self.tick_timer = PeriodTimer()
        self.thermal_len: dict[int, int] = {}
        self.tick_len: dict[int, int] = {}
        self.tick = 1
        self.decision = (1, 1)
        self.flags: dict[int, tuple[bool, bool]] = {}
        self.samples: dict[int, tuple] = {}
        self.changes: dict[int, list] = {}
        self.clears: dict[int, int] = {}
        self.enables: dict[int, int] = {}
        self.reads: dict[int, list] = {}
        self.apb_seen = 0
        self.status = 0
        self.enable = 0
        self.expected_irq: dict[int, int] = {}
        self.hot_at: dict[int, int] = {}
        self.thermal_boundaries: list[int] = []
        self.boundaries: list[int] = []
        self.publications: list[int] = []
        self.failures: list[str] = []
        self.reads_checked = 0
        self.irq_checked = 0
        self.length = 1
        self.cycle0 = None
        self.next_cycle = None
        self.task = cocotb.start_soon(self._run())

    def fail(self, text: str) -> None:
        if len(self.failures) < 60:
            self.failures.append(text)
            LOG.error(text)

    async def _run(self) -> None:
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            release = self.env.clock_reset.release_cycle
            t = self.env.cycle
            if release is None or t < release:
                continue
            if self.cycle0 is None:
                self.cycle0 = release
                self.next_cycle = t
            self.samples[t] = (as_int(dut.ths_tvalid_i), as_int(dut.ths_tready_o), as_int(dut.ths_tdata_i),
                               as_int(dut.interval_strobe_o), as_int(dut.irq_o), as_int(dut.crit_trip_o))
            self._collect_apb()
            while self.next_cycle <= t - THERMAL_LAG:
                self._process(self.next_cycle)
                self.next_cycle += 1

    def _collect_apb(self) -> None:
        history = self.env.apb.history
        while self.apb_seen < len(history):
            done = history[self.apb_seen]
            self.apb_seen += 1
            if done.error or done.address < 0:
                continue
            address = done.address & ~0x3
            if done.write:
                if address == R.PMC_GLB_INT_STATUS:
                    self.clears[done.cycle] = self.clears.get(done.cycle, 0) | done.wdata
                elif address == R.PMC_GLB_INT_ENABLE:
                    self.enables[done.cycle] = done.wdata
                elif address == R.PMC_PWE_THERMAL:
                    self.thermal_len[done.cycle + 1] = clamp(done.wdata, 1, 256)
                elif address == R.PMC_PWE_TICK:
                    self.tick_len[done.cycle + 1] = clamp(done.wdata, 1, 256)
                elif address in THERMAL_SETTINGS:
                    self.changes.setdefault(done.cycle + 1, []).append((THERMAL_SETTINGS[address], done.wdata))
            elif address in THERMAL_READS or address == R.PMC_GLB_INT_STATUS:
                self.reads.setdefault(done.sample, []).append((address, done.rdata))

    def _process(self, u: int) -> None:
        valid, ready, data, strobe, irq, trip = self.samples.pop(u)
        m = self.model
        self.length = self.thermal_len.pop(u, self.length)
        for name, value in self.changes.pop(u, []):
            m.set_register(name, value)

        for address, rdata in self.reads.pop(u, []):
            if address == R.PMC_GLB_INT_STATUS:
                expected, mask = self.status, THERMAL_EVENTS
            else:
                expected, mask = m.read(THERMAL_READS[address]), MASK32
            self.reads_checked += 1
            if rdata < 0 or (rdata & mask) != (expected & mask):
                self.fail(f"cycle {u - self.cycle0}: {THERMAL_READS.get(address, 'INT_STATUS')} "
                          f"0x{rdata & MASK32:08X}, expected 0x{expected & mask:08X}")

        if trip != int(m.critical):
            self.fail(f"cycle {u - self.cycle0}: crit_trip_o {trip}, expected {int(m.critical)}")
        if u in self.expected_irq:
            expected = self.expected_irq.pop(u)
            self.irq_checked += 1
            if irq != expected:
                self.fail(f"cycle {u - self.cycle0}: irq_o {irq}, expected {expected}")

        record = data if valid == 1 and ready == 1 else None
        self.tick = self.tick_len.pop(u, self.tick)
        thermal = False
        if strobe == 1:
            # the decision cycle before the boundary sees the registers as written up to then
            b = u - self.cycle0
            thermal = self.timer.boundary(self.decision[0])
            tick = self.tick_timer.boundary(self.decision[1])
            self.boundaries.append(b)
            self.flags[b] = (tick, thermal)
            if thermal:
                self.thermal_boundaries.append(b)
        self.hot_at[u - self.cycle0] = m.published.hot_set
        events = ((HOT_CHANGE if m.hot_event else 0) | (SENSOR_ERROR if m.bad_index_event else 0)
                  | (CRIT_TRIP if m.critical_event else 0))
        if m.period:
            self.publications.append(u - self.cycle0)
        self.status = (self.status & ~self.clears.pop(u, 0)) | events
        self.enable = self.enables.pop(u, self.enable)
        self.expected_irq[u + 2] = int(bool(self.status & self.enable & THERMAL_EVENTS))
        m.step(record, thermal, False)
        self.decision = (self.length, self.tick)

    async def settle(self) -> None:
        for _ in range(THERMAL_LAG + 2):
            await FallingEdge(self.dut.clk_i)

    def finish(self) -> None:
        self.task.cancel()
        LOG.info("thermal bench: %d reads and %d irq cycles compared, boundaries %s, thermal %s, published %s",
                 self.reads_checked, self.irq_checked, self.boundaries[-12:], self.thermal_boundaries[-8:],
                 self.publications[-8:])
        assert not self.failures, f"{len(self.failures)} mismatches:\n" + "\n".join(self.failures)


THERMAL_SETTINGS = {R.PMC_TSN_HOT_SET: "TSN_HOT_SET", R.PMC_TSN_HOT_CLEAR: "TSN_HOT_CLEAR",
                    R.PMC_TSN_CRITICAL: "TSN_CRITICAL", R.PMC_TSN_SLOPE: "TSN_SLOPE"}
THERMAL_READS = {R.PMC_TSN_STATUS: "TSN_STATUS"}
THERMAL_READS.update({R.PMC_TSN_DOMAIN_TEMP(d): f"TSN_DOMAIN_TEMP[{d}]" for d in range(NUM_DOMAINS)})


# =============================================================================
# Thermal period H > 1
# =============================================================================


def celsius(value: float) -> int:
    return int(round(value * 8))


async def apb_write(env: TopEnv, offset: int, data: int) -> int:
    done = await env.apb.write(offset, data)
    assert not done.error, f"write 0x{offset:04X} ended with PSLVERR"
    return done.cycle


async def apb_read(env: TopEnv, offset: int) -> int:
    done = await env.apb.read(offset)
    assert not done.error, f"read 0x{offset:04X} ended with PSLVERR"
    return done.rdata


async def next_strobe(env: TopEnv) -> int:
    while True:
        await FallingEdge(env.dut.clk_i)
        if as_int(env.dut.interval_strobe_o) == 1:
            return env.cycle


async def poll_thermal(env: TopEnv, stop: list[bool]) -> None:
    """Back-to-back reads of the thermal results; a seen HOT_CHANGE is cleared."""
    while not stop[0]:
        await apb_read(env, R.PMC_TSN_DOMAIN_TEMP(0))
        await apb_read(env, R.PMC_TSN_DOMAIN_TEMP(1))
        await apb_read(env, R.PMC_TSN_STATUS)
        status = await apb_read(env, R.PMC_GLB_INT_STATUS)
        if status & HOT_CHANGE:
            await apb_write(env, R.PMC_GLB_INT_STATUS, HOT_CHANGE)


@cocotb.test()
async def cases_thermal_period(dut):
    """Thermal periods of 3, 2, 5 and 1 intervals at N = 256, with temperatures moving every interval."""
    env = TopEnv(dut, TopConfig(watchdog_cycles=60_000))
    bench = ThermalPeriodBench(env)
    await env.start()
    await apb_write(env, R.PMC_PWE_INTERVAL, SHORT)
    await apb_write(env, R.PMC_PWE_THERMAL, 3)
    await apb_write(env, R.PMC_GLB_INT_ENABLE, HOT_CHANGE)
    stop = [False]
    poller = cocotb.start_soon(poll_thermal(env, stop))

    # domain 0 crosses the hot thresholds, domain 1 moves every interval
    domain0 = [celsius(t) for t in (90, 101, 101, 97, 94, 102, 99, 93, 100, 96)]
    plan = [(None, 10), (2, 8), (5, 12), (5, 6), (1, 5), (4, 6)]
    interval = 0
    for length, count in plan:
        if length is not None:
            # the write lands inside an interval, so the restart falls on the next boundary
            await env.cycles(100)
            await apb_write(env, R.PMC_PWE_THERMAL, length)
        for _ in range(count):
            await next_strobe(env)
            for _ in range(8):
                env.thermal.send_nowait(0, domain0[interval % len(domain0)])
            env.thermal.send_nowait(16, celsius(40 + 3 * (interval % 9)))
            env.thermal.send_nowait(16 * 8 + 5, celsius(60 - interval % 5))
            interval += 1
            env.watchdog.kick()
    await next_strobe(env)
    await env.cycles(20)
    stop[0] = True
    await poller
    await bench.settle()

    # the run must hold thermal and plain boundaries, restarts and hot changes
    thermal = set(bench.thermal_boundaries)
    plain = [b for b in bench.boundaries if b not in thermal]
    gaps = sorted({(b - a) // SHORT for a, b in zip(bench.thermal_boundaries, bench.thermal_boundaries[1:])
                   if a > 400})
    LOG.info("thermal boundary spacings %s intervals, %d plain boundaries, publications %d",
             gaps, len(plain), len(bench.publications))
    problems = []
    if not {1, 2, 3, 5} <= set(gaps):
        problems.append(f"thermal boundary spacings {gaps}, expected 1, 2, 3 and 5 intervals")
    if len(bench.publications) != len(bench.thermal_boundaries):
        problems.append(f"{len(bench.publications)} publications for {len(bench.thermal_boundaries)} thermal boundaries")
    if not bench.irq_checked:
        problems.append("no irq cycle compared")
    bench.finish()
    env.finish()
    assert not problems, "; ".join(problems)


# =============================================================================
# Hot set latched by a budget pass
# =============================================================================


def pstate_rows() -> list[tuple[int, int]]:
    """Word 0 and word 1 of a monotonic 32-entry table, nominal power 4 W per entry."""
    rows = []
    for entry in range(32):
        vid = 20 + 4 * entry
        divider = 8 + 4 * entry
        volts = 0.45 + 0.005 * vid
        nominal = 0x200 * (entry + 1)
        vsq = int(round(volts * volts * 2**15))
        vinv = int(round(2**14 / volts))
        rows.append((nominal << 16 | divider << 8 | vid, vinv << 16 | vsq))
    return rows


async def wait_bits(env: TopEnv, offset: int, mask: int, limit: int, label: str) -> None:
    start = env.cycle
    while (await apb_read(env, offset)) & mask != mask:
        if env.cycle - start > limit:
            raise AssertionError(f"{label} not answered within {limit} cycles")
        await env.cycles(20)


def upcoming(bench: ThermalPeriodBench, count: int) -> list[tuple[int, bool, bool]]:
    """The next boundaries after the last one the bench has seen, with their tick and thermal flags."""
    tick = PeriodTimer()
    tick.length, tick.count = bench.tick_timer.length, bench.tick_timer.count
    thermal = PeriodTimer()
    thermal.length, thermal.count = bench.timer.length, bench.timer.count
    last = bench.boundaries[-1]
    result = []
    for index in range(1, count + 1):
        result.append((last + SHORT * index, tick.boundary(bench.tick), thermal.boundary(bench.length)))
    return result


@cocotb.test()
async def cases_hot_set_in_alert_pass(dut):
    """Alert passes that start before, at and after the hot set changes at a thermal boundary (T = 4, H = 3)."""
    env = TopEnv(dut, TopConfig(watchdog_cycles=60_000))
    bench = ThermalPeriodBench(env)
    await env.start()
    await apb_write(env, R.PMC_PWE_INTERVAL, SHORT)
    await apb_write(env, R.PMC_PWE_TICK, 4)
    await apb_write(env, R.PMC_PWE_THERMAL, 3)

    # P-state tables of domains 0 and 1, committed with ENABLE low
    rows = pstate_rows()
    for domain in (0, 1):
        for entry, (word0, word1) in enumerate(rows):
            await apb_write(env, R.PMC_PSTATE_W0(domain, entry), word0)
            await apb_write(env, R.PMC_PSTATE_W1(domain, entry), word1)
    await apb_write(env, R.PMC_GLB_PST_COMMIT, 0x3)
    await wait_bits(env, R.PMC_GLB_PST_DONE, 0x3, 5_000, "P-state commit")
    env.watchdog.kick()

    # budget table: two domains of weight one quarter, caps above the demand
    table = [BudgetEntry() for _ in range(NUM_DOMAINS)]
    for domain in (0, 1):
        table[domain] = BudgetEntry(weight=0x4000, cap=0x6000, floor=0)
        await apb_write(env, R.PMC_BUD_WEIGHT(domain), 0x4000)
        await apb_write(env, R.PMC_BUD_CAP(domain), 0x6000)
        await apb_write(env, R.PMC_SEQ_REQUEST(domain), 31)
    await apb_write(env, R.PMC_GLB_TBL_COMMIT, R.PMC_TBL_BUDGET)
    await wait_bits(env, R.PMC_GLB_TBL_DONE, R.PMC_TBL_BUDGET, 3_000, "budget commit")
    budget = 0x4000
    await apb_write(env, R.PMC_LIM_MAX_BUDGET, budget)
    await apb_write(env, R.PMC_LIM_ALERT_LEVEL, budget)
    await apb_write(env, R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    env.thermal.send_nowait(0, celsius(50))
    env.thermal.send_nowait(16, celsius(50))
    for _ in range(6):
        await next_strobe(env)
    env.watchdog.kick()

    demand = [rows[31][0] >> 16] * 2 + [0] * (NUM_DOMAINS - 2)
    hot_grants = water_fill(budget, table, demand, [True] + [False] * 8)
    cool_grants = water_fill(budget, table, demand, [False] * 9)
    assert hot_grants != cool_grants, "the hot share does not change the grants of this table"

    # pass start relative to the thermal boundary, and domain 0 temperature for that boundary
    cases = [(-20, 101), (5, 90), (6, 101), (6, 90), (0, 101), (99, 90)]
    problems = []
    for offset, temperature in cases:
        # the next thermal boundary, which must not be a tick and must leave time for the records
        while True:
            await bench.settle()
            boundary, tick = next((b, tick) for b, tick, thermal in upcoming(bench, 12) if thermal)
            if not tick and boundary + offset - 3 - (env.cycle - bench.cycle0) >= 40:
                break
            await env.clock_reset.to_cycle(bench.cycle0 + boundary + 10)
        # eight samples reach the filter at least 9 cycles before the boundary
        for _ in range(8):
            env.thermal.send_nowait(0, celsius(temperature))
        start = bench.cycle0 + boundary + offset
        await env.clock_reset.to_cycle(start - 3)
        await Timer(1000, unit="ps")
        dut.vr_alert_i.value = 1
        await env.clock_reset.to_cycle(start + PASS_PUBLISH + 4)
        dut.vr_alert_i.value = 0
        grants = [await apb_read(env, R.PMC_BUD_GRANT(d)) for d in (0, 1)]
        published = await apb_read(env, R.PMC_BUD_BUDGET)
        await bench.settle()
        if bench.flags.get(boundary) != (False, True):
            problems.append(f"boundary {boundary}: flags {bench.flags.get(boundary)}, expected a thermal boundary "
                            "without a tick")
            continue
        hot = bench.hot_at[boundary + offset]
        before, after = bench.hot_at[boundary + 5], bench.hot_at[boundary + 6]
        expected = water_fill(budget, table, demand, [bool(hot >> d & 1) for d in range(NUM_DOMAINS)])[:2]
        LOG.info("pass at b%+d: hot set 0x%X -> 0x%X at b+6, latched 0x%X, grants %s, expected %s",
                 offset, before, after, hot, [hex(g) for g in grants], [hex(g) for g in expected])
        if before == after:
            problems.append(f"pass at b{offset:+d}: the hot set did not change at boundary {boundary}")
        if grants != expected or published != budget:
            problems.append(f"pass at b{offset:+d}: BUD_GRANT {[hex(g) for g in grants]}, BUD_BUDGET 0x{published:X}; "
                            f"expected {[hex(g) for g in expected]} and 0x{budget:X} with the hot set 0x{hot:X} of "
                            "the start cycle")
        env.watchdog.kick()
    bench.finish()
    env.finish()
    assert not problems, "; ".join(problems)


# =============================================================================
# Table bus bounds under back-to-back accesses
# =============================================================================


# completion cycle minus the first access-phase cycle A, in which the table request is raised
COEF_READ_WAIT = 9
COEF_WRITE_WAIT = 15
PSTATE_WAIT_MIN = 4
PSTATE_WAIT_MAX = 75
DIRECT_WAIT = 2


class Burst:
    """Keeps the APB host queue filled, so every access starts in the cycle after the one before."""

    def __init__(self, env: TopEnv, next_access) -> None:
        self.env = env
        self.next_access = next_access
        self.issued: list[tuple[bool, int, int]] = []
        self.first = len(env.apb.history)
        self.stop = False

    async def run(self) -> None:
        host = self.env.apb.host
        while not self.stop:
            while host.count_tx < 3 and not self.stop:
                write, address, data = self.next_access()
                if write:
                    host.write_nowait(address, data & MASK32)
                else:
                    host.read_nowait(address)
                self.issued.append((write, address, data))
            await RisingEdge(self.env.dut.clk_i)
        await host.wait()
        await self.env.cycles(3)

    def completions(self):
        done = self.env.apb.history[self.first:]
        assert len(done) == len(self.issued), f"{len(self.issued)} accesses queued, {len(done)} completed"
        return list(zip(self.issued, done))

    def gaps(self) -> list[tuple[int, int, int]]:
        """Idle cycles between one completion and the next access phase, with both addresses."""
        done = self.env.apb.history[self.first:]
        # the queue drains after the stop, so the last accesses do not count
        done = done[:-4]
        return [(b.cycle - b.waits - a.cycle - 2, a.address, b.address) for a, b in zip(done, done[1:])]

    def largest_gap(self) -> int:
        return max((gap for gap, _, _ in self.gaps()), default=0)


@cocotb.test()
async def cases_copy_bound_under_table_traffic(dut):
    """Seven clusters committed under records and back-to-back table accesses: done and wait bounds."""
    harness = Harness(dut, watchdog=60_000)
    harness.check_irq = False
    await harness.start()
    env = harness.env
    for cluster in range(NUM_CLUSTERS):
        await harness.program_cluster(cluster, lambda a: coefficient(a + 11))
    await harness.configure(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    await short_intervals(harness)

    # every core reports in every interval, so records take two of any three port cycles
    stop = [False]

    async def records() -> None:
        step = 0
        while not stop[0]:
            _, number = await strobe(harness)
            for core in range(NUM_CORES):
                env.telemetry.send_nowait(core, number, deltas_for(core, step))
            step += 1
            harness.advance()
    traffic = cocotb.start_soon(records())
    await strobe(harness)
    await env.cycles(100)
    committed = list(range(7))
    written = await harness.commit_coefficients(committed)
    boundary, _ = await strobe(harness)

    # reads of every cluster, writes to the cluster left out, and COEF_DONE now and then
    shadow7 = {}
    counter = [0]

    def next_access():
        index = counter[0]
        counter[0] += 1
        if index % 7 == 6:
            return False, R.PMC_GLB_COEF_DONE, 0
        cluster = index % 8
        word = 128 * cluster + (index * 37) % 128
        if cluster == 7 and index % 2:
            value = (index * 40503) & 0xFFFF
            shadow7[word] = value
            return True, R.PMC_TBL_COEF_BASE + 4 * word, value
        return False, R.PMC_TBL_COEF_BASE + 4 * word, 0
    burst = Burst(env, next_access)
    burst_task = cocotb.start_soon(burst.run())
    last_bound = copy_done_window(boundary, len(committed) - 1)[1]
    while env.cycle - harness.cycle0 < last_bound + 40:
        await env.cycles(50)
        env.watchdog.kick()
    burst.stop = True
    await burst_task
    stop[0] = True
    traffic.cancel()

    # done bits: never before the free-port answer, always by the stated bound
    written_words: dict[int, int] = {}
    counts = {"read": 0, "write": 0, "done": 0}
    waits = {"read": 0, "write": 0}
    answers = {}
    for (write, address, data), done in burst.completions():
        if done.error:
            harness.fail(f"cycle {done.cycle - harness.cycle0}: access 0x{address:04X} ended with PSLVERR")
            continue
        if address == R.PMC_GLB_COEF_DONE:
            counts["done"] += 1
            sample = done.sample - harness.cycle0
            for index, cluster in enumerate(committed):
                earliest, latest = copy_done_window(boundary, index)
                bit = done.rdata >> cluster & 1
                if bit and cluster not in answers:
                    answers[cluster] = sample - boundary
                if sample <= earliest and bit:
                    harness.fail(f"COEF_DONE bit {cluster} set in b+{sample - boundary}, before the copy can end "
                                 f"(b+{earliest - boundary})")
                if sample > latest and not bit:
                    harness.fail(f"COEF_DONE bit {cluster} clear in b+{sample - boundary}, bound b+{latest - boundary}")
            continue
        word = (address - R.PMC_TBL_COEF_BASE) >> 2
        kind = "write" if write else "read"
        counts[kind] += 1
        waits[kind] = max(waits[kind], done.waits)
        limit = COEF_WRITE_WAIT if write else COEF_READ_WAIT
        if done.waits > limit:
            harness.fail(f"cycle {done.cycle - harness.cycle0}: COEF {kind} of word {word} took {done.waits} "
                         f"cycles from A, bound {limit}")
        if write:
            written_words[word] = data
        else:
            expected = written_words.get(word, coefficient(word + 11))
            if done.rdata != expected:
                harness.fail(f"cycle {done.cycle - harness.cycle0}: COEF word {word} read 0x{done.rdata:X}, "
                             f"expected 0x{expected:X}")
    LOG.info("burst: %s accesses, longest wait %s, largest idle gap %d, done seen in b+%s",
             counts, waits, burst.largest_gap(), [answers.get(c) for c in committed])
    harness.expect(burst.largest_gap() <= 1, f"table accesses were not back to back (gap {burst.largest_gap()})")
    harness.expect(counts["read"] > 100 and counts["write"] > 20, f"too few table accesses in the burst {counts}")
    harness.expect(all(c in answers for c in committed), f"done answers seen for clusters {sorted(answers)}")
    harness.expect(harness.model_cycle(written) < boundary, "commit written after its boundary")
    await env.cycles(SHORT + 60)
    await harness.check_registers(domains=range(NUM_DOMAINS))
    harness.finish()


async def program_pstates(env: TopEnv, domains) -> dict[int, int]:
    words = {}
    for domain in domains:
        for entry, (word0, word1) in enumerate(pstate_rows()):
            for offset, word in ((R.PMC_PSTATE_W0(domain, entry), word0), (R.PMC_PSTATE_W1(domain, entry), word1)):
                await apb_write(env, offset, word)
                words[offset] = word
        env.watchdog.kick()
    return words


@cocotb.test()
async def cases_table_bus_bounds(dut):
    """Back-to-back accesses to all four table units while nine P-state commits check and copy."""
    env = TopEnv(dut, TopConfig(watchdog_cycles=60_000))
    await env.start()
    pstate = await program_pstates(env, range(NUM_DOMAINS))
    await apb_write(env, R.PMC_GLB_PST_COMMIT, (1 << NUM_DOMAINS) - 1)

    expected = dict(pstate)
    counter = [0]

    def next_access():
        index = counter[0]
        counter[0] += 1
        kind = index % 6
        if kind in (0, 3):
            domain, entry, word = (index // 6) % NUM_DOMAINS, (index * 7) % 32, index % 2
            return False, R.PMC_PSTATE_W0(domain, entry) + 4 * word, 0
        if kind == 1:
            sensor = (index * 5) % 144
            return index % 4 == 1, R.PMC_SENSOR_CAL(sensor), (index & 0x7FF) << 16 | 0x1000 | (index & 0xFF)
        if kind == 2:
            monitor = (index * 3) % 128
            return index % 4 == 2, R.PMC_MON_OFFSET(monitor), index & 0x7F
        if kind == 4:
            return False, R.PMC_TBL_COEF_BASE + 4 * ((index * 13) % 1024), 0
        return False, R.PMC_GLB_PST_DONE, 0
    burst = Burst(env, next_access)
    task = cocotb.start_soon(burst.run())
    start = env.cycle
    while env.cycle - start < 3_000:
        await env.cycles(50)
        done = [c for (w, a, _), c in zip(burst.issued, env.apb.history[burst.first:]) if a == R.PMC_GLB_PST_DONE]
        if done and done[-1].rdata == (1 << NUM_DOMAINS) - 1 and env.cycle - start > 1_500:
            break
    burst.stop = True
    await task

    problems = []
    largest = {}
    for (write, address, data), done in burst.completions():
        if done.error:
            problems.append(f"access 0x{address:04X} ended with PSLVERR")
            continue
        if address >= R.PMC_TBL_PSTATE_BASE:
            kind, low, high = "P-state", PSTATE_WAIT_MIN, PSTATE_WAIT_MAX
            if done.rdata != expected[address]:
                problems.append(f"P-state word 0x{address:04X} read 0x{done.rdata:08X}, expected 0x{expected[address]:08X}")
        elif address >= R.PMC_TBL_COEF_BASE:
            kind, low, high = "coefficient", 1, COEF_READ_WAIT
        elif address >= R.PMC_TBL_SENSOR_CAL_BASE:
            kind, low, high = "sensor calibration", DIRECT_WAIT, DIRECT_WAIT
            if write:
                expected[address] = data & 0x0FFF_FFFF
            elif done.rdata != expected.get(address, R.PMC_SENSOR_CAL_RESET):
                problems.append(f"SENSOR_CAL 0x{address:04X} read 0x{done.rdata:08X}")
        elif address >= R.PMC_TBL_MON_OFFSET_BASE:
            kind, low, high = "monitor offset", DIRECT_WAIT, DIRECT_WAIT
            if write:
                expected[address] = data & 0xFF
            elif done.rdata != expected.get(address, 0):
                problems.append(f"MON_OFFSET 0x{address:04X} read 0x{done.rdata:08X}")
        else:
            continue
        largest[kind] = max(largest.get(kind, 0), done.waits)
        if not low <= done.waits <= high:
            problems.append(f"{kind} {'write' if write else 'read'} at 0x{address:04X} took {done.waits} cycles "
                            f"from A, expected {low} to {high}")
    final = await apb_read(env, R.PMC_GLB_PST_DONE)
    LOG.info("table bus: %d accesses, longest waits %s, largest idle gap %d, PST_DONE 0x%X",
             len(burst.issued), largest, burst.largest_gap(), final)
    if final != (1 << NUM_DOMAINS) - 1:
        problems.append(f"PST_DONE 0x{final:X} after the burst")
    if largest.get("P-state", 0) <= PSTATE_WAIT_MIN:
        problems.append("no P-state access waited behind a check or a copy")
    if burst.largest_gap() > 1:
        problems.append(f"accesses were not back to back {[g for g in burst.gaps() if g[0] > 1]}")
    env.finish()
    assert not problems, "; ".join(problems[:30])


# =============================================================================
# Errors table, acknowledges and refused commits
# =============================================================================


VR_BAD_ACK = 1 << INT["VR_BAD_ACK"]
TBL_REFUSED = 1 << INT["TBL_REFUSED"]
PST_REFUSED = 1 << INT["PST_REFUSED"]
STATE_RESET = 0x9600_0000


def rise_after(trace, start: int) -> int | None:
    for cycle in sorted(trace.values):
        if cycle > start and trace.values[cycle] == 1 and trace.values.get(cycle - 1) == 0:
            return cycle
    return None


@cocotb.test()
async def cases_errors_bad_ack(dut):
    """Acknowledges with no request: counted one by one, VR_BAD_ACK and irq_o, no effect; a clear meets a drop."""
    env = TopEnv(dut, TopConfig(watchdog_cycles=40_000))
    await env.start()
    irq = env.trace("irq_o")
    await apb_write(env, R.PMC_GLB_INT_ENABLE, VR_BAD_ACK)
    problems = []

    cases = [
        ("regulator, rail without a request", [("vr", 3, 0)]),
        ("regulator, rail 12", [("vr", 12, 5)]),
        ("divider, no request", [("div", 4, 9)]),
        ("divider on three domains and the regulator in one cycle", [("div", 0, 1), ("div", 1, 2), ("div", 8, 3),
                                                                      ("vr", 2, 1)]),
    ]
    for label, acks in cases:
        before = await apb_read(env, R.PMC_SEQ_BAD_ACK)
        await apb_write(env, R.PMC_GLB_INT_STATUS, MASK32)
        await env.cycles(4)
        marks = (len(env.regulator.acks), len(env.clock_generator.acks))
        for kind, index, value in acks:
            (env.regulator if kind == "vr" else env.clock_generator).inject_ack(index, value)
        await env.cycles(12)
        stamps = [c for c, _, _ in env.regulator.acks[marks[0]:]] + [c for c, _, _ in env.clock_generator.acks[marks[1]:]]
        after = await apb_read(env, R.PMC_SEQ_BAD_ACK)
        status = await apb_read(env, R.PMC_GLB_INT_STATUS)
        rise = rise_after(irq, min(stamps) - 1) if stamps else None
        LOG.info("%s: acknowledges in cycles %s, SEQ_BAD_ACK %d -> %d, irq_o rose in %s", label, stamps, before,
                 after, rise)
        if len(set(stamps)) != 1:
            problems.append(f"{label}: acknowledges driven in cycles {stamps}, expected one cycle")
            continue
        if after != before + len(acks):
            problems.append(f"{label}: SEQ_BAD_ACK {before} -> {after}, expected {len(acks)} more")
        if not status & VR_BAD_ACK:
            problems.append(f"{label}: INT_STATUS 0x{status:X} without VR_BAD_ACK")
        if rise != stamps[0] + 3:
            problems.append(f"{label}: irq_o rose in cycle {rise}, acknowledge in {stamps[0]}, expected {stamps[0] + 3}")
    for domain in range(NUM_DOMAINS):
        state = await apb_read(env, R.PMC_SEQ_STATE(domain))
        if state != STATE_RESET:
            problems.append(f"SEQ_STATE[{domain}] 0x{state:08X} after dropped acknowledges, expected 0x{STATE_RESET:08X}")
    error = await apb_read(env, R.PMC_SEQ_ERROR)
    if error:
        problems.append(f"SEQ_ERROR 0x{error:X} after dropped acknowledges")

    # SEQ_CLEAR in the cycle of a drop leaves the count at that drop
    await apb_idle_for(env)
    setup = env.cycle + 2
    drive_at = setup + 1
    await env.clock_reset.to_cycle(setup)
    drive_access(dut, R.PMC_SEQ_CLEAR, True, 1, 0)
    await env.clock_reset.to_cycle(drive_at - 1)
    await Timer(1, unit="ps")
    mark = len(env.regulator.acks)
    env.regulator.inject_ack(5, 7)
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    completion = apb_timing.completion(setup, R.PMC_SEQ_CLEAR, write=True, error=False)
    completed = None
    while completed is None and env.cycle <= completion.high:
        await FallingEdge(dut.clk_i)
        if as_int(dut.pready_o) == 1:
            completed = env.cycle
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    await env.cycles(4)
    if completed is None or not completion.allows(completed):
        problems.append(f"SEQ_CLEAR set up in cycle {setup} completed in {completed}, expected {completion}")
    stamp = env.regulator.acks[mark][0] if len(env.regulator.acks) > mark else None
    count = await apb_read(env, R.PMC_SEQ_BAD_ACK)
    LOG.info("SEQ_CLEAR completed in cycle %s with a drop in %s: SEQ_BAD_ACK %d", completed, stamp, count)
    if completed is None or stamp != completed:
        problems.append(f"SEQ_CLEAR completed in {completed}, the acknowledge came in {stamp}; they should meet")
    elif count != 1:
        problems.append(f"SEQ_CLEAR with a drop in the same cycle: SEQ_BAD_ACK {count}, expected 1")
    env.finish()
    assert not problems, "; ".join(problems)


async def apb_idle_for(env: TopEnv) -> None:
    await env.apb.idle()
    await env.cycles(2)


async def commit_and_watch(env: TopEnv, irq, commit: int, bit: int, answer_register: int, limit: int) -> tuple:
    """Commit, wait for the answer register bit; returns the answer register and the irq_o rise."""
    written = await apb_write(env, commit, bit)
    start = env.cycle
    while not (await apb_read(env, answer_register)) & bit:
        if env.cycle - start > limit:
            return None, None, written
        await env.cycles(10)
    return await apb_read(env, answer_register), rise_after(irq, written), written


@cocotb.test()
async def cases_errors_commit_refusals(dut):
    """Budget commits refused for a floor above its cap and for floors summing above 0xFFFF, a P-state commit
    refused for a VID above 150: status, interrupt, old table kept, shadow writable again."""
    env = TopEnv(dut, TopConfig(watchdog_cycles=40_000))
    await env.start()
    irq = env.trace("irq_o")
    strobes = env.trace("interval_strobe_o")
    await apb_write(env, R.PMC_PWE_INTERVAL, SHORT)
    problems = []

    # a valid budget table first
    for domain in range(NUM_DOMAINS):
        await apb_write(env, R.PMC_BUD_WEIGHT(domain), 0x1000)
        await apb_write(env, R.PMC_BUD_CAP(domain), 0x400)
        await apb_write(env, R.PMC_BUD_FLOOR(domain), 0x40)
    await apb_write(env, R.PMC_GLB_TBL_COMMIT, R.PMC_TBL_BUDGET)
    await wait_bits(env, R.PMC_GLB_TBL_DONE, R.PMC_TBL_BUDGET, 3_000, "budget commit")
    floor_sum = await apb_read(env, R.PMC_BUD_FLOOR_SUM)
    if floor_sum != 9 * 0x40:
        problems.append(f"BUD_FLOOR_SUM 0x{floor_sum:X} after the first commit, expected 0x{9 * 0x40:X}")

    await apb_write(env, R.PMC_GLB_INT_ENABLE, TBL_REFUSED)
    for label, floors, caps in (("floor above its cap", {3: 0x100}, {3: 0xC0}),
                                ("floors summing above 0xFFFF", {d: 0x2000 for d in range(NUM_DOMAINS)},
                                 {d: 0x2000 for d in range(NUM_DOMAINS)})):
        for domain, value in caps.items():
            await apb_write(env, R.PMC_BUD_CAP(domain), value)
        for domain, value in floors.items():
            await apb_write(env, R.PMC_BUD_FLOOR(domain), value)
        await apb_write(env, R.PMC_GLB_INT_STATUS, MASK32)
        await apb_write(env, R.PMC_GLB_TBL_REFUSED, MASK32)
        await apb_write(env, R.PMC_GLB_TBL_DONE, MASK32)
        refused, rise, written = await commit_and_watch(env, irq, R.PMC_GLB_TBL_COMMIT, R.PMC_TBL_BUDGET,
                                                        R.PMC_GLB_TBL_REFUSED, 3_000)
        boundary = strobes.first(1, written + 1)
        done = await apb_read(env, R.PMC_GLB_TBL_DONE)
        pending = await apb_read(env, R.PMC_GLB_TBL_COMMIT)
        status = await apb_read(env, R.PMC_GLB_INT_STATUS)
        kept = await apb_read(env, R.PMC_BUD_FLOOR_SUM)
        valid = await apb_read(env, R.PMC_GLB_TABLE_VALID)
        LOG.info("%s: TBL_REFUSED %s, boundary %s, irq_o rose in %s, BUD_FLOOR_SUM 0x%X", label, refused, boundary,
                 rise, kept)
        if refused is None:
            problems.append(f"{label}: no refused answer")
            continue
        if boundary is None or rise != boundary + 3:
            problems.append(f"{label}: irq_o rose in {rise}, answer expected in b+1 of the boundary {boundary}, "
                            "irq_o in b+3")
        if not status & TBL_REFUSED or pending & R.PMC_TBL_BUDGET or done:
            problems.append(f"{label}: INT_STATUS 0x{status:X}, TBL_COMMIT 0x{pending:X}, TBL_DONE 0x{done:X}")
        if kept != floor_sum or not valid & R.PMC_VALID_BUDGET:
            problems.append(f"{label}: BUD_FLOOR_SUM 0x{kept:X}, TABLE_VALID 0x{valid:X}, the old table must stay")
        # the shadow is open again
        done_write = await env.apb.write(R.PMC_BUD_FLOOR(3), 0x40)
        if done_write.error:
            problems.append(f"{label}: shadow write refused after the refused commit")
        for domain in range(NUM_DOMAINS):
            await apb_write(env, R.PMC_BUD_CAP(domain), 0x400)
            await apb_write(env, R.PMC_BUD_FLOOR(domain), 0x40)

    # a P-state table with a VID above 150 in its last entry
    await apb_write(env, R.PMC_GLB_INT_ENABLE, PST_REFUSED)
    await apb_write(env, R.PMC_GLB_INT_STATUS, MASK32)
    rows = pstate_rows()
    for entry, (word0, word1) in enumerate(rows):
        if entry == 31:
            word0 = (word0 & ~0xFF) | 151
        await apb_write(env, R.PMC_PSTATE_W0(2, entry), word0)
        await apb_write(env, R.PMC_PSTATE_W1(2, entry), word1)
    refused, rise, written = await commit_and_watch(env, irq, R.PMC_GLB_PST_COMMIT, 1 << 2, R.PMC_GLB_PST_REFUSED, 2_000)
    done = await apb_read(env, R.PMC_GLB_PST_DONE)
    valid = await apb_read(env, R.PMC_GLB_TABLE_VALID)
    status = await apb_read(env, R.PMC_GLB_INT_STATUS)
    LOG.info("P-state VID 151: PST_REFUSED %s, irq_o rose in %s (commit written in %d)", refused, rise, written)
    if refused != 1 << 2 or done or valid & (1 << (R.PMC_VALID_PST_LSB + 2)) or not status & PST_REFUSED:
        problems.append(f"P-state VID 151: PST_REFUSED {refused}, PST_DONE 0x{done:X}, TABLE_VALID 0x{valid:X}, "
                        f"INT_STATUS 0x{status:X}")
    if rise is None:
        problems.append("P-state VID 151: irq_o did not rise with PST_REFUSED enabled")
    fixed = await env.apb.write(R.PMC_PSTATE_W0(2, 31), rows[31][0])
    if fixed.error:
        problems.append("P-state shadow write refused after the refused commit")
    await apb_write(env, R.PMC_GLB_PST_COMMIT, 1 << 2)
    await wait_bits(env, R.PMC_GLB_PST_DONE, 1 << 2, 2_000, "P-state commit of the corrected table")
    env.finish()
    assert not problems, "; ".join(problems)


# =============================================================================
# Errors table, timeouts at the ports
# =============================================================================


VR_TIMEOUT = 1 << INT["VR_TIMEOUT"]
DIV_TIMEOUT = 1 << INT["DIV_TIMEOUT"]
TIMEOUT = 100
ERROR_ACK = R.PMC_SEQ_ERR_ACK_LSB
ERROR_READY = R.PMC_SEQ_ERR_READY_LSB
ERROR_DIV = R.PMC_SEQ_ERR_DIV_LSB


async def wait_until(env: TopEnv, condition, limit: int, label: str) -> int:
    for _ in range(limit):
        if condition():
            return env.cycle
        await RisingEdge(env.dut.clk_i)
    raise AssertionError(f"{label} did not happen within {limit} cycles")


async def commit_domain(env: TopEnv, domain: int) -> None:
    for entry, (word0, word1) in enumerate(pstate_rows()):
        await apb_write(env, R.PMC_PSTATE_W0(domain, entry), word0)
        await apb_write(env, R.PMC_PSTATE_W1(domain, entry), word1)
    await apb_write(env, R.PMC_GLB_PST_COMMIT, 1 << domain)
    await wait_bits(env, R.PMC_GLB_PST_DONE, 1 << domain, 5_000, f"P-state commit of domain {domain}")
    env.watchdog.kick()


@cocotb.test()
async def cases_errors_timeouts(dut):
    """Divider, acknowledge and ready timeouts: SEQ_ERROR, interrupt and irq_o timing, and the stated actions."""
    env = TopEnv(dut, TopConfig(watchdog_cycles=40_000))
    await env.start()
    irq = env.trace("irq_o")
    valid = env.trace("vr_req_valid_o")
    skip = env.trace("skip_ratio_o")
    problems = []
    await apb_write(env, R.PMC_PWE_INTERVAL, SHORT)
    for offset in (R.PMC_SEQ_ACK_TIMEOUT, R.PMC_SEQ_READY_TIMEOUT, R.PMC_SEQ_DIV_TIMEOUT):
        await apb_write(env, offset, TIMEOUT)
    fallback = await apb_read(env, R.PMC_DRP_FALLBACK)

    # divider timeout of domain 0, on the first move of its unknown point
    env.clock_generator.withhold.add(0)
    await apb_write(env, R.PMC_GLB_INT_ENABLE, DIV_TIMEOUT)
    await commit_domain(env, 0)
    await apb_write(env, R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    requests = env.clock_generator.requests
    await wait_until(env, lambda: any(d == 0 for _, d, _ in requests), 3_000, "divider request of domain 0")
    request = next(c for c, d, _ in requests if d == 0)
    await env.clock_reset.to_cycle(request + TIMEOUT + 10)
    rise = rise_after(irq, request)
    error = await apb_read(env, R.PMC_SEQ_ERROR)
    status = await apb_read(env, R.PMC_GLB_INT_STATUS)
    ratio = skip.values[env.cycle - 1] & 0xF
    LOG.info("divider timeout: request in %d, irq_o rose in %s, SEQ_ERROR 0x%X, skip ratio %d", request, rise, error,
             ratio)
    if rise != request + TIMEOUT + 3:
        problems.append(f"divider timeout: irq_o rose in {rise}, request in {request}, expected {request + TIMEOUT + 3}")
    if error != 1 << ERROR_DIV or not status & DIV_TIMEOUT:
        problems.append(f"divider timeout: SEQ_ERROR 0x{error:X}, INT_STATUS 0x{status:X}")
    if ratio != fallback:
        problems.append(f"divider timeout: skip_ratio_o[0] {ratio}, expected the fallback {fallback}")
    retries = [c for c, d, _ in requests if d == 0 and c > request + TIMEOUT]
    if retries:
        problems.append(f"divider timeout: domain 0 divider requested again in {retries} with the error set")

    # the clear ends the fallback, and with the acknowledge still missing the divider is retried
    count = len(requests)
    cleared = await apb_write(env, R.PMC_SEQ_ERROR, 1 << ERROR_DIV)
    await apb_write(env, R.PMC_GLB_INT_STATUS, MASK32)
    await env.cycles(20)
    if skip.values[env.cycle - 1] & 0xF:
        problems.append(f"skip_ratio_o[0] {skip.values[env.cycle - 1] & 0xF} after the divider error cleared")
    retry = [c for c, d, _ in requests[count:] if d == 0]
    LOG.info("divider error cleared in %d, retries in %s", cleared, retry)
    if not retry:
        problems.append(f"divider timeout: no retry within 20 cycles of the clear in {cleared}")
    env.clock_generator.withhold.clear()
    await env.cycles(20)
    bad = await apb_read(env, R.PMC_SEQ_BAD_ACK)
    if bad:
        problems.append(f"divider timeout: SEQ_BAD_ACK {bad} after the acknowledge of the retry")

    # acknowledge timeout of domain 1
    env.regulator.withhold_ack.add(1)
    await apb_write(env, R.PMC_GLB_INT_ENABLE, VR_TIMEOUT)
    await commit_domain(env, 1)
    rail = env.regulator.rails[1]
    await wait_until(env, lambda: rail.requests, 5_000, "rail 1 request")
    accepted, vid, tag = rail.requests[0]
    await env.clock_reset.to_cycle(accepted + TIMEOUT + 10)
    rise = rise_after(irq, accepted)
    error = await apb_read(env, R.PMC_SEQ_ERROR)
    state = await apb_read(env, R.PMC_SEQ_STATE(1))
    low, high = state >> 16 & 0xFF, state >> 24 & 0xFF
    LOG.info("acknowledge timeout: VID %d accepted in %d, irq_o rose in %s, SEQ_ERROR 0x%X, range %d to %d",
             vid, accepted, rise, error, low, high)
    if rise != accepted + TIMEOUT + 3:
        problems.append(f"acknowledge timeout: irq_o rose in {rise}, accepted in {accepted}, "
                        f"expected {accepted + TIMEOUT + 3}")
    if error != 1 << (ERROR_ACK + 1):
        problems.append(f"acknowledge timeout: SEQ_ERROR 0x{error:X}, expected bit {ERROR_ACK + 1}")
    if not low <= vid <= high:
        problems.append(f"acknowledge timeout: range {low} to {high} lost the VID {vid} of the request")
    await env.cycles(300)
    if len(rail.requests) != 1:
        problems.append(f"acknowledge timeout: rail 1 requested again with the error set {rail.requests[1:]}")
    # with the acknowledge still missing, the clear raises a new request with the next tag
    cleared = await apb_write(env, R.PMC_SEQ_ERROR, 1 << (ERROR_ACK + 1))
    await wait_until(env, lambda: len(rail.requests) > 1, 1_000, "rail 1 request after the clear")
    LOG.info("acknowledge error cleared in %d, new request %s", cleared, rail.requests[1])
    if rail.requests[1][2] != (tag + 1) % 16 or rail.requests[1][1] != vid:
        problems.append(f"acknowledge timeout: new request {rail.requests[1]}, expected VID {vid} tag {(tag + 1) % 16}")
    env.regulator.withhold_ack.clear()

    # ready timeout of domain 2; the request stays on the channel
    await apb_write(env, R.PMC_GLB_INT_STATUS, MASK32)
    await wait_until(env, lambda: not env.regulator.active_rails(), 2_000, "regulator idle")
    env.regulator.hold_ready = True
    rail = env.regulator.rails[2]
    await commit_domain(env, 2)
    first = await wait_until(env, lambda: as_int(dut.vr_req_valid_o) == 1 and as_int(dut.vr_req_rail_o) == 2,
                             5_000, "rail 2 request on the channel")
    await env.clock_reset.to_cycle(first + TIMEOUT + 10)
    rise = rise_after(irq, first)
    error = await apb_read(env, R.PMC_SEQ_ERROR)
    held = all(valid.values.get(c) == 1 for c in range(first, env.cycle - 1))
    LOG.info("ready timeout: request on the channel from %d, irq_o rose in %s, SEQ_ERROR 0x%X", first, rise, error)
    if rise is None or not first + TIMEOUT - 1 <= rise <= first + TIMEOUT + 2:
        problems.append(f"ready timeout: irq_o rose in {rise}, request valid from {first}, T {TIMEOUT}")
    if error != 1 << (ERROR_READY + 2):
        problems.append(f"ready timeout: SEQ_ERROR 0x{error:X}, expected bit {ERROR_READY + 2}")
    if not held:
        problems.append("ready timeout: the request left the channel before acceptance")
    env.regulator.hold_ready = False
    await wait_until(env, lambda: rail.requests, 200, "rail 2 acceptance after ready returns")
    await apb_write(env, R.PMC_SEQ_ERROR, 1 << (ERROR_READY + 2))
    await env.cycles(200)
    error = await apb_read(env, R.PMC_SEQ_ERROR)
    if error:
        problems.append(f"SEQ_ERROR 0x{error:X} after every clear")
    env.finish()
    assert not problems, "; ".join(problems)


PST_FAILED = 1 << INT["PST_FAILED"]
STATE_KNOWN = R.PMC_SEQ_STATE_KNOWN
STATE_BUSY = R.PMC_SEQ_STATE_BUSY


@cocotb.test()
async def cases_errors_commit_failed(dut):
    """A P-state commit whose rail raise times out fails: status, interrupt, old table in force, shadow open."""
    env = TopEnv(dut, TopConfig(watchdog_cycles=40_000))
    await env.start()
    irq = env.trace("irq_o")
    problems = []
    await apb_write(env, R.PMC_PWE_INTERVAL, SHORT)
    await apb_write(env, R.PMC_SEQ_ACK_TIMEOUT, TIMEOUT)
    await commit_domain(env, 0)
    await apb_write(env, R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)

    # the first tick selects entry 0 and the point becomes known there
    start = env.cycle
    while True:
        state = await apb_read(env, R.PMC_SEQ_STATE(0))
        if state & STATE_KNOWN and not state & STATE_BUSY:
            break
        if env.cycle - start > 6_000:
            raise AssertionError(f"domain 0 never settled, SEQ_STATE 0x{state:08X}")
        await env.cycles(20)
    old_vid = pstate_rows()[0][0] & 0xFF

    # every VID three codes higher, so the commit must raise the rail before its flip
    env.regulator.withhold_ack.add(0)
    rail = env.regulator.rails[0]
    mark = len(rail.requests)
    for entry, (word0, word1) in enumerate(pstate_rows()):
        await apb_write(env, R.PMC_PSTATE_W0(0, entry), word0 + 3)
    for offset in (R.PMC_GLB_INT_STATUS, R.PMC_GLB_PST_DONE, R.PMC_GLB_PST_FAILED):
        await apb_write(env, offset, MASK32)
    await apb_write(env, R.PMC_GLB_INT_ENABLE, PST_FAILED)
    failed, rise, written = await commit_and_watch(env, irq, R.PMC_GLB_PST_COMMIT, 1, R.PMC_GLB_PST_FAILED, 3_000)
    accepted = rail.requests[mark][0] if len(rail.requests) > mark else None
    done = await apb_read(env, R.PMC_GLB_PST_DONE)
    status = await apb_read(env, R.PMC_GLB_INT_STATUS)
    valid = await apb_read(env, R.PMC_GLB_TABLE_VALID)
    error = await apb_read(env, R.PMC_SEQ_ERROR)
    LOG.info("failed commit: written in %d, rail raise accepted in %s, PST_FAILED %s, irq_o rose in %s", written,
             accepted, failed, rise)
    if failed != 1 or done or not status & PST_FAILED:
        problems.append(f"PST_FAILED {failed}, PST_DONE 0x{done:X}, INT_STATUS 0x{status:X}")
    if accepted is None or rise is None or rise < accepted + TIMEOUT + 3:
        problems.append(f"irq_o rose in {rise}, the raise accepted in {accepted} times out in {TIMEOUT} cycles")
    if not valid & 1 or error != 1 << ERROR_ACK:
        problems.append(f"TABLE_VALID 0x{valid:X}, SEQ_ERROR 0x{error:X} after the failed commit")
    reopened = await env.apb.write(R.PMC_PSTATE_W0(0, 0), pstate_rows()[0][0])
    if reopened.error:
        problems.append("shadow write refused after the failed commit")

    # after the clear the domain goes back to the old table's entry 0
    env.regulator.withhold_ack.clear()
    await apb_write(env, R.PMC_SEQ_ERROR, MASK32)
    start = env.cycle
    while True:
        state = await apb_read(env, R.PMC_SEQ_STATE(0))
        if not state & STATE_BUSY and state >> 16 & 0xFF == state >> 24 & 0xFF:
            break
        if env.cycle - start > 3_000:
            break
        await env.cycles(20)
    LOG.info("after the clear: SEQ_STATE 0x%08X", state)
    if state >> 16 & 0xFF != old_vid or state >> 24 & 0xFF != old_vid:
        problems.append(f"SEQ_STATE 0x{state:08X} after the clear, expected the old table's VID {old_vid}")
    env.finish()
    assert not problems, "; ".join(problems)
