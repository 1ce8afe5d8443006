# =============================================================================
# top_estimator_tests.py : telemetry and estimator checks on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import random
import sys
from collections import Counter, deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, Lock, RisingEdge, Timer
from cocotbext.axi import AxiStreamFrame

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402
from env import RegulatorConfig, TopConfig, TopEnv, as_int, pack_record  # noqa: E402
from pmc_model import estimator_float  # noqa: E402
from pmc_model.estimator import (  # noqa: E402
    COPY_FIRST_FREE, COPY_WINDOW, INTERVAL_MAX, INTERVAL_MIN, NUM_CLUSTERS, NUM_DOMAINS, PUBLISH_DELAY,
    VINV_UNKNOWN, VSQ_UNKNOWN, CappingInputModel, OperatingPoint, PassInputs, clamp, copy_done_window)
from pmc_model.evt import NUM_CORES, NUM_EVENTS, Beat  # noqa: E402
from pmc_model.sequencer import RailRange, Row  # noqa: E402

MASK32                  = 0xFFFF_FFFF
NUM_SENSORS             = 144
SENSORS_PER_DOMAIN      = 16
TEMP_MIN, TEMP_MAX      = -2048, 2047
TELEMETRY_INTERRUPTS    = regmap.PMC_INT_TLM_ERROR | regmap.PMC_INT_TLM_GAP | regmap.PMC_INT_TLM_STALE
MAX_FAILURES            = 200
LOG = logging.getLogger("cocotb.estimator")

R = regmap


def copy_done_windows(applied: list[tuple[int, int]]) -> dict[tuple[int, int], tuple[int, int]]:
    """Earliest and latest done cycle of each coefficient copy, per commit boundary and cluster.

    Clusters of one boundary with no copy outstanding take the stated window
    in rising order. A commit that may overlap a copy of another boundary,
    before or after it, keeps its earliest done and takes the bound that the
    estimator section gives every commit, b + 1,674.
    """
    windows: dict[tuple[int, int], tuple[int, int]] = {}
    for boundary in sorted({b for b, _ in applied}):
        clusters = sorted(c for b, c in applied if b == boundary)
        outstanding = [key for key, (_, latest) in windows.items() if latest >= boundary]
        for key in outstanding:
            windows[key] = (windows[key][0], key[0] + COPY_WINDOW)
        for rank, cluster in enumerate(clusters):
            earliest, latest = copy_done_window(boundary, rank)
            if outstanding:
                earliest, latest = boundary + COPY_FIRST_FREE, boundary + COPY_WINDOW
            windows[(boundary, cluster)] = (earliest, latest)
    return windows


# =============================================================================
# Domain temperatures seen by the estimator
# =============================================================================


class DomainTemperatures:
    """pmc_tsn from record to published domain temperature, calibration included.

    Only what the estimator reads is kept: the filter, the domain maximum and
    the publication six cycles after a thermal boundary.
    """

    LATENCY = 7
    MAXIMUM_DELAY = 2
    PUBLISH_DELAY = 6

    def __init__(self) -> None:
        self.records: dict[int, tuple[int, int]] = {}
        self.reset()

    def reset(self) -> None:
        self.gain = [0x1000] * NUM_SENSORS
        self.offset = [0] * NUM_SENSORS
        self.history: list[list[int] | None] = [None] * NUM_SENSORS
        self.filtered = [TEMP_MIN] * NUM_SENSORS
        self.updates: dict[int, list[tuple[int, int]]] = {}
        self.maxima: deque = deque([(0, tuple([TEMP_MIN] * NUM_DOMAINS))], maxlen=16)
        self.published = [TEMP_MIN] * NUM_DOMAINS
        self.publish_at: dict[int, list[int]] = {}
        self.log: list[tuple[int, list[int]]] = [(0, self.published)]
        self.records.clear()

    def calibrate(self, sensor: int, gain: int, offset: int) -> None:
        self.gain[sensor] = gain
        self.offset[sensor] = offset

    def sample(self, sensor: int, code: int) -> int:
        product = code * self.gain[sensor]
        return clamp(((product + 2048) >> 12) + self.offset[sensor], TEMP_MIN, TEMP_MAX)

    def step(self, t: int, boundary: bool, thermal: bool) -> list[int]:
        changed = False
        for sensor, value in self.updates.pop(t, []):
            self.filtered[sensor] = value
            changed = True
        if changed:
            maxima = tuple(max(self.filtered[SENSORS_PER_DOMAIN * d:SENSORS_PER_DOMAIN * (d + 1)])
                           for d in range(NUM_DOMAINS))
            self.maxima.append((t, maxima))

        if boundary and thermal:
            self.publish_at[t + self.PUBLISH_DELAY] = list(self._maxima_at(t - self.MAXIMUM_DELAY))
        published = self.publish_at.pop(t, None)
        if published is not None:
            self.published = published
            self.log.append((t, published))

        record = self.records.pop(t, None)
        if record is not None and record[0] < NUM_SENSORS:
            sensor, code = record
            value = self.sample(sensor, code)
            history = self.history[sensor]
            history = [value] * 8 if history is None else [value] + history[:7]
            self.history[sensor] = history
            self.updates.setdefault(t + self.LATENCY, []).append((sensor, (sum(history) + 4) >> 3))
        return self.published

    def _maxima_at(self, cycle: int) -> tuple[int, ...]:
        value = self.maxima[0][1]
        for start, maxima in self.maxima:
            if start <= cycle:
                value = maxima
        return value


# =============================================================================
# Testbench around pmc_top
# =============================================================================


class Harness:
    """Drives pmc_top, runs the capping-input model in step and compares."""

    def __init__(self, dut, seed: int, gap_probability: float = 0.0, regulator: RegulatorConfig | None = None) -> None:
        config = TopConfig(seed=seed, telemetry_gap_probability=gap_probability, watchdog_cycles=400_000)
        if regulator is not None:
            config.regulator = regulator
        self.dut = dut
        self.env = TopEnv(dut, config)
        self.random = random.Random(seed)
        self.thermal = DomainTemperatures()
        self.model = CappingInputModel(self.thermal)
        self.lock = Lock()
        self.failures: list[str] = []
        self.stats: Counter = Counter()
        self.beats: dict[int, Beat] = {}
        self.strobes: dict[int, int] = {}
        self.cycle0: int | None = None
        self.interrupt_since = 0
        self.checked_intervals: set[int] = set()
        self.apb_latency = 2
        self.shot_cluster: int | None = None
        self.coefficients = [None] * (NUM_CORES * NUM_EVENTS)
        self.recorder = None

    # ---- clock and reset ------------------------------------------------------

    async def start(self) -> None:
        self.cycle0 = await self.env.start()
        self.recorder = cocotb.start_soon(self._record())

    @property
    def now(self) -> int:
        return self.env.cycle - self.cycle0

    async def reset(self, cycles: int = 6, before_release=None) -> None:
        """Reset of the block in mid-traffic; the model restarts at the release."""
        self.advance()
        async with self.lock:
            await self.env.clock_reset.assert_reset(phase_ps=100)
            self.cycle0 = None
            await self.env.clock_reset.edges(cycles)
            if before_release is not None:
                before_release()
            self.beats.clear()
            self.strobes.clear()
            self.model.reset()
            self.thermal.reset()
            self.interrupt_since = 0
            cycle0 = await self.env.clock_reset.release_reset()
            self.cycle0 = cycle0

    async def _record(self) -> None:
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if self.cycle0 is None or self.env.clock_reset.in_reset:
                for name in ("tlm_tready_o", "interval_strobe_o"):
                    if as_int(getattr(dut, name)) != 0:
                        self.fail(f"{name} not low during reset")
                continue
            t = self.env.cycle - self.cycle0
            ready = as_int(dut.tlm_tready_o)
            if ready != 1:
                self.fail(f"cycle {t}: tlm_tready_o is {ready}, the record FIFO never fills")
            if as_int(dut.tlm_tvalid_i) == 1 and ready == 1:
                self.beats[t] = Beat(as_int(dut.tlm_tdata_i), as_int(dut.tlm_tlast_i) == 1,
                                     as_int(dut.tlm_tid_i), as_int(dut.tlm_tuser_i))
            strobe = as_int(dut.interval_strobe_o)
            if strobe == 1:
                self.strobes[t] = as_int(dut.interval_number_o)
            elif strobe != 0:
                self.fail(f"cycle {t}: interval_strobe_o unknown")
            if as_int(dut.ths_tvalid_i) == 1 and as_int(dut.ths_tready_o) == 1:
                word = as_int(dut.ths_tdata_i)
                self.thermal.records[t] = ((word >> 16) & 0xFF, word & 0xFFF)

    # ---- model in step with the simulation -----------------------------------

    def advance(self) -> None:
        """Run the model over every cycle that the recorder has finished."""
        if self.cycle0 is None:
            return
        last = self.now - 1
        model = self.model
        while model.cycle <= last:
            t = model.cycle
            count = len(model.boundaries)
            model.step(self.beats.pop(t, None))
            expected = model.boundaries[-1][1] if len(model.boundaries) > count else None
            seen = self.strobes.pop(t, None)
            if expected != seen:
                self.fail(f"cycle {t}: interval strobe number {seen}, expected {expected}")

    def apply_oppoint(self, cycle: int, domain: int, point: OperatingPoint) -> None:
        """Operating point of a domain from the given cycle on, also a cycle the model has stepped."""
        model = self.model
        if cycle >= model.cycle:
            model.schedule(cycle, lambda m: m.estimator.set_oppoint(domain, point))
        else:
            model.estimator.set_oppoint(domain, point, cycle)

    def fail(self, text: str) -> None:
        self.failures.append(text)
        LOG.error(text)
        if len(self.failures) > MAX_FAILURES:
            raise AssertionError(f"more than {MAX_FAILURES} mismatches, first: " + "; ".join(self.failures[:20]))

    # ---- APB -----------------------------------------------------------------

    def model_cycle(self, completion) -> int:
        return completion.cycle - self.cycle0

    def read_cycle(self, completion) -> int:
        """Cycle whose value a register read returned."""
        return completion.sample - self.cycle0

    async def write(self, offset: int, data: int, error: bool = False):
        async with self.lock:
            completion = await self.env.apb.write(offset, data)
        if completion.error != error:
            self.fail(f"write 0x{offset:04X} = 0x{data & MASK32:08X}: PSLVERR {int(completion.error)}")
        return completion

    async def read(self, offset: int):
        async with self.lock:
            completion = await self.env.apb.read(offset)
        if completion.error:
            self.fail(f"read 0x{offset:04X}: PSLVERR")
        return completion

    async def configure(self, offset: int, data: int):
        """Write an estimator register and apply it to the model from cycle A+1."""
        called = self.now
        completion = await self.write(offset, data)
        self.apb_latency = self.model_cycle(completion) - called
        if completion.error:
            return
        start = self.model_cycle(completion) + 1
        config = self.model.estimator.config
        data &= MASK32
        if offset == R.PMC_PWE_INTERVAL:
            action = lambda m: setattr(config, "interval_len", clamp(data, INTERVAL_MIN, INTERVAL_MAX))  # noqa: E731
        elif offset == R.PMC_PWE_TICK:
            action = lambda m: setattr(config, "tick_len", clamp(data, 1, 256))  # noqa: E731
        elif offset == R.PMC_PWE_THERMAL:
            action = lambda m: setattr(config, "thermal_len", clamp(data, 1, 256))  # noqa: E731
        elif offset == R.PMC_PWE_UNCORE_DYN:
            action = lambda m: setattr(config, "uncore_dyn", data & 0xFF_FFFF)  # noqa: E731
        elif offset == R.PMC_PWE_LEAK_AXIS:
            action = lambda m: setattr(config, "leak_axis", data & 0x7FF_FFFF)  # noqa: E731
        elif R.PMC_PWE_LEAK_SCALE(0) <= offset <= R.PMC_PWE_LEAK_SCALE(8):
            domain = (offset - R.PMC_PWE_LEAK_SCALE(0)) // 4
            action = lambda m: config.leak_scale.__setitem__(domain, data & 0xFFFF)  # noqa: E731
        elif offset == R.PMC_GLB_CTRL:
            action = lambda m: setattr(config, "enable", bool(data & R.PMC_CTRL_ENABLE))  # noqa: E731
        elif R.PMC_LEAK(0) <= offset <= R.PMC_LEAK(63):
            index = (offset - R.PMC_LEAK(0)) // 4
            action = lambda m: m.estimator.leak_shadow.__setitem__(index, data & 0xFFFF)  # noqa: E731
        else:
            raise ValueError(f"0x{offset:04X} is not an estimator register")
        self.model.schedule(start, action)
        return completion

    async def configure_before_boundary(self, offset: int, data: int, lead: int) -> int:
        """Write so that the new value is seen lead cycles before a boundary.

        Returns the boundary minus the first cycle that sees the value.
        """
        self.advance()
        boundary = self.upcoming_boundary()
        if boundary - lead - self.apb_latency - 1 <= self.now + 2:
            await strobe(self)
            self.advance()
            boundary = self.upcoming_boundary()
        await self.env.clock_reset.to_cycle(self.cycle0 + boundary - lead - self.apb_latency - 1)
        completion = await self.configure(offset, data)
        return boundary - (self.model_cycle(completion) + 1)

    async def write_coefficient(self, address: int, value: int) -> None:
        completion = await self.write(R.PMC_TBL_COEF_BASE + 4 * address, value)
        if not completion.error:
            self.coefficients[address] = value
            self.model.schedule(self.model_cycle(completion) + 1,
                                lambda m: m.estimator.write_coefficient(address, value))

    async def commit_coefficients(self, clusters: list[int]) -> int:
        mask = sum(1 << c for c in clusters)
        completion = await self.write(R.PMC_GLB_COEF_COMMIT, mask)

        def action(m):
            for c in clusters:
                m.estimator.coef_pending[c] = True
        self.model.schedule(self.model_cycle(completion) + 1, action)
        self.stats["coefficient commits"] += len(clusters)
        return completion.cycle

    async def commit_leakage(self) -> int:
        completion = await self.write(R.PMC_GLB_TBL_COMMIT, R.PMC_TBL_LEAK)
        self.model.schedule(self.model_cycle(completion) + 1,
                            lambda m: setattr(m.estimator, "leak_pending", True))
        self.stats["leakage commits"] += 1
        return completion.cycle

    async def wait_commits(self, limit: int = 3 * INTERVAL_MAX) -> None:
        """Poll until no coefficient or leakage commit is pending."""
        for _ in range(limit // 16):
            coef = await self.read(R.PMC_GLB_COEF_COMMIT)
            table = await self.read(R.PMC_GLB_TBL_COMMIT)
            if coef.rdata == 0 and table.rdata & R.PMC_TBL_LEAK == 0:
                return
            await self.env.cycles(10)
            self.advance()
        self.fail("coefficient or leakage commit never answered")

    async def clear_counters(self) -> None:
        completion = await self.write(R.PMC_EVT_CLEAR, 1)
        cycle = self.model_cycle(completion)
        self.model.schedule(cycle, lambda m: m.clear_cycles.add(cycle))

    async def calibrate_sensors(self, offset: int = -2048) -> None:
        """Shift the first sensor of every domain so codes 0..4095 cover S9.3."""
        for domain in range(NUM_DOMAINS):
            sensor = SENSORS_PER_DOMAIN * domain
            await self.write(R.PMC_SENSOR_CAL(sensor), ((offset & 0xFFF) << 16) | 0x1000)
            self.thermal.calibrate(sensor, 0x1000, offset)

    # ---- programming ---------------------------------------------------------

    def random_coefficient(self) -> int:
        choice = self.random.random()
        if choice < 0.1:
            return self.random.choice((0, 1, 0xFFFF))
        if choice < 0.5:
            return self.random.randrange(1 << self.random.randint(1, 16))
        return self.random.randrange(1 << 16)

    async def program_coefficients(self, clusters: list[int]) -> None:
        for cluster in clusters:
            for address in range(128 * cluster, 128 * (cluster + 1)):
                await self.write_coefficient(address, self.random_coefficient())
        self.env.watchdog.kick()

    async def program_leakage(self, entries=None) -> None:
        for index in entries if entries is not None else range(64):
            await self.configure(R.PMC_LEAK(index), self.random.randrange(1 << 16))

    async def set_temperatures(self, codes: list[int]) -> None:
        """Eight samples of one code per domain, so the filter settles on it."""
        for domain, code in enumerate(codes):
            for _ in range(8):
                self.env.thermal.send_nowait(SENSORS_PER_DOMAIN * domain, code)
        await self.env.thermal.idle()

    # ---- checks ---------------------------------------------------------------

    async def check_interval(self, energy: bool = False) -> None:
        """Read every published result and status and compare with the model."""
        reads = []
        for domain in range(NUM_DOMAINS):
            reads.append(("power", domain, 0, await self.read(R.PMC_PWE_POWER_LO(domain))))
            reads.append(("power", domain, 32, await self.read(R.PMC_PWE_POWER_HI(domain))))
        reads.append(("package", None, 0, await self.read(R.PMC_PWE_PACKAGE_LO)))
        reads.append(("package", None, 32, await self.read(R.PMC_PWE_PACKAGE_HI)))
        reads.append(("status", None, 0, await self.read(R.PMC_PWE_STATUS)))
        for index, offset in enumerate((R.PMC_EVT_ACCEPTED, R.PMC_EVT_DUPLICATE, R.PMC_EVT_LATE,
                                        R.PMC_EVT_GAP, R.PMC_EVT_MALFORMED)):
            reads.append(("counter", index, 0, await self.read(offset)))
        reads.append(("stale", 0, 0, await self.read(R.PMC_EVT_STALE_LO)))
        reads.append(("stale", 1, 0, await self.read(R.PMC_EVT_STALE_HI)))
        reads.append(("collecting", None, 0, await self.read(R.PMC_EVT_STATUS)))
        reads.append(("interrupts", None, 0, await self.read(R.PMC_GLB_INT_STATUS)))
        reads.append(("table valid", None, 0, await self.read(R.PMC_GLB_TABLE_VALID)))
        for domain in range(NUM_DOMAINS):
            reads.append(("temperature", domain, 0, await self.read(R.PMC_TSN_DOMAIN_TEMP(domain))))
        clear = await self.write(R.PMC_GLB_INT_STATUS, TELEMETRY_INTERRUPTS)

        snapshot = None
        if energy:
            snapshot = await self.write(R.PMC_GLB_SNAPSHOT, 1)
            for domain in range(NUM_DOMAINS):
                reads.append(("energy", domain, 0, await self.read(R.PMC_ACC_ENERGY_LO(domain))))
                reads.append(("energy", domain, 32, await self.read(R.PMC_ACC_ENERGY_HI(domain))))
        self.advance()

        names = ("accepted", "duplicate", "late", "gap", "malformed")
        for kind, index, shift, completion in reads:
            sample = self.read_cycle(completion)
            counters, stale, collecting, view = self.model.view_at(sample)
            seen = completion.rdata
            if kind == "power":
                expected = (view.power[index] >> shift) & MASK32
                self.checked_intervals.add(view.summed)
                label = f"PWE_POWER_{'HI' if shift else 'LO'}[{index}]"
            elif kind == "package":
                expected = (view.package >> shift) & MASK32
                label = f"PWE_PACKAGE_{'HI' if shift else 'LO'}"
            elif kind == "status":
                lengths = {view.length}
                if any(cycle == sample for cycle, _ in self.model.boundaries[-4:]):
                    lengths.add(self.model.view_at(sample + 1)[3].length)
                if (seen >> 8) & 0x1FFFF in lengths:
                    expected = ((seen >> 8) & 0x1FFFF) << 8 | view.summed
                else:
                    expected = view.length << 8 | view.summed
                label = "PWE_STATUS"
            elif kind == "counter":
                expected = counters[index]
                label = f"EVT_{names[index].upper()}"
            elif kind == "stale":
                expected = stale[index]
                label = f"EVT_STALE_{'HI' if index else 'LO'}"
            elif kind == "collecting":
                expected = collecting
                label = "EVT_STATUS"
            elif kind == "interrupts":
                expected = self.model.interrupt_bits(self.interrupt_since, sample)
                seen &= TELEMETRY_INTERRUPTS
                label = "INT_STATUS telemetry bits"
            elif kind == "table valid":
                expected, seen = self.table_valid(sample, seen)
                label = "TABLE_VALID leakage and coefficient bits"
            elif kind == "temperature":
                expected = self.thermal_published_at(sample, index) & 0xFFF
                seen &= 0xFFF
                label = f"TSN_DOMAIN_TEMP[{index}] (estimator input)"
            else:
                total = self.model.accumulated_before(self.model_cycle(snapshot))[index]
                expected = (total >> shift) & MASK32
                label = f"ACC_ENERGY_{'HI' if shift else 'LO'}[{index}]"
            self.stats[f"compared {kind}"] += 1
            if seen != expected:
                self.fail(f"cycle {sample}: {label} 0x{seen & MASK32:08X}, expected 0x{expected:08X}")
        self.interrupt_since = self.model_cycle(clear) + 1
        self.env.watchdog.kick()

    def table_valid(self, cycle: int, seen: int) -> tuple[int, int]:
        """Leakage bit from done + 1, a coefficient bit from the done of its first copy + 1.

        A coefficient bit is clear up to its earliest done and set after its
        latest done under traffic, and is not compared in between.
        """
        estimator = self.model.estimator
        leak = any(done + 1 <= cycle for done in estimator.leak_done_cycles)
        expected = int(leak) << (R.PMC_VALID_LEAK.bit_length() - 1)
        mask = R.PMC_VALID_LEAK
        windows = copy_done_windows(estimator.coef_applied)
        for cluster in range(NUM_CLUSTERS):
            bit = 1 << (R.PMC_VALID_COEF_LSB + cluster)
            applied = [b for b, c in estimator.coef_applied if c == cluster and b <= cycle]
            if not applied:
                mask |= bit
                continue
            earliest, latest = windows[(min(applied), cluster)]
            if cycle <= earliest:
                mask |= bit
                self.stats["coefficient valid bits before a done"] += 1
            elif cycle >= latest + 1:
                expected |= bit
                mask |= bit
                self.stats["coefficient valid bits after the copy"] += 1
        return expected, seen & mask

    def thermal_published_at(self, cycle: int, domain: int) -> int:
        value = self.thermal.log[0][1]
        for start, temperatures in self.thermal.log:
            if start <= cycle:
                value = temperatures
        return value[domain]

    def upcoming_boundary(self) -> int:
        """Model's next boundary after the current cycle."""
        estimator = self.model.estimator
        if estimator.next_boundary <= self.now:
            return estimator.next_boundary + estimator.next_length
        return estimator.next_boundary

    # ---- record stimulus -----------------------------------------------------

    def deltas(self) -> list[int]:
        style = self.random.random()
        if style < 0.1:
            return [0] * NUM_EVENTS
        if style < 0.2:
            return [self.random.choice((0, 1, 4095)) for _ in range(NUM_EVENTS)]
        return [self.random.randrange(1 << self.random.randint(1, 12)) for _ in range(NUM_EVENTS)]

    def malformed_frame(self, core: int, number: int) -> AxiStreamFrame:
        payload = pack_record(self.deltas())
        kind = self.random.randrange(5)
        self.stats[f"malformed kind {kind}"] += 1
        if kind == 0:
            return AxiStreamFrame(payload[:8], tid=core, tuser=number)
        if kind == 1:
            return AxiStreamFrame(payload[:16], tid=core, tuser=number)
        if kind == 2:
            return AxiStreamFrame(payload + payload[:8], tid=core, tuser=number)
        if kind == 3:
            tid = [core] * 8 + [core ^ 1] * 8 + [core] * 8
            return AxiStreamFrame(payload, tid=tid, tuser=number)
        tuser = [number] * 16 + [(number + 1) & 0xFF] * 8
        return AxiStreamFrame(payload, tid=core, tuser=tuser)

    def interval_frames(self, number: int, length: int, anomalies: bool) -> list[AxiStreamFrame]:
        source = self.env.telemetry
        gap = self.env.config.telemetry_gap_probability
        budget = int((length - 60) / (3 * (1 + 2.5 * gap)))
        cores = list(range(NUM_CORES))
        self.random.shuffle(cores)
        frames = []
        for core in cores:
            if anomalies and self.random.random() < 0.05:
                continue
            frames.append(source.frame(core, number, self.deltas()))
        if anomalies:
            for _ in range(self.random.randint(1, 3)):
                core = self.random.randrange(NUM_CORES)
                kind = self.random.randrange(4)
                if kind == 0:
                    frames.append(source.frame(core, number, self.deltas()))
                elif kind == 1:
                    frames.append(source.frame(core, number - self.random.randint(1, 128), self.deltas()))
                elif kind == 2:
                    frames.append(source.frame(core, number + self.random.randint(1, 127), self.deltas()))
                else:
                    frames.append(self.malformed_frame(core, number))
            self.random.shuffle(frames)
        return frames[:max(budget, 4)]

    async def traffic(self, anomalies: bool = True, boundary_shots: bool = True) -> None:
        """Each core sends the record of the interval that just ended.

        With boundary shots one reserved core, from the cluster named in
        shot_cluster when set, sends its record so that the third beat falls
        two cycles before to two cycles after the next boundary. Shots after
        the boundary carry the next interval's number.
        """
        dut = self.dut
        source = self.env.telemetry
        shot = 0
        while True:
            await strobe(self)
            number = as_int(dut.interval_number_o)
            self.advance()
            length = self.upcoming_boundary() - self.now
            cluster = self.shot_cluster if self.shot_cluster is not None else self.random.randrange(NUM_CLUSTERS)
            reserved = 8 * cluster + self.random.randrange(8) if boundary_shots else None
            for frame in self.interval_frames(number, length, anomalies):
                if frame.tid != reserved:
                    source.source.send_nowait(frame)
            if not boundary_shots:
                continue
            await source.idle()
            self.advance()
            boundary = self.upcoming_boundary()
            offset = (-2, -1, 0, 1, 2)[shot % 5]
            shot += 1
            launch = boundary + offset - 3
            if self.now >= launch - 2:
                continue
            await self.env.clock_reset.to_cycle(self.cycle0 + launch)
            await Timer(100, unit="ps")
            source.send_nowait(reserved, number + (offset > 0), self.deltas())
            self.stats[f"boundary shot {offset:+d}" + (" on a committing cluster" if self.shot_cluster is not None else "")] += 1

    def boundary_coverage(self) -> Counter:
        """Third beats of complete records relative to the nearest boundary."""
        hits: Counter = Counter()
        boundaries = [cycle for cycle, _ in self.model.boundaries]
        for cycle, outcome, _ in self.model.outcomes:
            for boundary in boundaries:
                if abs(cycle - boundary) <= 2:
                    hits[cycle - boundary] += 1
        return hits

    def commit_edge_coverage(self) -> Counter:
        """Accepted records of a cluster completing next to that cluster's commit boundary."""
        hits: Counter = Counter()
        for boundary, cluster in self.model.estimator.coef_applied:
            for cycle, outcome, record in self.model.outcomes:
                if outcome == "accepted" and record.core // 8 == cluster and abs(cycle - boundary) <= 2:
                    hits[cycle - boundary] += 1
        return hits

    def finish(self) -> None:
        self.advance()
        history = self.model.estimator.history
        self.stats["published domain powers at saturation"] = sum(
            r.power == (1 << 52) - 1 for inputs in history for r in inputs.results)
        events = {cycle for cycle, _, _ in self.model.outcomes} | set(self.model.malformed)
        self.stats["counter clears in a cycle with a counted record"] = len(events & self.model.clear_cycles)
        self.stats["temperature publications"] = len(self.thermal.log) - 1
        self.env.finish()
        for name, value in sorted(self.stats.items()):
            LOG.info("%-40s %d", name, value)
        assert not self.failures, f"{len(self.failures)} mismatches:\n" + "\n".join(self.failures[:60])


# =============================================================================
# Shared set-up
# =============================================================================


async def bring_up(dut, seed: int, gap: float = 0.2, clusters=range(NUM_CLUSTERS)) -> Harness:
    harness = Harness(dut, seed, gap)
    await harness.start()
    await harness.calibrate_sensors()
    await harness.program_coefficients(list(clusters))
    await harness.program_leakage()
    for domain in range(NUM_DOMAINS):
        await harness.configure(R.PMC_PWE_LEAK_SCALE(domain), harness.random.randrange(1 << 16))
    await harness.configure(R.PMC_PWE_UNCORE_DYN, harness.random.randrange(1 << 24))
    await harness.configure(R.PMC_PWE_LEAK_AXIS, random_axis(harness.random))
    await harness.configure(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    await harness.commit_coefficients(list(clusters))
    await harness.commit_leakage()
    return harness


def random_axis(generator: random.Random) -> int:
    temp_base = generator.randrange(1 << 12)
    temp_shift = generator.randrange(16)
    vid_base = generator.randrange(151)
    vid_shift = generator.randrange(8)
    return temp_base | temp_shift << 12 | vid_base << 16 | vid_shift << 24


async def strobe(harness: Harness) -> None:
    """Return at the falling edge of the next interval strobe out of reset."""
    dut = harness.dut
    while True:
        await RisingEdge(dut.interval_strobe_o)
        await FallingEdge(dut.clk_i)
        if harness.cycle0 is not None and as_int(dut.interval_strobe_o) == 1:
            return


async def next_strobe(harness: Harness, skip: int = 0) -> None:
    for _ in range(skip + 1):
        await strobe(harness)


async def after_publish(harness: Harness) -> None:
    """Wait for a boundary and for its pass to publish."""
    await next_strobe(harness)
    await harness.env.cycles(45)


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def estimator_random_traffic(dut):
    """Random records with backpressure, every record class, N, commits and temperatures under traffic."""
    harness = await bring_up(dut, seed=11)
    generator = harness.random
    traffic = cocotb.start_soon(harness.traffic())

    lengths = [256, 1000, 300, 777, 256, 2048, 400]
    distances: set[int] = set()
    for step in range(36):
        await after_publish(harness)
        await harness.check_interval(energy=step % 4 == 3)

        action = step % 6

        # the interval that starts next commits this cluster, so its boundary shot uses it
        if action == 0:
            harness.shot_cluster = generator.randrange(NUM_CLUSTERS)
        elif action == 2:
            harness.shot_cluster = None
        if action == 0:
            length = lengths[(step // 6) % len(lengths)]
            if step % 12 == 0:
                # new N seen 43, 42 or 41 cycles before a boundary, around the w+42 rule
                lead = harness.configure_before_boundary
                distance = await lead(R.PMC_PWE_INTERVAL, length, 43 - (step // 12) % 3)
                harness.stats[f"interval write seen {distance} cycles before a boundary"] += 1
                distances.add(distance)
            else:
                await harness.configure(R.PMC_PWE_INTERVAL, length)
            if step % 12 == 6:
                # a second value while the divider is still busy
                await harness.configure(R.PMC_PWE_INTERVAL, generator.randrange(256, 1200))
            harness.stats["interval writes"] += 1
        elif action == 1:
            clusters = sorted({harness.shot_cluster, generator.randrange(NUM_CLUSTERS)})
            for target in clusters:
                for _ in range(4):
                    address = 128 * target + generator.randrange(128)
                    await harness.write_coefficient(address, harness.random_coefficient())
            await harness.commit_coefficients(clusters)
        elif action == 2:
            await harness.program_leakage(generator.sample(range(64), 6))
            await harness.commit_leakage()
        elif action == 3:
            await harness.set_temperatures([generator.randrange(4096) for _ in range(NUM_DOMAINS)])
            # the energy counters stop while ENABLE is low
            await harness.configure(R.PMC_GLB_CTRL, 0 if step % 12 == 9 else R.PMC_CTRL_ENABLE)
        elif action == 4:
            # thermal period of two intervals every other time
            await harness.configure(R.PMC_PWE_THERMAL, 2 if step % 12 == 4 else 1)
            await harness.configure(R.PMC_PWE_LEAK_AXIS, random_axis(generator))
            domain = generator.randrange(NUM_DOMAINS)
            await harness.configure(R.PMC_PWE_LEAK_SCALE(domain), generator.randrange(1 << 16))
            await harness.configure(R.PMC_PWE_UNCORE_DYN, generator.randrange(1 << 24))
        else:
            await harness.clear_counters()
            await harness.wait_commits()

    traffic.cancel()
    harness.advance()
    coverage = harness.boundary_coverage()
    outcomes = Counter(outcome for _, outcome, _ in harness.model.outcomes)
    LOG.info("boundary coverage %s, outcomes %s, intervals checked %d",
                  dict(coverage), dict(outcomes), len(harness.checked_intervals))
    for offset in (-1, 0, 1):
        if not coverage[offset]:
            harness.fail(f"no record completed at boundary offset {offset}")
    commit_edges = harness.commit_edge_coverage()
    LOG.info("records next to their cluster's commit boundary %s", dict(commit_edges))
    if not any(commit_edges[offset] for offset in (-1, 0)) or not any(commit_edges[offset] for offset in (1, 2)):
        harness.fail(f"no record on both sides of a coefficient commit boundary: {dict(commit_edges)}")
    for outcome in ("accepted", "duplicate", "late"):
        if not outcomes[outcome]:
            harness.fail(f"no {outcome} record in the run")
    if not harness.model.malformed:
        harness.fail("no malformed record in the run")
    if not harness.model.gaps:
        harness.fail("no gap counted in the run")
    if not harness.model.stale_boundaries:
        harness.fail("no core went stale in the run")
    if not {41, 42} <= distances:
        harness.fail(f"interval writes seen {sorted(distances)} cycles before a boundary, 41 and 42 wanted")
    lengths = [p.slot.length for p in harness.model.estimator.history]
    steps = {(new > old) - (new < old) for old, new in zip(lengths, lengths[1:])}
    if not {1, -1} <= steps:
        harness.fail(f"interval lengths in force {lengths}, expected changes both ways")
    harness.finish()


@cocotb.test()
async def estimator_reset_mid_traffic(dut):
    """Reset inside a record, beats right after it and a record in cycle 0."""
    harness = await bring_up(dut, seed=23, gap=0.1, clusters=[0, 5])
    traffic = cocotb.start_soon(harness.traffic(anomalies=False, boundary_shots=False))
    for _ in range(3):
        await after_publish(harness)
        await harness.check_interval(energy=True)

    # reset while a record is half sent
    while not (as_int(dut.tlm_tvalid_i) == 1 and as_int(dut.tlm_tready_o) == 1 and as_int(dut.tlm_tlast_i) == 0):
        await FallingEdge(dut.clk_i)
    traffic.cancel()
    await harness.reset()
    await harness.env.cycles(40)
    harness.advance()
    if not harness.model.malformed or harness.model.malformed[0] > 2:
        harness.fail(f"the tail of the cut record was not framed as malformed: {harness.model.malformed[:2]}")
    await harness.check_interval(energy=True)
    harness.stats["cut records"] += 1

    # second reset with a whole record waiting, so its first beat is in cycle 0
    await harness.env.telemetry.idle()
    await harness.env.cycles(8)
    core = harness.random.randrange(NUM_CORES)
    await harness.reset(before_release=lambda: harness.env.telemetry.send_nowait(core, 0, harness.deltas()))
    await harness.env.cycles(10)
    harness.advance()
    if not harness.model.outcomes or harness.model.outcomes[0][0] != 2:
        harness.fail(f"record queued during reset not completed in cycle 2: {harness.model.outcomes[:2]}")
    await harness.check_interval(energy=True)

    # the block works again after reset
    await harness.program_coefficients([0])
    await harness.program_leakage()
    await harness.configure(R.PMC_PWE_LEAK_AXIS, random_axis(harness.random))
    await harness.configure(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    await harness.commit_coefficients([0])
    await harness.commit_leakage()
    traffic = cocotb.start_soon(harness.traffic(anomalies=True, boundary_shots=False))
    for _ in range(5):
        await after_publish(harness)
        await harness.check_interval(energy=True)
    traffic.cancel()
    harness.finish()


# =============================================================================
# Operating point seen at the ports
# =============================================================================


@dataclass
class PortEvent:
    cycle: int
    kind: str
    domain: int
    value: int


class OperatingPointTracker:
    """Rail range of every domain from the regulator and divider ports, fed to the model.

    A request counts from the cycle in which it is queued. With the channel
    empty in cycle q, a request on the channel in q+1 was queued in q. A
    request loaded behind another one was queued at some cycle since the
    channel was last empty, so that domain's intervals over the window are
    not compared. A matching acknowledge in cycle a collapses the range from
    a+1, and the first one after reset makes the point known from a+2.
    """

    def __init__(self, harness: Harness, tables: dict[int, list[Row]]) -> None:
        self.harness = harness
        self.by_vid = {domain: {row.vid: row for row in rows} for domain, rows in tables.items()}
        self.ack_timeout: int | None = None
        self.events: list[PortEvent] = []
        self.inexact: list[tuple[int, int, int]] = []
        self.timed_out: list[tuple[int, int, int]] = []
        self._clear()
        self.task = cocotb.start_soon(self._run())

    def _clear(self) -> None:
        self.ranges = [RailRange() for _ in range(NUM_DOMAINS)]
        self.accepted: list[tuple[int, int, int] | None] = [None] * NUM_DOMAINS
        self.open_inexact: dict[int, int] = {}
        self.last_empty = -1

    # ---- queries ---------------------------------------------------------------

    def domain_events(self, domain: int, kinds: tuple[str, ...] | None = None) -> list[PortEvent]:
        return [e for e in self.events if e.domain == domain and (kinds is None or e.kind in kinds)]

    @staticmethod
    def span(inputs: PassInputs) -> tuple[int, int]:
        """First and boundary cycle of the interval that a pass summed."""
        return inputs.slot.end - inputs.slot.length + 1, inputs.slot.end

    def exact(self, domain: int, inputs: PassInputs) -> bool:
        """The domain's point is known at the ports for every cycle of the interval."""
        first, last = self.span(inputs)
        windows = self.inexact + [(d, start, self.harness.now) for d, start in self.open_inexact.items()]
        return not any(d == domain and start <= last and end >= first for d, start, end in windows)

    def kind(self, domain: int, inputs: PassInputs) -> str:
        """settled, one move, several moves or timed out, for the cycles of one interval."""
        first, last = self.span(inputs)
        if any(d == domain and start <= last and end >= first for d, start, end in self.timed_out):
            return "timed out"
        requests = [e for e in self.domain_events(domain, ("vr_request",)) if first <= e.cycle <= last + 1]
        moving = self.ranges_moving(domain, first)
        count = len(requests) + int(moving)
        return "settled" if count == 0 else "one move" if count == 1 else "several moves"

    def ranges_moving(self, domain: int, cycle: int) -> bool:
        """A request of the domain was on its way when the cycle began."""
        requests = [e.cycle for e in self.domain_events(domain, ("vr_request",)) if e.cycle <= cycle]
        acks = [e.cycle for e in self.domain_events(domain, ("vr_ack",)) if e.cycle < cycle]
        return bool(requests) and (not acks or max(requests) > max(acks))

    # ---- port sampling ---------------------------------------------------------

    def _row(self, domain: int, vid: int) -> Row:
        row = self.by_vid.get(domain, {}).get(vid)
        if row is None:
            self.harness.fail(f"domain {domain} rail request for VID {vid}, which its table does not hold")
            row = Row(vid, 0, 0, VSQ_UNKNOWN, VINV_UNKNOWN)
        return row

    def _apply(self, cycle: int, domain: int) -> None:
        span = self.ranges[domain]
        point = OperatingPoint(span.known, span.low.vid, span.low.vsq, span.low.vinv,
                               span.high.vid, span.high.vsq, span.high.vinv)
        self.harness.apply_oppoint(cycle, domain, point)

    async def _run(self) -> None:
        dut = self.harness.dut
        previous_valid = previous_accepted = False
        while True:
            await FallingEdge(dut.clk_i)
            if self.harness.cycle0 is None or self.harness.env.clock_reset.in_reset:
                previous_valid = previous_accepted = False
                self._clear()
                continue
            t = self.harness.now
            valid = as_int(dut.vr_req_valid_o) == 1
            ready = as_int(dut.vr_req_ready_i) == 1
            rail, vid, tag = as_int(dut.vr_req_rail_o), as_int(dut.vr_req_vid_o), as_int(dut.vr_req_tag_o)
            request_ok = valid and 0 <= rail < NUM_DOMAINS and vid >= 0 and tag >= 0
            accepting = request_ok and ready

            # acknowledge, compared with the request accepted before this cycle
            if as_int(dut.vr_ack_valid_i) == 1:
                self._acknowledge(t, as_int(dut.vr_ack_rail_i), as_int(dut.vr_ack_tag_i),
                                  accepting and rail == as_int(dut.vr_ack_rail_i))

            # a new request on the channel
            if request_ok and (not previous_valid or previous_accepted):
                self.events.append(PortEvent(t, "vr_request", rail, vid))
                span = self.ranges[rail]
                ends = (span.low, span.high)
                span.widen(self._row(rail, vid))
                if (span.low, span.high) != ends:
                    if previous_valid and span.known:
                        self.inexact.append((rail, self.last_empty, t - 1))
                    self._apply(t - 1, rail)
            if accepting:
                self.events.append(PortEvent(t, "vr_accept", rail, vid))
                self.accepted[rail] = (vid, tag, t)
            if not valid:
                self.last_empty = t
            previous_valid, previous_accepted = valid, accepting

            # divider handshakes
            requests, acks = max(as_int(dut.div_req_o), 0), max(as_int(dut.div_ack_i), 0)
            values, ack_values = as_int(dut.div_value_o), as_int(dut.div_ack_value_i)
            for domain in range(NUM_DOMAINS):
                if requests >> domain & 1:
                    self.events.append(PortEvent(t, "div_request", domain, (values >> 8 * domain) & 0xFF))
                if acks >> domain & 1:
                    self.events.append(PortEvent(t, "div_ack", domain, (ack_values >> 8 * domain) & 0xFF))

    def _acknowledge(self, t: int, rail: int, tag: int, newer_accepted: bool) -> None:
        newest = self.accepted[rail] if 0 <= rail < NUM_DOMAINS else None
        if newest is None or newest[1] != tag:
            self.events.append(PortEvent(t, "vr_ack_dropped", rail, tag))
            return
        vid, _, accepted_at = newest
        self.accepted[rail] = None
        self.events.append(PortEvent(t, "vr_ack", rail, vid))
        span = self.ranges[rail]
        if newer_accepted:
            # the newer request of the same cycle keeps the range open
            self.open_inexact.setdefault(rail, t)
            return
        if self.ack_timeout is not None and t > accepted_at + self.ack_timeout:
            self.timed_out.append((rail, accepted_at + self.ack_timeout + 1, t))
        if rail in self.open_inexact:
            self.inexact.append((rail, self.open_inexact.pop(rail), t + 1))
        span.collapse(self._row(rail, vid))
        if span.known:
            self._apply(t + 1, rail)
            return
        self._apply(t + 1, rail)
        span.known = True
        self._apply(t + 2, rail)


# =============================================================================
# Target 2: accuracy against the float64 model
# =============================================================================

TARGET_PERCENT = 0.25
SMALLEST_DYNAMIC = 1236
RESULTS_DIR = DV.parent / "build" / "top_estimator"

# LIM_CURRENT_NOW follows the publication by 12 cycles
CURRENT_DELAY = 12
CODE_TOLERANCE = 0.5 + 1e-9


def interval_current(inputs: PassInputs) -> int:
    """LIM_CURRENT_NOW of a published estimate: sum of power times the interval's 1/V."""
    total = sum((result.power >> 24) * vinv for result, vinv in zip(inputs.results, inputs.slot.vinv))
    return min(total >> 24, 0xFFFF)


class AccuracyMeter:
    """Relative error of every published domain power read back from the block."""

    def __init__(self, harness: Harness, name: str) -> None:
        self.harness = harness
        self.name = name
        self.worst = 0.0
        self.worst_case = ""
        self.samples = 0
        self.below_range = 0
        self.vsq_seen: set[int] = set()
        self.temperatures_seen: set[int] = set()
        self.excluded: list[tuple[int, int]] = []
        self.tracker: OperatingPointTracker | None = None
        self.kinds: Counter = Counter()
        self.kind_worst: dict[str, float] = {}
        self.currents = 0

    def pass_at(self, cycle: int):
        found = None
        for inputs in self.harness.model.estimator.history:
            if inputs.boundary + PUBLISH_DELAY <= cycle:
                found = inputs
        return found

    async def measure(self) -> None:
        """Read all nine powers, check them bit-exactly and against float64."""
        harness = self.harness
        words = []
        for domain in range(NUM_DOMAINS):
            low = await harness.read(R.PMC_PWE_POWER_LO(domain))
            high = await harness.read(R.PMC_PWE_POWER_HI(domain))
            words.append((domain, low, high))
        harness.advance()
        for domain, low, high in words:
            first = self.pass_at(harness.read_cycle(low))
            second = self.pass_at(harness.read_cycle(high))
            if first is None or first is not second:
                continue
            if any(start <= first.boundary and first.boundary - first.slot.length < end
                   for start, end in self.excluded):
                harness.stats["target2 intervals excluded (operating point moving)"] += 1
                continue
            if self.tracker is not None and not self.tracker.exact(domain, first):
                harness.stats["target2 powers not compared (request queued behind another)"] += 1
                continue
            kind = self.tracker.kind(domain, first) if self.tracker is not None else "settled"
            codes = estimator_float.code_errors(first)[:, domain]
            if codes.max() > CODE_TOLERANCE:
                harness.fail(f"interval {first.interval}: domain {domain} VSQ, VID, 1/V codes {codes} LSB "
                             f"from their float means")
            seen = high.rdata << 32 | low.rdata
            expected = first.results[domain].power
            if seen != expected:
                harness.fail(f"interval {first.interval}: domain {domain} power 0x{seen:013X}, expected 0x{expected:013X}")
            reference = estimator_float.domain_power(first)[domain]
            if reference < SMALLEST_DYNAMIC * estimator_float.ENERGY_LSB:
                self.below_range += 1
                if reference == 0 and seen != 0:
                    harness.fail(f"interval {first.interval}: domain {domain} power {seen} where the float model has 0")
                continue
            if seen == (1 << 52) - 1:
                continue
            error = abs(seen * estimator_float.ENERGY_LSB - reference) / reference
            self.samples += 1
            if error * 100 >= TARGET_PERCENT:
                harness.fail(f"interval {first.interval}: domain {domain} ({kind}) power {100 * error:.4f} % "
                             f"from float64, VSQ {first.slot.vsq[domain]}" + self.activity(domain, first))
            self.kinds[kind] += 1
            self.kind_worst[kind] = max(self.kind_worst.get(kind, 0.0), error)
            self.vsq_seen.add(first.slot.vsq[domain])
            self.temperatures_seen.add(first.temperature[domain])
            if error > self.worst:
                self.worst = error
                self.worst_case = (f"domain {domain} interval {first.interval} N {first.slot.length} "
                                   f"VSQ {first.slot.vsq[domain]} power {seen} ({kind})")
        if self.tracker is not None:
            await self.check_current()
        harness.env.watchdog.kick()

    def activity(self, domain: int, inputs: PassInputs) -> str:
        """Port events of the domain over the interval, relative to its first cycle."""
        if self.tracker is None:
            return ""
        first, last = self.tracker.span(inputs)
        events = [(e.cycle - first, e.kind, e.value) for e in self.tracker.domain_events(domain)
                  if e.cycle <= last + 1][-8:]
        return f", cycles {first}..{last}, last events {events}"

    async def check_current(self) -> None:
        """LIM_CURRENT_NOW from the published powers and the interval's 1/V of every domain."""
        harness = self.harness
        completion = await harness.read(R.PMC_LIM_CURRENT_NOW)
        harness.advance()
        sample = harness.read_cycle(completion)
        inputs = self.pass_at(sample - CURRENT_DELAY)
        if inputs is None or inputs is not self.pass_at(sample):
            return
        if not all(self.tracker.exact(domain, inputs) for domain in range(NUM_DOMAINS)):
            return
        expected = interval_current(inputs)
        if completion.rdata & 0xFFFF != expected:
            harness.fail(f"interval {inputs.interval}: LIM_CURRENT_NOW 0x{completion.rdata:04X}, "
                         f"expected 0x{expected:04X} from 1/V {inputs.slot.vinv}")
        self.currents += 1

    def report(self) -> str:
        percent = 100 * self.worst
        line = f"target2: worst relative error {percent:.4f} % over {self.samples} samples (make test)"
        print(line)
        LOG.info("%s; %s; worst at %s; %d values below the smallest dynamic estimate",
                                   self.name, line, self.worst_case, self.below_range)
        if self.tracker is not None:
            LOG.info("%s: powers by rail activity %s, worst %% by activity %s, currents compared %d",
                     self.name, dict(self.kinds),
                     {kind: round(100 * value, 5) for kind, value in self.kind_worst.items()}, self.currents)
        RESULTS_DIR.mkdir(parents=True, exist_ok=True)
        (RESULTS_DIR / f"{self.name}.txt").write_text(
            f"{line}\nvsq {min(self.vsq_seen, default=0)} {max(self.vsq_seen, default=0)} "
            f"{len(self.vsq_seen)}\ntemperature {min(self.temperatures_seen, default=0)} "
            f"{max(self.temperatures_seen, default=0)}\n")
        return line


def log_uniform(generator: random.Random, bits: int) -> int:
    return generator.randrange(1 << generator.randint(1, bits))


async def directed_traffic(harness: Harness, plan) -> None:
    """plan(number) gives the deltas of every core for the interval that ended."""
    dut = harness.dut
    source = harness.env.telemetry
    while True:
        await strobe(harness)
        number = as_int(dut.interval_number_o)
        for core, deltas in plan(number).items():
            source.send_nowait(core, number, deltas)


def random_plan(generator: random.Random, quiet_cluster: int | None = None):
    def plan(number: int) -> dict[int, list[int]]:
        records = {}
        for core in range(NUM_CORES):
            if quiet_cluster is not None and core // 8 == quiet_cluster:
                records[core] = [1] + [0] * 15 if core % 8 == 0 else [0] * 16
            else:
                records[core] = [log_uniform(generator, 12) for _ in range(NUM_EVENTS)]
        return records
    return plan


async def accuracy_setup(dut, seed: int) -> Harness:
    harness = Harness(dut, seed, 0.0)
    await harness.start()
    await harness.calibrate_sensors()
    await harness.program_coefficients(list(range(NUM_CLUSTERS)))
    # one coefficient LSB on event 0 of core 0, for the smallest estimate
    await harness.write_coefficient(0, 1)
    await harness.program_leakage()
    await harness.configure(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    await harness.commit_coefficients(list(range(NUM_CLUSTERS)))
    await harness.commit_leakage()
    return harness


async def accuracy_round(harness: Harness, meter: AccuracyMeter, length: int, intervals: int,
                         quiet_domain: int | None = None) -> None:
    await configure_round(harness, length, quiet_domain)
    for index in range(intervals):
        if index:
            await next_strobe(harness)
        await harness.env.cycles(45)
        await meter.measure()


async def configure_round(harness: Harness, length: int, quiet_domain: int | None = None) -> None:
    """New N, leakage axis and scales, uncore activity and temperatures, in force two boundaries on."""
    generator = harness.random
    await harness.configure(R.PMC_PWE_INTERVAL, length)
    await harness.configure(R.PMC_PWE_LEAK_AXIS, random_axis(generator))
    await harness.configure(R.PMC_PWE_UNCORE_DYN, log_uniform(generator, 24))
    for domain in range(NUM_DOMAINS):
        scale = 0 if domain == quiet_domain or generator.random() < 0.3 else log_uniform(generator, 16)
        await harness.configure(R.PMC_PWE_LEAK_SCALE(domain), scale)
    codes = [generator.choice((0, 4095, generator.randrange(4096))) for _ in range(NUM_DOMAINS)]
    await harness.set_temperatures(codes)
    # the new N applies after the divider and one boundary; the pass needs one more
    await next_strobe(harness, skip=2)


@cocotb.test()
async def target2_unknown_point(dut):
    """Accuracy at the reset operating point (1.2 V) over N, temperature and coefficients."""
    harness = await accuracy_setup(dut, seed=31)
    meter = AccuracyMeter(harness, "target2_unknown_point")
    traffic = cocotb.start_soon(directed_traffic(harness, random_plan(harness.random, quiet_cluster=0)))
    # N = 65,536 is measured in the voltage sweep
    for length in (256, 400, 1000, 4096, 300, 2000):
        await accuracy_round(harness, meter, length, 3, quiet_domain=0)
    traffic.cancel()
    meter.report()
    if meter.samples == 0:
        harness.fail("target 2: no sample measured")
    if meter.worst * 100 >= TARGET_PERCENT:
        harness.fail(f"target 2: worst relative error {100 * meter.worst:.4f} % at {meter.worst_case}")
    harness.finish()


# ---- P-state table for the voltage sweep ------------------------------------

PSTATE_ENTRIES = 32


def pstate_row(entry: int) -> tuple[int, int, int, int]:
    """VID, divider, V squared and 1/V of a table entry, 0.45 V to 1.2 V."""
    vid = round(150 * entry / (PSTATE_ENTRIES - 1))
    volts = 0.45 + 0.005 * vid
    return vid, entry + 1, round(volts * volts * 2 ** 15), round(2 ** 14 / volts)


async def program_pstates(harness: Harness) -> None:
    for domain in range(NUM_DOMAINS):
        for entry in range(PSTATE_ENTRIES):
            vid, divider, vsq, vinv = pstate_row(entry)
            await harness.write(R.PMC_PSTATE_W0(domain, entry), vid | divider << 8)
            await harness.write(R.PMC_PSTATE_W1(domain, entry), vsq | vinv << 16)
        harness.env.watchdog.kick()
    await harness.write(R.PMC_GLB_PST_COMMIT, (1 << NUM_DOMAINS) - 1)
    for _ in range(2000):
        done = await harness.read(R.PMC_GLB_PST_DONE)
        if done.rdata & 0x1FF == 0x1FF:
            return
        await harness.env.cycles(20)
    raise AssertionError("P-state commits not done; the operating point cannot be moved")


def pstate_rows() -> list[Row]:
    return [Row(vid, divider, 0, vsq, vinv) for vid, divider, vsq, vinv in map(pstate_row, range(PSTATE_ENTRIES))]


async def settle(harness: Harness, entries: list[int], rows: list[Row] | None = None, limit: int = 400_000) -> int:
    """Request entries, wait until every domain sits on its entry; return the cycle."""
    rows = rows or pstate_rows()
    start = harness.now
    for domain, entry in enumerate(entries):
        await harness.write(R.PMC_SEQ_REQUEST(domain), entry)
    while harness.now - start < limit:
        await harness.env.cycles(64)
        settled = True
        confirm = None
        for domain, entry in enumerate(entries):
            state = await harness.read(R.PMC_SEQ_STATE(domain))
            value = state.rdata
            vid = rows[entry].vid
            if not (value & R.PMC_SEQ_STATE_KNOWN and not value & R.PMC_SEQ_STATE_BUSY and value & 0x1F == entry
                    and (value >> 16) & 0xFF == vid and (value >> 24) & 0xFF == vid):
                settled = False
                break
            confirm = harness.read_cycle(state) if confirm is None else confirm
        harness.env.watchdog.kick()
        if settled:
            return confirm
    raise AssertionError(f"operating point did not settle on entries {entries} within {limit} cycles")


@cocotb.test()
async def target2_voltage_sweep(dut):
    """Accuracy over the P-state table's V squared values from 0.45 V to 1.2 V."""
    harness = await accuracy_setup(dut, seed=37)
    meter = AccuracyMeter(harness, "target2_voltage_sweep")
    meter.tracker = OperatingPointTracker(harness, {domain: pstate_rows() for domain in range(NUM_DOMAINS)})
    await program_pstates(harness)
    traffic = cocotb.start_soon(directed_traffic(harness, random_plan(harness.random, quiet_cluster=0)))

    rounds = [[(r * NUM_DOMAINS + d) % PSTATE_ENTRIES for d in range(NUM_DOMAINS)] for r in range(4)]
    rounds.append([0] * NUM_DOMAINS)
    for index, entries in enumerate(rounds):
        confirmed = await settle(harness, entries)
        length = 0x20000 if index == len(rounds) - 1 else (256, 1000, 400, 4096)[index % 4]
        await accuracy_round(harness, meter, length, 1 if length > 60000 else 3, quiet_domain=0)
        LOG.info("round %d entries %s settled at cycle %d", index, entries, confirmed)
    traffic.cancel()
    meter.report()
    if 6636 not in meter.vsq_seen or 47186 not in meter.vsq_seen:
        harness.fail(f"voltage sweep missed an end of the range: VSQ {sorted(meter.vsq_seen)}")
    if meter.worst * 100 >= TARGET_PERCENT:
        harness.fail(f"target 2: worst relative error {100 * meter.worst:.4f} % at {meter.worst_case}")
    harness.finish()


# ---- Rail moves inside intervals -------------------------------------------

ALERT_DOMAIN   = 4
NOMINAL_STEP   = 0x40
BUDGET_WEIGHT  = 0x1C71
BUDGET_CAP     = 0xFA00
FULL_BUDGET    = 0xFA00
TEMP_LIMIT_MAX = 0x7FF
MOVE_TIMEOUT   = 48


def rail_move_tables() -> dict[int, list[Row]]:
    """0.45 V to 1.2 V everywhere; only the alert domain's entries cost power, so only it drops on an alert."""
    tables = {}
    for domain in range(NUM_DOMAINS):
        step = NOMINAL_STEP if domain == ALERT_DOMAIN else 0
        tables[domain] = [Row(row.vid, row.divider, step * (entry + 1), row.vsq, row.vinv)
                          for entry, row in enumerate(pstate_rows())]
    return tables


async def commit_tables(harness: Harness, tables: dict[int, list[Row]]) -> None:
    for domain, rows in tables.items():
        for entry, row in enumerate(rows):
            word0, word1 = row.words()
            await harness.write(R.PMC_PSTATE_W0(domain, entry), word0)
            await harness.write(R.PMC_PSTATE_W1(domain, entry), word1)
        harness.env.watchdog.kick()
    mask = sum(1 << domain for domain in tables)
    await harness.write(R.PMC_GLB_PST_COMMIT, mask)
    for _ in range(2000):
        done = await harness.read(R.PMC_GLB_PST_DONE)
        if done.rdata & mask == mask:
            return
        await harness.env.cycles(20)
    raise AssertionError("P-state commits not done; the operating point cannot be moved")


async def commit_even_budget(harness: Harness) -> None:
    """Equal weights, no floors and a package budget held at 500 W by the minimum."""
    for domain in range(NUM_DOMAINS):
        await harness.write(R.PMC_BUD_WEIGHT(domain), BUDGET_WEIGHT)
        await harness.write(R.PMC_BUD_CAP(domain), BUDGET_CAP)
        await harness.write(R.PMC_BUD_FLOOR(domain), 0)
    await harness.write(R.PMC_GLB_TBL_COMMIT, R.PMC_TBL_BUDGET)
    for _ in range(2000):
        done = await harness.read(R.PMC_GLB_TBL_DONE)
        if done.rdata & R.PMC_TBL_BUDGET:
            break
        await harness.env.cycles(10)
    else:
        raise AssertionError("budget commit not done")
    await harness.write(R.PMC_LIM_MAX_BUDGET, FULL_BUDGET)
    await harness.write(R.PMC_LIM_MIN_BUDGET, FULL_BUDGET)
    await harness.write(R.PMC_LIM_ALERT_LEVEL, FULL_BUDGET)
    await harness.write(R.PMC_LIM_TEMP, TEMP_LIMIT_MAX)


async def settle_domains(harness: Harness, entries: dict[int, int], rows: list[Row],
                         limit: int = 100_000) -> int:
    """Wait until the named domains sit idle on their entries; return the cycle."""
    start = harness.now
    while harness.now - start < limit:
        await harness.env.cycles(16)
        for domain, entry in entries.items():
            value = (await harness.read(R.PMC_SEQ_STATE(domain))).rdata
            vid = rows[entry].vid
            if not (value & R.PMC_SEQ_STATE_KNOWN and not value & R.PMC_SEQ_STATE_BUSY and value & 0x1F == entry
                    and (value >> 16) & 0xFF == vid and (value >> 24) & 0xFF == vid):
                break
        else:
            return harness.now
        harness.env.watchdog.kick()
    raise AssertionError(f"domains {entries} did not settle within {limit} cycles")


class IntervalMeasurer:
    """Reads every publication while the stimulus runs."""

    def __init__(self, harness: Harness, meter: AccuracyMeter) -> None:
        self.harness = harness
        self.meter = meter
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self) -> None:
        while self.running:
            await strobe(self.harness)
            await self.harness.env.cycles(45)
            await self.meter.measure()

    async def stop(self) -> None:
        await next_strobe(self.harness, skip=1)
        self.running = False
        await self.task


async def single_moves(harness: Harness, entries: list[int], rows: list[Row], count: int) -> None:
    """One domain at a time moves to another entry, one selection per tick."""
    generator = harness.random
    for _ in range(count):
        domain = generator.randrange(NUM_DOMAINS)
        entry = generator.choice([e for e in range(PSTATE_ENTRIES) if e != entries[domain]])
        await strobe(harness)
        await harness.write(R.PMC_SEQ_REQUEST(domain), entry)
        entries[domain] = entry
        await settle_domains(harness, {domain: entry}, rows)
        harness.stats["single moves"] += 1


async def alert_moves(harness: Harness, entries: list[int], rows: list[Row], pulses: int) -> None:
    """Alert pulses inside one interval: the alert domain drops to entry 0 and returns each time."""
    await strobe(harness)
    harness.advance()
    length = harness.upcoming_boundary() - harness.now
    gap = max(length // (pulses + 1), 320)
    for _ in range(pulses):
        await harness.env.cycles(gap - 6)
        await harness.env.alert.pulse(4)
        harness.stats["alert pulses"] += 1
    await settle_domains(harness, {ALERT_DOMAIN: entries[ALERT_DOMAIN]}, rows)


async def timed_out_move(harness: Harness, tracker: OperatingPointTracker, entries: list[int], rows: list[Row],
                         hold: int, reissue: bool) -> None:
    """The regulator withholds one acknowledge past the timeout and for hold cycles more.

    With reissue the error is cleared while the acknowledge is still withheld,
    so the sequencer sends the request again with a new tag.
    """
    generator = harness.random
    regulator = harness.env.regulator
    domain = generator.choice([d for d in range(NUM_DOMAINS) if d != ALERT_DOMAIN])
    entry = generator.choice([e for e in range(PSTATE_ENTRIES) if abs(rows[e].vid - rows[entries[domain]].vid) > 30])
    await harness.write(R.PMC_SEQ_ACK_TIMEOUT, MOVE_TIMEOUT)
    tracker.ack_timeout = MOVE_TIMEOUT
    regulator.withhold_ack.add(domain)
    await strobe(harness)
    await harness.write(R.PMC_SEQ_REQUEST(domain), entry)
    entries[domain] = entry
    bit = 1 << (R.PMC_SEQ_ERR_ACK_LSB + domain)
    for _ in range(4000):
        if (await harness.read(R.PMC_SEQ_ERROR)).rdata & bit:
            break
        await harness.env.cycles(8)
    else:
        raise AssertionError(f"domain {domain}: no acknowledge timeout while the acknowledge was withheld")
    await harness.env.cycles(hold)
    if reissue:
        await harness.write(R.PMC_SEQ_ERROR, bit)
        await harness.env.cycles(hold // 2)
    regulator.withhold_ack.discard(domain)
    await harness.env.cycles(64)
    await harness.write(R.PMC_SEQ_ERROR, bit)
    await harness.write(R.PMC_SEQ_ACK_TIMEOUT, R.PMC_SEQ_TIMEOUT_RESET)
    await settle_domains(harness, {domain: entry}, rows)
    tracker.ack_timeout = None
    harness.stats["timed-out moves" + (" sent again" if reissue else "")] += 1


@cocotb.test()
async def target2_rail_moves(dut):
    """Accuracy over intervals with one rail move, several moves and a timed-out move."""
    harness = await accuracy_setup(dut, seed=53)
    meter = AccuracyMeter(harness, "target2_rail_moves")
    tables = rail_move_tables()
    rows = tables[0]
    tracker = OperatingPointTracker(harness, tables)
    meter.tracker = tracker
    await commit_even_budget(harness)
    await commit_tables(harness, tables)
    traffic = cocotb.start_soon(directed_traffic(harness, random_plan(harness.random, quiet_cluster=0)))

    entries = [harness.random.randrange(1, PSTATE_ENTRIES) for _ in range(NUM_DOMAINS)]
    entries[ALERT_DOMAIN] = PSTATE_ENTRIES - 1
    for domain, entry in enumerate(entries):
        await harness.write(R.PMC_SEQ_REQUEST(domain), entry)
    await settle_domains(harness, dict(enumerate(entries)), rows)

    for index, length in enumerate((4096, 1000, 400, 256)):
        await configure_round(harness, length, quiet_domain=0)
        measurer = IntervalMeasurer(harness, meter)
        await single_moves(harness, entries, rows, 5)
        for _ in range(3):
            await alert_moves(harness, entries, rows, max(1, min(3, length // 320 - 1)))
        for reissue in (False, True):
            await timed_out_move(harness, tracker, entries, rows, hold=length // 2 + 100, reissue=reissue)
        await single_moves(harness, entries, rows, 2)
        await measurer.stop()
        LOG.info("round %d N %d entries %s, %d samples so far", index, length, entries, meter.samples)
    traffic.cancel()
    meter.report()
    for kind in ("settled", "one move", "several moves", "timed out"):
        if not meter.kinds[kind]:
            harness.fail(f"target 2: no power checked over an interval with the rail {kind}")
    if meter.currents == 0:
        harness.fail("target 2: no LIM_CURRENT_NOW compared")
    if meter.worst * 100 >= TARGET_PERCENT:
        harness.fail(f"target 2: worst relative error {100 * meter.worst:.4f} % at {meter.worst_case}")
    harness.finish()
