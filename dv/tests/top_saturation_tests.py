# =============================================================================
# top_saturation_tests.py : saturating counters at their maximum on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import sys
from collections import defaultdict
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap as R  # noqa: E402
from env import RegulatorConfig, TopConfig, TopEnv, as_int, pack_record  # noqa: E402
from env.margin import WARNING_CODE, MarginModel  # noqa: E402
from pmc_model import INT, apb_timing, ldo  # noqa: E402
from pmc_model.ldo import BYPASS, REGULATE  # noqa: E402
from top_droop_tests import read as read_register, write as write_register  # noqa: E402
from top_ldo_tests import (ENTRY, LdoBench, enable_ldo, finish, members, prepare, run,  # noqa: E402
                           wait_regulating, wait_until)
from top_vtr_tests import INTERVAL, TABLES, enable_trim  # noqa: E402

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
    must be port_offset cycles before the completion cycle of the clear.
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
    completion = apb_timing.completion(setup, clear, write=True, error=False)
    completed = None
    while completed is None and bench.env.cycle <= completion.high:
        await FallingEdge(dut.clk_i)
        if as_int(dut.pready_o) == 1 and as_int(dut.pslverr_o) == 0:
            completed = bench.env.cycle
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    await bench.env.cycles(4)

    if completed is None or not completion.allows(completed):
        raise AssertionError(f"clear 0x{clear:04X} set up in cycle {setup} completed in cycle {completed}, "
                             f"expected {completion}")
    cycle = port_cycle()
    if cycle != completed - port_offset:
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


# =============================================================================
# LDO counts
# =============================================================================

LDO_CARRY      = 1 << 31            # every split of a 32-bit count carries across this value
LDO_REGISTERS  = {name: register for register, name in ldo.COUNT_REGISTERS.items()}
LDO_EVENT_WAIT = 12 * (INTERVAL + 16)
RISE_TARGET    = ldo.target_word(0, 0)
FALL_TARGET    = ldo.target_word(255, 255)
ALL_CLUSTERS   = (1 << R.NUM_CLUSTERS) - 1


@dataclass(frozen=True)
class LdoPlan:
    """Events of one phase: below the carry, below the maximum and clipped at it."""

    carry_lead: int = 3
    lead: int = 3
    beyond: int = 4


@dataclass(frozen=True)
class LdoRead:
    cycle: int
    cluster: int
    name: str
    seen: int
    expected: int
    clipped: int


def ldo_count_flop(unit, cluster: int, name: str):
    """The count flop of one cluster, found by name below the LDO unit and outside its cores."""
    target = f"{name}_q"
    scopes = [child for child in unit if isinstance(child, HierarchyArrayObject) and "cluster" in child._name]
    if len(scopes) != 1:
        raise AssertionError(f"no single cluster array below {unit._name}: {[scope._name for scope in scopes]}")
    found = []
    queue = [(f"{unit._name}.{scopes[0]._name}[{cluster}]", scopes[0][cluster])]
    while queue:
        path, scope = queue.pop(0)
        for child in scope:
            child_path = f"{path}.{child._name}"
            if "core" in child._name:
                continue
            if isinstance(child, HierarchyArrayObject):
                queue += [(f"{child_path}[{index}]", child[index]) for index in range(len(child))]
            elif isinstance(child, HierarchyObject):
                queue.append((child_path, child))
            elif child._name == target:
                found.append((child_path, child))
    if len(found) != 1:
        raise AssertionError(f"{len(found)} flops named {target} below cluster {cluster}: {[p for p, _ in found]}")
    path, handle = found[0]
    if len(handle) != 32:
        raise AssertionError(f"{path} has {len(handle)} bits, the count has 32")
    return path, handle


class LdoCountBench(LdoBench):
    """LDO bench that preloads the count flops and keeps every count read with the model's value."""

    def __init__(self, env: TopEnv, margin: MarginModel) -> None:
        super().__init__(env, margin)
        self.preloads: dict[int, list[tuple[int, str, int]]] = defaultdict(list)
        self.flops: dict[tuple[int, str], tuple[str, object]] = {}
        self.count_reads: list[LdoRead] = []
        self.adds: dict[tuple[int, str], int] = defaultdict(int)
        self.clipped: dict[tuple[int, str], int] = defaultdict(int)
        self.carries: dict[tuple[int, str], int] = defaultdict(int)
        self.preloaded: set[int] = set()

    # ---- preload ------------------------------------------------------------

    def flop(self, cluster: int, name: str):
        if (cluster, name) not in self.flops:
            self.flops[(cluster, name)] = ldo_count_flop(self.ldo_probe.unit, cluster, name)
            LOG.info("count %s of cluster %d on %s", name, cluster, self.flops[(cluster, name)][0])
        return self.flops[(cluster, name)][1]

    async def preload(self, cluster: int, values: dict[str, int]) -> None:
        """Deposit counts on the flops between two edges, and the same counts in the model for that cycle."""
        handles = {name: self.flop(cluster, name) for name in values}
        await self.env.apb.idle()
        await FallingEdge(self.dut.clk_i)
        for name, value in values.items():
            handles[name].value = value
        self.preloads[self.env.cycle] += [(cluster, name, value) for name, value in values.items()]
        LOG.info("cycle %d: cluster %d preloaded with %s", self.env.cycle, cluster,
                 {name: f"0x{value:08X}" for name, value in values.items()})
        await RisingEdge(self.dut.clk_i)
        for name in values:
            await read_register(self.env, f"{LDO_REGISTERS[name]}[{cluster}]")

    # ---- model side ---------------------------------------------------------

    def cycle_hook(self, u: int, skip: int, throttle: int, hints: list[int]) -> None:
        preloads = self.preloads.pop(u, [])
        self.preloaded = {cluster for cluster, _, _ in preloads}
        for cluster, name, value in preloads:
            setattr(self.ldo.clusters[cluster], name, value)
        before = [{name: getattr(cluster, name) for name in ldo.COUNT_NAMES} for cluster in self.ldo.clusters]
        self.ldo.added = None
        super().cycle_hook(u, skip, throttle, hints)
        if self.ldo.added is None:
            return
        for c, added in enumerate(self.ldo.added):
            if self.ldo.cleared >> c & 1:
                continue
            for name, value in added.items():
                if not value:
                    continue
                key = (c, name)
                self.adds[key] += value
                self.clipped[key] += max(0, before[c][name] + value - ldo.COUNT_MAX)
                if before[c][name] < LDO_CARRY <= before[c][name] + value:
                    self.carries[key] += 1

    def _check_counts(self, u: int, sample, skip=()) -> None:
        # status_o may be sampled before the deposit of the same falling edge takes hold
        super()._check_counts(u, sample, skip=self.preloaded)

    def _check_ldo_reads(self, u: int) -> None:
        for name, rdata, error, _ in self.ldo_reads.get(u, []):
            kind, cluster = ldo.split_name(name)
            if kind in ldo.COUNT_REGISTERS and not error:
                count = ldo.COUNT_REGISTERS[kind]
                self.count_reads.append(LdoRead(u, cluster, count, rdata, self.ldo.read(name),
                                                self.clipped[(cluster, count)]))
        super()._check_ldo_reads(u)


async def ldo_count_bench(dut, clusters, seed: int, vtr_limit: int = 0, limit: int = 15, mask: int = 0xFF,
                          holdoff: int = 0) -> tuple[TopEnv, LdoCountBench]:
    """Settled entries, trimming at VTR_LIMIT with windows of one interval and LDO control enabled."""
    config = TopConfig(regulator=RegulatorConfig(cycles_per_step=1, settle_cycles=4), watchdog_cycles=400_000,
                       seed=seed)
    env = TopEnv(dut, config)
    bench = LdoCountBench(env, MarginModel(TABLES, None, config.seed))
    await env.start()
    await prepare(env, bench, clusters, ENTRY)
    await enable_trim(env, clusters, limit=vtr_limit, lower=0, upper=255, window=1, holdoff=0)
    await enable_ldo(env, clusters, limit=limit, loop=ldo.loop_word(coarse=4, ramp=8, floor=32, holdoff=holdoff),
                     mask=mask)
    return env, bench


async def ldo_event(env: TopEnv, bench: LdoCountBench, cluster: int, name: str, stimulus=None) -> None:
    """Run the stimulus and wait until the model has added to the count."""
    await bench.settle()
    mark = bench.adds[(cluster, name)]
    if stimulus is not None:
        await stimulus()
    await wait_until(env, lambda: bench.adds[(cluster, name)] > mark, LDO_EVENT_WAIT,
                     f"an addition to {LDO_REGISTERS[name]}[{cluster}]", step=4)


async def ldo_count_phases(env: TopEnv, bench: LdoCountBench, cluster: int, name: str, fire,
                           plan: LdoPlan) -> list[str]:
    """One count across the carry, to the maximum and past it, then its clears by LDO_CLEAR.

    fire() makes the next event batch of the count. Every read is compared
    with the model by the bench, and the phases check here that the reads
    met the cases they are for.
    """
    key = (cluster, name)
    register = f"{LDO_REGISTERS[name]}[{cluster}]"
    problems = []

    async def count_read() -> LdoRead:
        await read_register(env, register)
        await bench.settle()
        return bench.count_reads[-1]

    # across the carry
    await bench.preload(cluster, {name: LDO_CARRY - plan.carry_lead})
    mark = len(bench.count_reads)
    steps = 0
    while bench.carries[key] == 0 and steps < 4 * plan.carry_lead:
        await fire()
        await count_read()
        steps += 1
    reads = [entry for entry in bench.count_reads[mark:] if entry.name == name and entry.cluster == cluster]
    below = [entry for entry in reads if entry.expected < LDO_CARRY]
    above = [entry for entry in reads if LDO_CARRY <= entry.expected < LDO_CARRY + 64]
    if not bench.carries[key] or not below or not above:
        problems.append(f"{register}: no read on both sides of 0x{LDO_CARRY:08X} ({len(below)} below, "
                        f"{len(above)} above, {bench.carries[key]} carries in the model)")

    # to the maximum and past it
    await bench.preload(cluster, {name: ldo.COUNT_MAX - plan.lead})
    steps = 0
    while bench.clipped[key] < plan.beyond and steps < 4 * (plan.lead + plan.beyond):
        await fire()
        await count_read()
        steps += 1
    last = await count_read()
    if last.clipped < plan.beyond or last.expected != ldo.COUNT_MAX or last.seen != ldo.COUNT_MAX:
        problems.append(f"{register}: {last.clipped} events clipped at the maximum before the last read "
                        f"0x{last.seen & MASK32:08X}, expected 0x{ldo.COUNT_MAX:08X}")

    # a clear of the other clusters leaves it, its own clear restarts it
    await write_register(env, "LDO_CLEAR", ALL_CLUSTERS & ~(1 << cluster))
    kept = await count_read()
    await write_register(env, "LDO_CLEAR", 1 << cluster)
    cleared = await count_read()
    await fire()
    counted = await count_read()
    if kept.seen != ldo.COUNT_MAX or kept.expected != ldo.COUNT_MAX:
        problems.append(f"{register}: 0x{kept.seen & MASK32:08X} after a clear of the other clusters")
    if cleared.expected >= ldo.COUNT_MAX - plan.lead or counted.expected <= cleared.expected:
        problems.append(f"{register}: reads 0x{cleared.seen & MASK32:08X} after LDO_CLEAR and "
                        f"0x{counted.seen & MASK32:08X} after one more event")
    LOG.info("%s: %d additions, %d carries, %d clipped, reads after the clears 0x%08X, 0x%08X, 0x%08X",
             register, bench.adds[key], bench.carries[key], bench.clipped[key], kept.seen & MASK32,
             cleared.seen & MASK32, counted.seen & MASK32)
    return problems


async def ldo_count_resets(env: TopEnv, bench: LdoCountBench, cluster: int) -> list[str]:
    """Every count at the maximum cleared by LDO_CLEAR under the lock, then by a reset."""
    problems = []
    full = {name: ldo.COUNT_MAX for name in ldo.COUNT_NAMES}

    await write_register(env, "CTRL", R.PMC_CTRL_ENABLE | R.PMC_CTRL_LOCK)
    await bench.preload(cluster, full)
    await write_register(env, "LDO_CLEAR", 1 << cluster)
    for name in ldo.COUNT_NAMES:
        await read_register(env, f"{LDO_REGISTERS[name]}[{cluster}]")
    await bench.settle()
    locked = bench.count_reads[-len(ldo.COUNT_NAMES):]
    if any(entry.expected > 64 for entry in locked):
        problems.append(f"counts {[hex(entry.seen) for entry in locked]} after LDO_CLEAR under the lock")

    await bench.preload(cluster, full)
    await env.clock_reset.reset()
    for name in ldo.COUNT_NAMES:
        await read_register(env, f"{LDO_REGISTERS[name]}[{cluster}]")
    await bench.settle()
    after = bench.count_reads[-len(ldo.COUNT_NAMES):]
    if any(entry.seen != 0 or entry.expected != 0 for entry in after):
        problems.append(f"counts {[hex(entry.seen) for entry in after]} after a reset, expected 0")
    return problems


async def ldo_count_finish(env: TopEnv, bench: LdoCountBench, cluster: int, name: str,
                           problems: list[str]) -> None:
    reads = [entry for entry in bench.count_reads if entry.cluster == cluster]
    wrong = [entry for entry in reads if entry.seen != entry.expected]
    LOG.info("%s[%d]: %d count reads, %d differ from the model", LDO_REGISTERS[name], cluster, len(reads),
             len(wrong))
    if not reads:
        problems.append("no count read was checked")
    await finish(env, bench, problems, [cluster])


@cocotb.test()
async def saturation_ldo_lowered(dut):
    """LDO_LOWERED: one core of cluster 1 takes a core trim step down at each window end.

    With LOWER and UPPER at 0 every window end raises u of the only enabled
    core until L_ldo, and a disable and enable starts it again from 0.
    """
    c = 1
    core = members(c)[0]
    env, bench = await ldo_count_bench(dut, [c], seed=61, limit=6, mask=0x01)
    await write_register(env, f"LDO_TARGET[{c}]", RISE_TARGET)

    async def fire() -> None:
        async def restart() -> None:
            if bench.ldo.cores[core].trim < bench.ldo.settings[c].limit:
                return
            await write_register(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(False, 0x01))
            await wait_until(env, lambda: bench.ldo.cores[core].mode == BYPASS, 2000, "bypass")
            await write_register(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(True, 0x01))
        await ldo_event(env, bench, c, "lowered", restart)

    problems = await ldo_count_phases(env, bench, c, "lowered", fire, LdoPlan())
    problems += await ldo_count_resets(env, bench, c)
    await ldo_count_finish(env, bench, c, "lowered", problems)


@cocotb.test()
async def saturation_ldo_raised(dut):
    """LDO_RAISED: one core of cluster 2 takes a core trim step up at each window end.

    LOWER and UPPER at 255 lower u of the only enabled core by one at every
    window end. Once u is 0, targets at 0 raise it to L_ldo again.
    """
    c = 2
    core = members(c)[0]
    env, bench = await ldo_count_bench(dut, [c], seed=62, limit=6, mask=0x01)

    async def climb() -> None:
        await write_register(env, f"LDO_TARGET[{c}]", RISE_TARGET)
        await wait_until(env, lambda: bench.ldo.cores[core].trim >= bench.ldo.settings[c].limit,
                         20 * (INTERVAL + 16), f"u of core {core} at L_ldo")
        await write_register(env, f"LDO_TARGET[{c}]", FALL_TARGET)

    async def fire() -> None:
        async def refill() -> None:
            if bench.ldo.cores[core].trim == 0:
                await climb()
        await ldo_event(env, bench, c, "raised", refill)

    await climb()
    problems = await ldo_count_phases(env, bench, c, "raised", fire, LdoPlan())
    problems += await ldo_count_resets(env, bench, c)
    await ldo_count_finish(env, bench, c, "raised", problems)


@cocotb.test()
async def saturation_ldo_backoffs(dut):
    """LDO_BACKOFFS: warning edges on one monitor of an enabled core of cluster 3, one at a time."""
    c = 3
    env, bench = await ldo_count_bench(dut, [c], seed=63)
    await wait_regulating(env, bench, members(c))
    step = 0

    async def fire() -> None:
        nonlocal step
        monitor = 2 * members(c)[step % 8] + step // 8 % 2
        step += 1

        async def warning() -> None:
            bench.forced[monitor] = WARNING_CODE - 2
            await env.cycles(3)
            bench.forced.clear()
        await ldo_event(env, bench, c, "backoffs", warning)
        await run(env, 64)

    problems = await ldo_count_phases(env, bench, c, "backoffs", fire, LdoPlan())
    problems += await ldo_count_resets(env, bench, c)
    await ldo_count_finish(env, bench, c, "backoffs", problems)


@cocotb.test()
async def saturation_ldo_transfers(dut):
    """LDO_TRANSFERS: every core of cluster 4 regulates and the shared trim moves into the rail.

    VTR_LIMIT 31 with VTR targets at 0 and 255 leaves the transfer as the
    only TrimLower, and each transfer is one event.
    """
    c = 4
    env, bench = await ldo_count_bench(dut, [c], seed=64, vtr_limit=31)
    await wait_regulating(env, bench, members(c))

    async def fire() -> None:
        await ldo_event(env, bench, c, "transfers")

    problems = await ldo_count_phases(env, bench, c, "transfers", fire, LdoPlan(carry_lead=1, lead=1, beyond=2))
    problems += await ldo_count_resets(env, bench, c)
    await ldo_count_finish(env, bench, c, "transfers", problems)


@cocotb.test()
async def saturation_ldo_dropout(dut):
    """LDO_DROPOUT: one regulating core of cluster 5 held at 255 legs, below its reference for one cycle at a time.

    The core is forced below until its count reaches 255 and in band after
    that, so each cycle of a below code is one dropout cycle. The last event
    is a non-thermometer code, which is dropout as well and raises
    INT_STATUS.LDO_FAULT.
    """
    c = 5
    core = members(c)[0]
    env, bench = await ldo_count_bench(dut, [c], seed=65, mask=0x01)
    await wait_regulating(env, bench, [core])
    bench.forced_cmp[core] = ldo.BELOW
    await wait_until(env, lambda: bench.ldo.cores[core].count == ldo.LEGS_MAX
                     and bench.ldo.cores[core].mode == REGULATE, 2000, f"core {core} at 255 legs in regulation")
    bench.forced_cmp[core] = ldo.IN_BAND
    await run(env, 16)

    async def fire(code: int = ldo.BELOW) -> None:
        # the bench drives the codes at the falling edge, so exactly one of them sees the code
        async def below() -> None:
            await RisingEdge(dut.clk_i)
            bench.forced_cmp[core] = code
            await RisingEdge(dut.clk_i)
            bench.forced_cmp[core] = ldo.IN_BAND
        await ldo_event(env, bench, c, "dropout", below)

    problems = await ldo_count_phases(env, bench, c, "dropout", fire, LdoPlan())
    if bench.ldo.cores[core].mode != REGULATE or bench.ldo.cores[core].count != ldo.LEGS_MAX:
        problems.append(f"core {core} left 255 legs in regulation during the dropout events")

    # a non-thermometer code in dropout sets the fault and its interrupt
    await write_register(env, "INT_STATUS", MASK32)
    await fire(0b0101)
    await env.cycles(4)
    status = await read_register(env, "INT_STATUS")
    faults = await read_register(env, f"LDO_FAULT[{c}]")
    await read_register(env, f"{LDO_REGISTERS['dropout']}[{c}]")
    if not status >> INT["LDO_FAULT"] & 1 or not faults & 1:
        problems.append(f"INT_STATUS 0x{status & MASK32:08X} and LDO_FAULT 0x{faults:02X} after a bad code")
    await write_register(env, f"LDO_FAULT[{c}]", 0xFF)
    await write_register(env, "INT_STATUS", 1 << INT["LDO_FAULT"])
    await read_register(env, "INT_STATUS")

    problems += await ldo_count_resets(env, bench, c)
    await ldo_count_finish(env, bench, c, "dropout", problems)
