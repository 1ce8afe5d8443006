# =============================================================================
# top_thermal_tests.py : thermal sensing tests on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import os
import random
import sys
from collections import defaultdict
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import pmc_model as model  # noqa: E402
import regmap  # noqa: E402
from env import TopConfig, TopEnv, as_int  # noqa: E402
from env.streams import gap_generator  # noqa: E402
from pmc_model.thermal import DOMAINS, SENSORS, SENSORS_PER_DOMAIN, ThermalModel, calibrate  # noqa: E402

LOG = logging.getLogger("cocotb.top_thermal")
LOG.setLevel(logging.INFO)

LAG = 4
SENSOR_ERROR_BIT = 1 << model.INT["SENSOR_ERROR"]
CRIT_TRIP_BIT = 1 << model.INT["CRIT_TRIP"]
HOT_CHANGE_BIT = 1 << model.INT["HOT_CHANGE"]
THERMAL_BITS = SENSOR_ERROR_BIT | CRIT_TRIP_BIT | HOT_CHANGE_BIT
SHORT_INTERVAL = 256
TEMP_MAX = 0x7FF


def degrees(value: float) -> int:
    """Temperature in S9.3 LSBs."""
    return int(round(value * 8))


def raw_for(temperature: int) -> int:
    """Raw code that calibrates to the temperature at unity gain and zero offset."""
    return max(0, min(0xFFF, temperature))


# =============================================================================
# Checker: the model one step per cycle, behind the ports
# =============================================================================


class ThermalBench:
    """Samples the thermal stream, the trip and the strobe, and checks them and the reads against the model."""

    def __init__(self, env: TopEnv) -> None:
        self.env = env
        self.dut = env.dut
        self.model = ThermalModel()
        self.samples: dict[int, tuple] = {}
        self.register_changes: dict[int, list] = defaultdict(list)
        self.calibration_writes: dict[int, list] = defaultdict(list)
        self.clears: set[int] = set()
        self.interrupt_clears: dict[int, int] = defaultdict(int)
        self.reads: dict[int, list] = defaultdict(list)
        self.apb_seen = 0
        self.next_cycle: int | None = None
        self.failures: list[str] = []
        self.mismatches = 0
        self.checked = 0
        self.reads_checked = 0
        self.accepted = 0
        self.accepted_bad = 0
        self.accepted_at_cycle0 = 0
        self.boundaries: list[int] = []
        self.trip_cycles: list[int] = []
        self.observed_trip: dict[int, int] = {}
        self.interrupts = 0
        self.task = cocotb.start_soon(self._run())

    def fail(self, text: str) -> None:
        self.mismatches += 1
        if len(self.failures) < 40:
            self.failures.append(text)
            LOG.error(text)

    async def _run(self) -> None:
        dut = self.dut
        clock_reset = self.env.clock_reset
        while True:
            await FallingEdge(dut.clk_i)
            t = self.env.cycle
            release = clock_reset.release_cycle
            in_reset = as_int(dut.rst_ni) != 1 or release is None or t < release
            self.samples[t] = (in_reset, as_int(dut.ths_tvalid_i), as_int(dut.ths_tready_o), as_int(dut.ths_tdata_i),
                               as_int(dut.crit_trip_o), as_int(dut.interval_strobe_o))
            self._collect_apb()
            if self.next_cycle is None:
                self.next_cycle = t
            while self.next_cycle <= t - LAG:
                self._process(self.next_cycle)
                self.next_cycle += 1

    def _collect_apb(self) -> None:
        history = self.env.apb.history
        while self.apb_seen < len(history):
            done = history[self.apb_seen]
            self.apb_seen += 1
            reg = model.BY_OFFSET.get(done.address & ~0x3) if done.address >= 0 else None
            if reg is None or done.error:
                continue
            if reg.table == "sensor":
                # the unit sees the request in the first access cycle and answers in the next
                sensor = (done.address - regmap.PMC_SENSOR_CAL(0)) >> 2
                if done.write:
                    self.calibration_writes[done.cycle - 2].append((sensor, done.wdata))
                else:
                    self.reads[done.cycle - 2].append((f"SENSOR_CAL[{sensor}]", done.rdata))
            elif done.write:
                if reg.name == "TSN_CLEAR":
                    if done.wdata & 1:
                        self.clears.add(done.cycle)
                elif reg.name == "INT_STATUS":
                    self.interrupt_clears[done.cycle] |= done.wdata
                elif reg.access == model.RW:
                    self.register_changes[done.cycle + 1].append((reg.name, done.wdata))
            elif reg.table is None:
                self.reads[done.sample].append((reg.name, done.rdata))

    def _process(self, u: int) -> None:
        in_reset, valid, ready, data, trip, strobe = self.samples.pop(u)
        m = self.model
        changes = self.register_changes.pop(u, [])
        calibration = self.calibration_writes.pop(u, [])
        reads = self.reads.pop(u, [])
        clear = u in self.clears
        self.clears.discard(u)
        interrupt_clear = self.interrupt_clears.pop(u, 0)
        self.checked += 1
        self.observed_trip[u] = trip

        if in_reset:
            m.reset()
            self.interrupts = 0
            if ready != 0 or trip != 0:
                self.fail(f"cycle {u}: in reset ths_tready_o {ready} crit_trip_o {trip}, expected 0")
            return

        for name, value in changes:
            m.set_register(name, value)

        # reads see the values of their setup cycle, before this cycle's writes
        for name, rdata in reads:
            if name.startswith("SENSOR_CAL["):
                expected = m.read_calibration(int(name[len("SENSOR_CAL["):-1]))
                mask = 0x0FFF_FFFF
            elif name == "INT_STATUS":
                expected, mask = self.interrupts, THERMAL_BITS
            else:
                expected, mask = m.read(name), 0xFFFF_FFFF
            if expected is None:
                continue
            self.reads_checked += 1
            if rdata < 0 or (rdata & mask) != (expected & mask):
                self.fail(f"cycle {u}: read {name} 0x{rdata & 0xFFFFFFFF:08X}, expected 0x{expected & mask:08X} (mask 0x{mask:X})")

        for sensor, value in calibration:
            m.write_calibration(sensor, value)

        # ports
        expected_ready = int(m.cycle % 2 == 0)
        if ready != expected_ready:
            self.fail(f"cycle {u} ({m.cycle} after reset): ths_tready_o {ready}, expected {expected_ready}")
        if trip != int(m.critical):
            self.fail(f"cycle {u} ({m.cycle} after reset): crit_trip_o {trip}, expected {int(m.critical)}")
        if trip == 1 and (u - 1) in self.observed_trip and self.observed_trip[u - 1] == 0:
            self.trip_cycles.append(u)

        record = None
        if valid == 1 and ready == 1:
            if data < 0:
                self.fail(f"cycle {u}: ths_tdata_i unknown in an accepted transfer")
            else:
                record = data
                self.accepted += 1
                self.accepted_bad += ((data >> 16) & 0xFF) >= SENSORS
                self.accepted_at_cycle0 += m.cycle == 0
        boundary = strobe == 1
        if boundary:
            self.boundaries.append(u)

        events = ((SENSOR_ERROR_BIT if m.bad_index_event else 0) | (CRIT_TRIP_BIT if m.critical_event else 0)
                  | (HOT_CHANGE_BIT if m.hot_event else 0))
        self.interrupts = (self.interrupts & ~interrupt_clear) | events
        m.step(record, boundary, clear)

    async def settle(self) -> None:
        for _ in range(LAG + 2):
            await FallingEdge(self.dut.clk_i)

    def finish(self) -> None:
        self.task.cancel()
        LOG.info("checked %d cycles, %d reads, %d records (%d bad index, %d in cycle 0), %d boundaries",
                 self.checked, self.reads_checked, self.accepted, self.accepted_bad, self.accepted_at_cycle0,
                 len(self.boundaries))
        assert self.checked > 0, "the checker saw no cycle"
        assert not self.failures, f"{self.mismatches} mismatches:\n" + "\n".join(self.failures)


# =============================================================================
# Helpers
# =============================================================================


async def bring_up(dut, config: TopConfig | None = None) -> tuple[TopEnv, ThermalBench, int]:
    env = TopEnv(dut, config)
    bench = ThermalBench(env)
    cycle0 = await env.start()
    return env, bench, cycle0


async def write(env: TopEnv, target, data: int) -> int:
    offset = target if isinstance(target, int) else model.BY_NAME[target].offset
    done = await env.apb.write(offset, data)
    assert not done.error, f"write 0x{offset:04X} ended with PSLVERR"
    return done.cycle


async def read(env: TopEnv, target) -> int:
    offset = target if isinstance(target, int) else model.BY_NAME[target].offset
    done = await env.apb.read(offset)
    assert not done.error, f"read 0x{offset:04X} ended with PSLVERR"
    return done.rdata


async def read_all(env: TopEnv) -> None:
    """Every thermal status word, each checked by the bench."""
    for d in range(DOMAINS):
        await read(env, f"TSN_DOMAIN_TEMP[{d}]")
    for name in ("TSN_STATUS", "TSN_BAD_INDEX", "INT_STATUS"):
        await read(env, name)


async def wait_boundaries(env: TopEnv, count: int, limit: int = 200_000) -> int:
    seen = 0
    for _ in range(limit):
        await FallingEdge(env.dut.clk_i)
        if as_int(env.dut.interval_strobe_o) == 1:
            seen += 1
            if seen == count:
                return env.cycle
    raise AssertionError(f"{count} interval boundaries did not come within {limit} cycles")


async def short_interval(env: TopEnv) -> None:
    """N = 256 with a thermal period of one interval, in force from the next boundaries."""
    await write(env, "PWE_INTERVAL", SHORT_INTERVAL)
    await write(env, "PWE_THERMAL", 1)
    await wait_boundaries(env, 3)


async def drain(env: TopEnv) -> None:
    while not env.thermal.source.empty():
        await RisingEdge(env.dut.clk_i)
    await env.thermal.source.wait()
    await env.cycles(4)


def send(env: TopEnv, sensor: int, code: int, generator: random.Random | None = None) -> None:
    upper = generator.getrandbits(8) if generator else 0
    env.thermal.send_nowait(sensor, code, upper)


async def random_traffic(env: TopEnv, generator: random.Random, cycles: int, low: int, high: int,
                         bad_fraction: float = 0.03, repeat_fraction: float = 0.2) -> None:
    """Random records kept queued at the source for the given cycles."""
    end = env.cycle + cycles
    last = 0
    while env.cycle < end:
        while env.thermal.source.count() < 6:
            choice = generator.random()
            if choice < bad_fraction:
                sensor = generator.randrange(SENSORS, 256)
            elif choice < bad_fraction + repeat_fraction:
                sensor = last
            else:
                sensor = generator.randrange(SENSORS)
            last = sensor if sensor < SENSORS else last
            send(env, sensor, generator.randint(low, high), generator)
        await RisingEdge(env.dut.clk_i)


async def random_calibration(env: TopEnv, generator: random.Random, sensors) -> None:
    for sensor in sensors:
        gain = generator.randint(0x0C00, 0x1400)
        offset = generator.randint(-120, 120)
        await write(env, regmap.PMC_SENSOR_CAL(sensor), ((offset & 0xFFF) << 16) | gain)


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def random_sensor_traffic(dut):
    """Random records with valid gaps, back-to-back records, calibration and threshold writes."""
    seed = int(os.environ.get("PMC_SEED", "1"))
    generator = random.Random(seed * 31 + 7)
    env, bench, _ = await bring_up(dut, TopConfig(thermal_gap_probability=0.3))
    env.watchdog.kick(400_000)
    await short_interval(env)
    await write(env, "TSN_CRITICAL", TEMP_MAX)
    await write(env, "TSN_HOT_SET", degrees(95))
    await write(env, "TSN_HOT_CLEAR", degrees(85))
    await write(env, "TSN_SLOPE", (3 << 16) | 0xC000)
    await write(env, "INT_ENABLE", THERMAL_BITS)
    await random_calibration(env, generator, range(SENSORS))

    stop = [False]

    async def software() -> None:
        while not stop[0]:
            await env.cycles(generator.randint(5, 60))
            choice = generator.random()
            if choice < 0.4:
                await read(env, generator.choice(
                    [f"TSN_DOMAIN_TEMP[{d}]" for d in range(DOMAINS)] + ["TSN_STATUS", "TSN_BAD_INDEX", "INT_STATUS"]))
            elif choice < 0.6:
                sensor = generator.randrange(SENSORS)
                await write(env, regmap.PMC_SENSOR_CAL(sensor),
                            ((generator.randint(-120, 120) & 0xFFF) << 16) | generator.randint(0x0C00, 0x1400))
            elif choice < 0.7:
                await read(env, regmap.PMC_SENSOR_CAL(generator.randrange(SENSORS)))
            elif choice < 0.8:
                await write(env, "TSN_CLEAR", 1)
            elif choice < 0.87:
                await write(env, "INT_STATUS", THERMAL_BITS)
            elif choice < 0.94:
                await write(env, "TSN_SLOPE", (generator.randint(0, 15) << 16) | generator.getrandbits(16))
            else:
                hot_set = degrees(generator.randint(80, 100))
                await write(env, "TSN_HOT_SET", hot_set)
                await write(env, "TSN_HOT_CLEAR", hot_set - degrees(generator.randint(-5, 15)))

    task = cocotb.start_soon(software())
    # temperatures sweep across the hot thresholds so the hot set moves
    for phase, (low, high) in enumerate(((degrees(60), degrees(90)), (degrees(80), degrees(110)),
                                         (degrees(50), degrees(70)), (0, 0xFFF))):
        await random_traffic(env, generator, 3000, low, high)
        if phase == 1:
            # back to back, one sensor at a time, no valid gaps
            env.thermal.source.clear_pause_generator()
            # the source keeps its pause flag when the generator is removed mid-gap
            env.thermal.source.pause = False
            for sensor in generator.sample(range(SENSORS), 12):
                for _ in range(generator.randint(2, 9)):
                    send(env, sensor, generator.randint(degrees(70), degrees(110)), generator)
            await drain(env)
            env.thermal.source.set_pause_generator(gap_generator(0.3, 4, seed))
        env.watchdog.kick()
    stop[0] = True
    await task
    await drain(env)
    await wait_boundaries(env, 2)
    await read_all(env)
    await bench.settle()
    env.finish()
    bench.finish()
    assert bench.accepted > 2000, f"only {bench.accepted} records accepted"
    assert bench.accepted_bad > 0, "no record with a bad index"
    gaps = [b - a for a, b in zip(bench.boundaries, bench.boundaries[1:])][3:]
    assert gaps and set(gaps) == {SHORT_INTERVAL}, f"boundaries not {SHORT_INTERVAL} apart: {sorted(set(gaps))}"


@cocotb.test()
async def hot_hysteresis_short_period(dut):
    """Hot flag set, held between the thresholds, and cleared, at N = 256 and one interval per period."""
    env, bench, _ = await bring_up(dut)
    await short_interval(env)
    await write(env, "TSN_HOT_SET", degrees(100))
    await write(env, "TSN_HOT_CLEAR", degrees(90))
    await write(env, "INT_ENABLE", HOT_CHANGE_BIT)
    domain = 4
    sensors = range(SENSORS_PER_DOMAIN * domain, SENSORS_PER_DOMAIN * domain + 3)
    expected_flags = []
    for temperature, flag in ((95, 0), (101, 1), (95, 1), (90, 1), (89.875, 0), (100, 1), (60, 0)):
        # eight samples of one value, so the filtered value is exactly that value
        for _ in range(8):
            for sensor in sensors:
                send(env, sensor, raw_for(degrees(temperature)))
        await drain(env)
        await wait_boundaries(env, 1)
        # back-to-back reads whose setup cycles straddle the publication six cycles after the boundary
        for _ in range(8):
            await read(env, "TSN_STATUS")
        await wait_boundaries(env, 1)
        await env.cycles(8)
        status = await read(env, "TSN_STATUS")
        word = await read(env, f"TSN_DOMAIN_TEMP[{domain}]")
        expected_flags.append(flag)
        seen = status >> domain & 1
        LOG.info("%.3f degC: TSN_STATUS 0x%05X, domain word 0x%08X", temperature, status, word)
        if seen != flag:
            bench.fail(f"{temperature} degC: hot flag {seen}, expected {flag}")
        if word & 0xFFF != degrees(temperature) & 0xFFF:
            bench.fail(f"{temperature} degC: domain temperature 0x{word & 0xFFF:03X}, expected 0x{degrees(temperature) & 0xFFF:03X}")
    interrupts = await read(env, "INT_STATUS")
    if not interrupts & HOT_CHANGE_BIT:
        bench.fail("INT_STATUS.HOT_CHANGE not set")
    gaps = [b - a for a, b in zip(bench.boundaries, bench.boundaries[1:])][3:]
    if not gaps or set(gaps) != {SHORT_INTERVAL}:
        bench.fail(f"boundaries not {SHORT_INTERVAL} apart: {sorted(set(gaps))}")
    await bench.settle()
    env.finish()
    bench.finish()


@cocotb.test()
async def calibration_next_record(dut):
    """A calibration write lands between back-to-back records of its sensor and applies from the next one."""
    generator = random.Random(21)
    env, bench, _ = await bring_up(dut)
    await short_interval(env)
    await write(env, "TSN_CRITICAL", TEMP_MAX)
    for domain in range(DOMAINS):
        sensor = SENSORS_PER_DOMAIN * domain + generator.randrange(SENSORS_PER_DOMAIN)
        raw = generator.randint(600, 900)
        for _ in range(24):
            send(env, sensor, raw)
        # the write goes out while a few records are still queued behind it
        remaining = generator.randint(2, 6)
        while env.thermal.source.count() > remaining:
            await RisingEdge(dut.clk_i)
        gain = generator.choice((0x0800, 0x1800, 0x1C00))
        offset = generator.randint(-100, 100)
        await write(env, regmap.PMC_SENSOR_CAL(sensor), ((offset & 0xFFF) << 16) | gain)
        await read(env, regmap.PMC_SENSOR_CAL(sensor))
        await drain(env)
        await wait_boundaries(env, 2)
        await env.cycles(8)
        word = await read(env, f"TSN_DOMAIN_TEMP[{domain}]")
        new = calibrate(raw, gain, offset)
        LOG.info("sensor %d raw %d: old sample %d, new sample %d, domain temperature %d",
                 sensor, raw, raw, new, word & 0xFFF)
        if word & 0xFFF in (raw & 0xFFF, new & 0xFFF):
            bench.fail(f"sensor {sensor}: the write did not land between records, so the case proves nothing")
    await bench.settle()
    env.finish()
    bench.finish()


@cocotb.test()
async def bad_index_counted(dut):
    """Indices of 144 and above are dropped, counted and flagged; the clear restarts the count."""
    generator = random.Random(77)
    env, bench, _ = await bring_up(dut, TopConfig(thermal_gap_probability=0.2))
    await write(env, "INT_ENABLE", SENSOR_ERROR_BIT)
    for index in (144, 145, 200, 255):
        send(env, index, degrees(200))
    await drain(env)
    count = await read(env, "TSN_BAD_INDEX")
    if count != 4:
        bench.fail(f"TSN_BAD_INDEX {count}, expected 4")
    status = await read(env, "INT_STATUS")
    if not status & SENSOR_ERROR_BIT:
        bench.fail("INT_STATUS.SENSOR_ERROR not set")
    if as_int(dut.irq_o) != 1:
        bench.fail("irq_o low with SENSOR_ERROR set and enabled")
    # a dropped record must not reach the domain of its low index bits
    await wait_boundaries(env, 2)
    await env.cycles(8)
    for d in range(DOMAINS):
        word = await read(env, f"TSN_DOMAIN_TEMP[{d}]")
        if word & 0xFFF != 0x800:
            bench.fail(f"domain {d} shows 0x{word & 0xFFF:03X} after only dropped records")
    # clears while bad records keep arriving, so a clear meets increments
    stop = [False]

    async def clears() -> None:
        while not stop[0]:
            await env.cycles(generator.randint(0, 12))
            await write(env, "TSN_CLEAR", 1)
            await read(env, "TSN_BAD_INDEX")
            await write(env, "INT_STATUS", SENSOR_ERROR_BIT)
            await read(env, "INT_STATUS")

    task = cocotb.start_soon(clears())
    await random_traffic(env, generator, 3000, 0, 0xFFF, bad_fraction=0.5)
    stop[0] = True
    await task
    await drain(env)
    await read_all(env)
    await bench.settle()
    env.finish()
    bench.finish()


@cocotb.test()
async def critical_trip_holds(dut):
    """A trip stays through traffic and software writes and clears only at reset; a lowered threshold trips."""
    generator = random.Random(5)
    env, bench, _ = await bring_up(dut, TopConfig(thermal_gap_probability=0.25))
    await write(env, "INT_ENABLE", CRIT_TRIP_BIT)
    await write(env, "TSN_CRITICAL", degrees(110))
    # one record at 110 degC fills the history, so the trip follows ten cycles after acceptance
    send(env, 100, raw_for(degrees(110)))
    await drain(env)
    await env.cycles(20)
    await bench.settle()
    if not bench.trip_cycles:
        bench.fail("no critical trip from a record at the threshold")
    status = await read(env, "INT_STATUS")
    if not status & CRIT_TRIP_BIT:
        bench.fail("INT_STATUS.CRIT_TRIP not set")

    # cool traffic, calibration writes, clears and a higher threshold do not lower it
    task = cocotb.start_soon(random_traffic(env, generator, 1500, degrees(20), degrees(40)))
    await write(env, "TSN_CRITICAL", TEMP_MAX)
    await write(env, "TSN_CLEAR", 1)
    await write(env, "INT_STATUS", CRIT_TRIP_BIT)
    await random_calibration(env, generator, range(0, SENSORS, 7))
    await write(env, regmap.PMC_SENSOR_CAL(100), 0x1000)
    await task
    await drain(env)
    await read_all(env)
    if as_int(dut.crit_trip_o) != 1:
        bench.fail("crit_trip_o fell before reset")

    # reset clears it, then a lowered threshold trips again
    await env.clock_reset.reset()
    await env.cycles(4)
    if as_int(dut.crit_trip_o) != 0:
        bench.fail("crit_trip_o still high after reset")
    trips_before = len(bench.trip_cycles)
    for sensor in range(32, 48):
        send(env, sensor, raw_for(degrees(90)))
    await drain(env)
    await env.cycles(12)
    await bench.settle()
    if len(bench.trip_cycles) != trips_before:
        bench.fail("trip at 90 degC with the reset threshold of 120 degC")
    await write(env, "TSN_CRITICAL", degrees(90))
    await env.cycles(6)
    await bench.settle()
    if len(bench.trip_cycles) != trips_before + 1:
        bench.fail("a threshold lowered to the filtered value did not trip")
    await read_all(env)
    await bench.settle()
    env.finish()
    bench.finish()


@cocotb.test()
async def unwritten_ram_and_reset(dut):
    """Records before ENABLE fill the history from random RAM; stale rows never count after a reset."""
    generator = random.Random(11)
    env, bench, _ = await bring_up(dut)
    await write(env, "TSN_CRITICAL", degrees(50))

    # one record per sensor at 30 degC: every domain shows exactly 30 degC and nothing trips
    order = list(range(SENSORS))
    generator.shuffle(order)
    for sensor in order:
        send(env, sensor, raw_for(degrees(30)))
    await drain(env)
    await wait_boundaries(env, 2)
    await env.cycles(8)
    for d in range(DOMAINS):
        word = await read(env, f"TSN_DOMAIN_TEMP[{d}]")
        if word & 0xFFF != degrees(30):
            bench.fail(f"domain {d} temperature 0x{word & 0xFFF:03X} after one record per sensor, expected 0x{degrees(30):03X}")
    if as_int(dut.crit_trip_o) != 0:
        bench.fail("critical trip from unwritten history RAM")

    # hot history before a reset in mid-traffic, cool records after it
    await write(env, "TSN_CRITICAL", TEMP_MAX)
    for round_number in range(3):
        for sensor in range(SENSORS):
            for _ in range(2):
                send(env, sensor, raw_for(degrees(45 + 5 * round_number)))
        await env.cycles(generator.randint(100, 500))
        # a cool record follows the hot one on the bus, so no hot record crosses the reset
        env.thermal.clear()
        send(env, 6, raw_for(degrees(20)))
        while not env.thermal.source.empty():
            await RisingEdge(dut.clk_i)
        await env.clock_reset.assert_reset()
        await env.cycles(generator.randint(1, 5))
        # the source is not reset, so a record waits at the port and is taken in cycle 0
        send(env, 7, raw_for(degrees(20)))
        await env.clock_reset.release_reset()
        await write(env, "TSN_CRITICAL", degrees(40))
        for sensor in range(SENSORS):
            send(env, sensor, raw_for(degrees(20)))
        await drain(env)
        await wait_boundaries(env, 2)
        await env.cycles(8)
        await read_all(env)
        if as_int(dut.crit_trip_o) != 0:
            bench.fail(f"round {round_number}: critical trip from history written before the reset")
        await write(env, "TSN_CRITICAL", TEMP_MAX)
    await bench.settle()
    if bench.accepted_at_cycle0 == 0:
        bench.fail("no record was accepted in the first cycle after a reset")
    env.finish()
    bench.finish()


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """Resets at random phases under random traffic and calibration writes."""
    seed = int(os.environ.get("PMC_SEED", "1"))
    generator = random.Random(seed * 13 + 2)
    env, bench, _ = await bring_up(dut, TopConfig(thermal_gap_probability=0.3))
    env.watchdog.kick(400_000)
    for round_number in range(5):
        await write(env, "TSN_CRITICAL", degrees(generator.randint(80, 130)))
        await random_calibration(env, generator, generator.sample(range(SENSORS), 10))
        traffic = cocotb.start_soon(random_traffic(env, generator, generator.randint(200, 1200), degrees(40), degrees(120)))
        await traffic
        await env.clock_reset.assert_reset()
        await env.cycles(generator.randint(1, 6))
        await env.clock_reset.release_reset()
        await env.cycles(generator.randint(0, 3))
        await read_all(env)
        env.watchdog.kick()
    await drain(env)
    await wait_boundaries(env, 2)
    await read_all(env)
    await bench.settle()
    env.finish()
    bench.finish()
