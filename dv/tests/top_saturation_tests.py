# =============================================================================
# top_saturation_tests.py : saturating counters at their maximum on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap as R  # noqa: E402
from env import TopConfig, TopEnv, as_int, pack_record  # noqa: E402
from pmc_model import INT  # noqa: E402

LOG = logging.getLogger("cocotb.top_saturation")
LOG.setLevel(logging.INFO)

MASK32 = 0xFFFF_FFFF
COUNT_MAX = 0xFFFF_FFFF
LEAD = 3                          # counts below the maximum after the preload
BEYOND = 4                        # events once the maximum is reached
SETTLE = 10                       # cycles from an event to the register read
DOMAINS = R.NUM_DOMAINS
FIRST_BAD_SENSOR = 144
LATE_DISTANCE = 128
DELTAS = [0x123] * 16

TLM_ERROR = 1 << INT["TLM_ERROR"]
TLM_GAP = 1 << INT["TLM_GAP"]
SENSOR_ERROR = 1 << INT["SENSOR_ERROR"]
VR_BAD_ACK = 1 << INT["VR_BAD_ACK"]

# cycles from the port cycle of an event to the rise of irq_o
TELEMETRY_IRQ = 3
SENSOR_IRQ = 4
ACK_IRQ = 3

EVT_COUNTERS = ("EVT_ACCEPTED", "EVT_DUPLICATE", "EVT_LATE", "EVT_GAP", "EVT_MALFORMED")


@dataclass(frozen=True)
class Counter:
    name: str
    register: int
    unit: str
    flop: str
    clear: int
    interrupt: int
    irq_delay: int


ACCEPTED = Counter("EVT_ACCEPTED", R.PMC_EVT_ACCEPTED, "u_evt", "accepted_q", R.PMC_EVT_CLEAR, 0, 0)
DUPLICATE = Counter("EVT_DUPLICATE", R.PMC_EVT_DUPLICATE, "u_evt", "duplicate_q", R.PMC_EVT_CLEAR, TLM_ERROR,
                    TELEMETRY_IRQ)
LATE = Counter("EVT_LATE", R.PMC_EVT_LATE, "u_evt", "late_q", R.PMC_EVT_CLEAR, TLM_ERROR, TELEMETRY_IRQ)
GAP = Counter("EVT_GAP", R.PMC_EVT_GAP, "u_evt", "gap_q", R.PMC_EVT_CLEAR, TLM_GAP, TELEMETRY_IRQ)
MALFORMED = Counter("EVT_MALFORMED", R.PMC_EVT_MALFORMED, "u_evt", "malformed_q", R.PMC_EVT_CLEAR, TLM_ERROR,
                    TELEMETRY_IRQ)
BAD_INDEX = Counter("TSN_BAD_INDEX", R.PMC_TSN_BAD_INDEX, "u_tsn", "bad_index_q", R.PMC_TSN_CLEAR, SENSOR_ERROR,
                    SENSOR_IRQ)
BAD_ACK = Counter("SEQ_BAD_ACK", R.PMC_SEQ_BAD_ACK, "u_seq", "bad_ack_q", R.PMC_SEQ_CLEAR, VR_BAD_ACK, ACK_IRQ)


# =============================================================================
# Bench
# =============================================================================


class Bench:
    """pmc_top with port monitors for the cycle of every counted event."""

    def __init__(self, dut) -> None:
        self.dut = dut
        self.env = TopEnv(dut, TopConfig(watchdog_cycles=50_000))
        self.problems: list[str] = []
        self.last_beats: list[int] = []
        self.sensor_accepts: list[int] = []
        self.irq = None

    async def start(self) -> None:
        await self.env.start()
        self.irq = self.env.trace("irq_o")
        cocotb.start_soon(self._watch())

    async def _watch(self) -> None:
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if self.env.clock_reset.in_reset:
                continue
            if as_int(dut.tlm_tvalid_i) == 1 and as_int(dut.tlm_tready_o) == 1 and as_int(dut.tlm_tlast_i) == 1:
                self.last_beats.append(self.env.cycle)
            if as_int(dut.ths_tvalid_i) == 1 and as_int(dut.ths_tready_o) == 1:
                self.sensor_accepts.append(self.env.cycle)

    def expect(self, condition: bool, text: str) -> None:
        if not condition:
            self.problems.append(text)
            LOG.error(text)

    def finish(self) -> None:
        self.env.finish()
        assert not self.problems, f"{len(self.problems)} mismatches:\n" + "\n".join(self.problems[:40])

    # ---- APB ----------------------------------------------------------------

    async def read(self, offset: int) -> int:
        completion = await self.env.apb.read(offset)
        self.expect(not completion.error, f"read 0x{offset:04X}: PSLVERR")
        return completion.rdata

    async def write(self, offset: int, data: int) -> int:
        completion = await self.env.apb.write(offset, data)
        self.expect(not completion.error, f"write 0x{offset:04X} = 0x{data & MASK32:08X}: PSLVERR")
        return completion.cycle

    async def preload(self, counter: Counter, value: int) -> None:
        """Deposit a count on the counter flop and read it back over APB."""
        handle = getattr(getattr(self.dut, counter.unit), counter.flop)
        await FallingEdge(self.dut.clk_i)
        handle.value = value
        await RisingEdge(self.dut.clk_i)
        seen = await self.read(counter.register)
        if seen != value:
            raise AssertionError(f"{counter.name}: 0x{value:08X} deposited on {counter.unit}.{counter.flop}, "
                                 f"register reads 0x{seen:08X}")
        LOG.info("%s preloaded to 0x%08X", counter.name, value)

    # ---- stimulus -------------------------------------------------------------

    async def next_strobe(self) -> int:
        """Number of the interval that ends at the next strobe."""
        while True:
            await FallingEdge(self.dut.clk_i)
            if not self.env.clock_reset.in_reset and as_int(self.dut.interval_strobe_o) == 1:
                return as_int(self.dut.interval_number_o)

    def single(self, log: list[int], mark: int, what: str):
        def cycle() -> int:
            if len(log) != mark + 1:
                raise AssertionError(f"{what}: {len(log) - mark} transfers seen on the port, expected one")
            return log[mark]
        return cycle

    def queue_record(self, core: int, number: int):
        mark = len(self.last_beats)
        self.env.telemetry.send_nowait(core, number, DELTAS)
        return self.single(self.last_beats, mark, f"record of core {core}")

    def queue_malformed(self, core: int, number: int):
        mark = len(self.last_beats)
        self.env.telemetry.send_raw(pack_record(DELTAS)[:8], core, number)
        return self.single(self.last_beats, mark, f"single beat of core {core}")

    def queue_bad_sensor(self, sensor: int):
        mark = len(self.sensor_accepts)
        self.env.thermal.send_nowait(sensor, 0x123)
        return self.single(self.sensor_accepts, mark, f"record of sensor {sensor}")

    def queue_acks(self, regulator: list[tuple[int, int]], dividers: list[tuple[int, int]], label: str):
        marks = (len(self.env.regulator.acks), len(self.env.clock_generator.acks))
        for rail, tag in regulator:
            self.env.regulator.inject_ack(rail, tag)
        for domain, value in dividers:
            self.env.clock_generator.inject_ack(domain, value)
        count = len(regulator) + len(dividers)

        def cycle() -> int:
            stamps = ([c for c, _, _ in self.env.regulator.acks[marks[0]:]]
                      + [c for c, _, _ in self.env.clock_generator.acks[marks[1]:]])
            if len(stamps) != count or len(set(stamps)) != 1:
                raise AssertionError(f"{label}: acknowledges driven in cycles {stamps}, expected {count} in one cycle")
            return stamps[0]
        return cycle

    async def send_record(self, core: int, number: int) -> int:
        """Whole record; returns the cycle of its third beat."""
        port_cycle = self.queue_record(core, number)
        await self.env.telemetry.idle()
        await self.env.cycles(2)
        return port_cycle()

    async def send_malformed(self, core: int, number: int) -> int:
        """One beat with TLAST; returns its cycle."""
        port_cycle = self.queue_malformed(core, number)
        await self.env.telemetry.idle()
        await self.env.cycles(2)
        return port_cycle()

    async def send_bad_sensor(self, sensor: int) -> int:
        port_cycle = self.queue_bad_sensor(sensor)
        await self.env.thermal.idle()
        await self.env.cycles(2)
        return port_cycle()

    async def drop_acks(self, regulator: list[tuple[int, int]], dividers: list[tuple[int, int]],
                        label: str) -> int:
        """Acknowledges with no request, all in one cycle; returns that cycle."""
        # Both models drive at the rising edge after their falling-edge sample,
        # so injecting after a falling edge puts every acknowledge in one cycle
        await FallingEdge(self.dut.clk_i)
        await Timer(1, unit="ps")
        port_cycle = self.queue_acks(regulator, dividers, label)
        await self.env.cycles(3)
        return port_cycle()

    # ---- checks ---------------------------------------------------------------

    async def check_event(self, counter: Counter, expected: int, cycle: int, label: str) -> None:
        """Count, status bit and the exact rise of irq_o for an event in cycle."""
        await self.env.cycles(SETTLE)
        seen = await self.read(counter.register)
        LOG.info("%s: event in cycle %d, %s 0x%08X", label, cycle, counter.name, seen)
        self.expect(seen == expected, f"{label}: {counter.name} 0x{seen:08X}, expected 0x{expected:08X}")
        if not counter.interrupt:
            return
        status = await self.read(R.PMC_GLB_INT_STATUS)
        self.expect(status & counter.interrupt != 0,
                    f"{label}: INT_STATUS 0x{status:05X} without bit 0x{counter.interrupt:05X}")
        rise = cycle + counter.irq_delay
        before, after = self.irq.values.get(rise - 1), self.irq.values.get(rise)
        self.expect(before == 0 and after == 1,
                    f"{label}: irq_o {before} in cycle {rise - 1} and {after} in cycle {rise}, event in cycle "
                    f"{cycle}, expected 0 then 1")

    async def clear(self, counter: Counter) -> None:
        await self.write(counter.clear, 1)
        names = EVT_COUNTERS if counter.clear == R.PMC_EVT_CLEAR else (counter.name,)
        for name in names:
            seen = await self.read(getattr(R, f"PMC_{name}"))
            self.expect(seen == 0, f"{name} 0x{seen:08X} after the clear, expected 0")


# =============================================================================
# Common sequence
# =============================================================================


async def climb(bench: Bench, counter: Counter, fire) -> None:
    """From LEAD below the maximum, one event at a time, past it, clear, count again.

    fire(step) makes exactly one event of the counter and returns its port cycle.
    """
    await bench.write(R.PMC_GLB_INT_ENABLE, counter.interrupt)
    value = COUNT_MAX - LEAD
    await bench.preload(counter, value)

    for step in range(LEAD + BEYOND):
        await bench.write(R.PMC_GLB_INT_STATUS, MASK32)
        cycle = await fire(step)
        value = min(value + 1, COUNT_MAX)
        await bench.check_event(counter, value, cycle, f"{counter.name} event {step + 1}")
        bench.env.watchdog.kick()

    await bench.clear(counter)
    await bench.write(R.PMC_GLB_INT_STATUS, MASK32)
    cycle = await fire(LEAD + BEYOND)
    await bench.check_event(counter, 1, cycle, f"{counter.name} event after the clear")


async def clear_at_maximum(bench: Bench, counter: Counter, stimulus, lead: int, port_offset: int = 0,
                           prepare=None, sensor_phase: bool = False) -> None:
    """Counter at its maximum, then its clear and one event in the same cycle: the clear goes first."""
    await bench.preload(counter, COUNT_MAX)
    context = await prepare() if prepare is not None else None
    await bench.write(R.PMC_GLB_INT_STATUS, MASK32)
    cycle = await clear_meets(bench, counter.clear, lambda: stimulus(context), lead, port_offset, sensor_phase)
    await bench.check_event(counter, 1, cycle, f"{counter.name} clear and event in one cycle at the maximum")


async def clear_meets(bench: Bench, clear: int, stimulus, lead: int, port_offset: int,
                      sensor_phase: bool) -> int:
    """Clear register written by hand, stimulus queued lead cycles before its setup cycle S.

    stimulus() returns a function that gives the port cycle of the event, which
    must be port_offset cycles before the completion cycle A = S + 1.
    """
    dut = bench.dut
    await bench.env.apb.idle()
    await FallingEdge(dut.clk_i)
    now = bench.env.cycle
    setup = now + lead + 2

    # a sensor record queued in S - 1 is taken in S only when ths_tready_o is high in S
    if sensor_phase and (as_int(dut.ths_tready_o) == 1) != ((setup - now) % 2 == 0):
        setup += 1

    await bench.env.clock_reset.to_cycle(setup - lead)
    port_cycle = stimulus()
    await bench.env.clock_reset.to_cycle(setup)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = clear
    dut.pwdata_i.value = 1
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await FallingEdge(dut.clk_i)
    completed = bench.env.cycle if as_int(dut.pready_o) == 1 and as_int(dut.pslverr_o) == 0 else None
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    await bench.env.cycles(4)

    cycle = port_cycle()
    if completed is None or cycle != completed - port_offset:
        raise AssertionError(f"clear 0x{clear:04X} completed in cycle {completed}, event on the port in {cycle}, "
                             f"expected {port_offset} cycles before; they do not meet")
    return cycle


# =============================================================================
# Telemetry counters
# =============================================================================


@cocotb.test()
async def saturation_accepted(dut):
    """EVT_ACCEPTED: one record of core 0 per interval, tagged with the interval just ended."""
    bench = Bench(dut)
    await bench.start()

    async def fire(step: int) -> int:
        number = await bench.next_strobe()
        return await bench.send_record(0, number)

    await climb(bench, ACCEPTED, fire)
    await clear_at_maximum(bench, ACCEPTED, lambda number: bench.queue_record(5, number), lead=2,
                           prepare=bench.next_strobe)
    bench.finish()


@cocotb.test()
async def saturation_duplicate(dut):
    """EVT_DUPLICATE: a second record of core 0 in the same interval."""
    bench = Bench(dut)
    await bench.start()

    async def fire(step: int) -> int:
        number = await bench.next_strobe()
        await bench.send_record(0, number)
        return await bench.send_record(0, number)

    await climb(bench, DUPLICATE, fire)

    async def first_record() -> int:
        number = await bench.next_strobe()
        await bench.send_record(0, number)
        return number

    await clear_at_maximum(bench, DUPLICATE, lambda number: bench.queue_record(0, number), lead=2,
                           prepare=first_record)
    bench.finish()


@cocotb.test()
async def saturation_late(dut):
    """EVT_LATE: records tagged half the number range away from the interval being collected."""
    bench = Bench(dut)
    await bench.start()
    await bench.next_strobe()

    async def fire(step: int) -> int:
        collecting = await bench.read(R.PMC_EVT_STATUS) & 0xFF
        return await bench.send_record(1 + step, (collecting + LATE_DISTANCE) & 0xFF)

    await climb(bench, LATE, fire)

    async def collecting() -> int:
        return await bench.read(R.PMC_EVT_STATUS) & 0xFF

    await clear_at_maximum(bench, LATE, lambda number: bench.queue_record(9, (number + LATE_DISTANCE) & 0xFF),
                           lead=2, prepare=collecting)
    bench.finish()


@cocotb.test()
async def saturation_gap(dut):
    """EVT_GAP: core 2 sends in every second interval only."""
    bench = Bench(dut)
    await bench.start()
    number = await bench.next_strobe()
    await bench.send_record(2, number)

    async def fire(step: int) -> int:
        await bench.next_strobe()
        number = await bench.next_strobe()
        return await bench.send_record(2, number)

    await climb(bench, GAP, fire)

    async def skip_one() -> int:
        await bench.next_strobe()
        return await bench.next_strobe()

    await clear_at_maximum(bench, GAP, lambda number: bench.queue_record(2, number), lead=2, prepare=skip_one)
    bench.finish()


@cocotb.test()
async def saturation_malformed(dut):
    """EVT_MALFORMED: a single beat with TLAST."""
    bench = Bench(dut)
    await bench.start()
    await bench.next_strobe()

    async def fire(step: int) -> int:
        collecting = await bench.read(R.PMC_EVT_STATUS) & 0xFF
        return await bench.send_malformed(3 + step, collecting)

    await climb(bench, MALFORMED, fire)

    async def collecting() -> int:
        return await bench.read(R.PMC_EVT_STATUS) & 0xFF

    await clear_at_maximum(bench, MALFORMED, lambda number: bench.queue_malformed(11, number), lead=0,
                           prepare=collecting)
    bench.finish()


# =============================================================================
# Thermal counter
# =============================================================================


@cocotb.test()
async def saturation_bad_index(dut):
    """TSN_BAD_INDEX: sensor records with indices from 144 up to 255."""
    bench = Bench(dut)
    await bench.start()

    async def fire(step: int) -> int:
        sensor = (FIRST_BAD_SENSOR, 255, 200)[step % 3]
        return await bench.send_bad_sensor(sensor)

    await climb(bench, BAD_INDEX, fire)

    # the count moves at the end of a + 1 for a record taken in a, so it meets a clear completing in a + 1
    await clear_at_maximum(bench, BAD_INDEX, lambda _: bench.queue_bad_sensor(FIRST_BAD_SENSOR + 6), lead=1,
                           port_offset=1, sensor_phase=True)
    bench.finish()


# =============================================================================
# Sequencer counter
# =============================================================================


@cocotb.test()
async def saturation_bad_ack_steps(dut):
    """SEQ_BAD_ACK: one dropped regulator or divider acknowledge at a time."""
    bench = Bench(dut)
    await bench.start()

    async def fire(step: int) -> int:
        if step % 2:
            return await bench.drop_acks([], [(step % DOMAINS, 0x40 + step)], f"divider drop {step}")
        return await bench.drop_acks([(step % DOMAINS, step % 16)], [], f"regulator drop {step}")

    await climb(bench, BAD_ACK, fire)
    await clear_at_maximum(bench, BAD_ACK, lambda _: bench.queue_acks([(4, 1)], [], "drop with SEQ_CLEAR"), lead=0)
    bench.finish()


def burst(count: int, rail: int) -> tuple[list[tuple[int, int]], list[tuple[int, int]]]:
    """count drops in one cycle: one regulator acknowledge and count - 1 divider acknowledges."""
    if not 1 <= count <= DOMAINS + 1:
        raise ValueError(f"{count} drops do not fit in one cycle")
    return [(rail, count % 16)], [(domain, 0x10 + domain) for domain in range(count - 1)]


@cocotb.test()
async def saturation_bad_ack_bursts(dut):
    """SEQ_BAD_ACK: several drops in one cycle that reach or cross the maximum, and a clear that meets drops."""
    bench = Bench(dut)
    await bench.start()
    await bench.write(R.PMC_GLB_INT_ENABLE, VR_BAD_ACK)

    # label, preload (None keeps the count), drops in one cycle
    steps = [
        ("five drops reach the maximum", COUNT_MAX - 5, 5),
        ("ten drops at the maximum", None, 10),
        ("one drop at the maximum", None, 1),
        ("ten drops cross by seven", COUNT_MAX - 3, 10),
        ("two drops cross by one", COUNT_MAX - 1, 2),
        ("nine drops below the maximum", COUNT_MAX - 10, 9),
        ("three drops cross by two", None, 3),
    ]
    value = 0
    for label, preload, count in steps:
        if preload is not None:
            value = preload
            await bench.preload(BAD_ACK, value)
        await bench.write(R.PMC_GLB_INT_STATUS, MASK32)
        regulator, dividers = burst(count, rail=12 if count % 2 else 3)
        cycle = await bench.drop_acks(regulator, dividers, label)
        value = min(value + count, COUNT_MAX)
        await bench.check_event(BAD_ACK, value, cycle, label)
        bench.env.watchdog.kick()

    # SEQ_CLEAR at the maximum with three drops in its completion cycle
    await bench.write(R.PMC_GLB_INT_STATUS, MASK32)
    regulator, dividers = burst(3, rail=5)
    cycle = await clear_meets(bench, R.PMC_SEQ_CLEAR, lambda: bench.queue_acks(regulator, dividers, "SEQ_CLEAR drops"),
                              lead=0, port_offset=0, sensor_phase=False)
    await bench.check_event(BAD_ACK, 3, cycle, "SEQ_CLEAR with three drops in its cycle")

    await bench.clear(BAD_ACK)
    bench.finish()
