# =============================================================================
# tsn_tests.py : cocotb tests of the thermal sensing unit
# =============================================================================

from __future__ import annotations

import os
import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from tsn_model import (
    NUM_SENSORS,
    PORT_DOMAINS,
    SAMPLES,
    SENSORS_PER_DOMAIN,
    TEMP_MAX,
    TsnConfig,
    TsnInputs,
    TsnModel,
    TsnOutputs,
    signed,
)

CLOCK_NS = 2.5
INTERVAL = 256

# ---- Port packing ------------------------------------------------------------


def pack_cfg(cfg: TsnConfig) -> int:
    return (
        ((cfg.hot_set & 0xFFF) << 44)
        | ((cfg.hot_clear & 0xFFF) << 32)
        | ((cfg.critical & 0xFFF) << 20)
        | ((cfg.slope_gain & 0xFFFF) << 4)
        | (cfg.slope_shift & 0xF)
    )


def pack_timebase(boundary: int, tick: int, thermal: int, number: int) -> int:
    return (boundary << 10) | (tick << 9) | (thermal << 8) | (number & 0xFF)


def pack_table(valid: int, write: int, address: int, data: int) -> int:
    return (valid << 45) | (write << 44) | ((address & 0xFFF) << 32) | (data & 0xFFFF_FFFF)


def unpack_thermal(value: int) -> dict:
    def field(lsb: int, bits: int) -> int:
        return (value >> lsb) & ((1 << bits) - 1)

    return {
        "period": field(237, 1),
        "hot": [field(228 + d, 1) for d in range(PORT_DOMAINS)],
        "temp": [signed(field(120 + 12 * d, 12), 12) for d in range(PORT_DOMAINS)],
        "predicted": [signed(field(12 + 12 * d, 12), 12) for d in range(PORT_DOMAINS)],
        "hottest": signed(field(0, 12), 12),
    }


def record_word(sensor: int, raw: int, rng: random.Random | None = None) -> int:
    noise = 0
    if rng is not None:
        noise = (rng.getrandbits(8) << 24) | (rng.getrandbits(4) << 12)
    return noise | ((sensor & 0xFF) << 16) | (raw & 0xFFF)


# ---- Bench -------------------------------------------------------------------


class Bench:
    def __init__(self, dut, seed: int) -> None:
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TsnModel()
        self.cfg = TsnConfig()
        self.rst_n = 0
        self.cycle = 0
        self.record: int | None = None
        self.table: tuple[int, int, int] | None = None
        self.table_answered = False
        self.clear = 0
        self.interval = INTERVAL
        self.interval_count = 0
        self.interval_number = 0
        self.thermal_chance = 1.0
        self.stats = {
            "accepted": 0,
            "bad": 0,
            "publish": 0,
            "hot_event": 0,
            "trip_cycles": 0,
            "table_reads": 0,
            "table_writes": 0,
        }
        self.hot_log: list[list[int]] = []

    async def start(self) -> None:
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())
        self.dut.rst_ni.value = 0
        self._drive(TsnInputs())
        for _ in range(3):
            await RisingEdge(self.dut.clk_i)
        self.model.reset()

    # ---- Stimulus helpers ------------------------------------------------------

    def offer(self, sensor: int, raw: int) -> bool:
        if self.record is not None:
            return False
        self.record = record_word(sensor, raw, self.rng)
        return True

    def request(self, write: int, address: int, data: int = 0) -> bool:
        if self.table is not None:
            return False
        self.table = (write, address, data)
        self.table_answered = False
        return True

    # ---- One cycle ---------------------------------------------------------------

    def _drive(self, inputs: TsnInputs) -> None:
        dut = self.dut
        dut.ths_tvalid_i.value = inputs.tvalid
        dut.ths_tdata_i.value = inputs.tdata
        dut.timebase_i.value = pack_timebase(inputs.boundary, self.rng.getrandbits(1), inputs.thermal, self.interval_number)
        dut.cfg_i.value = pack_cfg(inputs.cfg)
        dut.table_i.value = pack_table(inputs.table_valid, inputs.table_write, inputs.table_address, inputs.table_data)
        dut.clear_i.value = inputs.clear

    async def run(self, cycles: int, stimulus=None) -> None:
        for _ in range(cycles):
            await self.step(stimulus)

    async def step(self, stimulus=None) -> None:
        dut = self.dut
        await RisingEdge(dut.clk_i)
        self.clear = 0
        if stimulus is not None:
            stimulus(self)

        boundary = thermal = 0
        if self.rst_n:
            if self.interval_count == self.interval - 1:
                boundary = 1
                thermal = int(self.rng.random() < self.thermal_chance)
        inputs = TsnInputs(cfg=replace(self.cfg), clear=self.clear, boundary=boundary, thermal=thermal)
        if self.record is not None:
            inputs.tvalid = 1
            inputs.tdata = self.record
        elif self.rng.random() < 0.5:
            inputs.tdata = self.rng.getrandbits(32)
        if self.table is not None and not self.table_answered and self.rst_n:
            inputs.table_valid = 1
            inputs.table_write, inputs.table_address, inputs.table_data = self.table
        dut.rst_ni.value = self.rst_n
        self._drive(inputs)

        await ReadOnly()
        expected = self.model.outputs(self.rst_n)
        actual = self._sample()
        self._compare(expected, actual)

        # handshakes seen in this cycle
        if inputs.tvalid and actual.tready:
            self.record = None
            self.stats["accepted"] += 1
            if ((inputs.tdata >> 16) & 0xFF) >= NUM_SENSORS:
                self.stats["bad"] += 1
        if self.table is not None and actual.table_ready and self.rst_n:
            self.stats["table_writes" if self.table[0] else "table_reads"] += 1
            self.table = None
        if not self.rst_n:
            self.table = None
        if actual.period:
            self.stats["publish"] += 1
            self.hot_log.append(list(actual.hot))
        self.stats["hot_event"] += actual.hot_event
        self.stats["trip_cycles"] += actual.crit_trip

        if self.rst_n:
            self.model.step(inputs)
            if boundary:
                self.interval_number = (self.interval_number + 1) & 0xFF
            self.interval_count = (self.interval_count + 1) % self.interval
        else:
            self.interval_count = 0
            self.interval_number = 0
        self.cycle += 1

    def _sample(self) -> TsnOutputs:
        dut = self.dut
        table = int(dut.table_o.value)
        status = int(dut.status_o.value)
        thermal = unpack_thermal(int(dut.thermal_o.value))
        crit = int(dut.crit_trip_o.value)
        if ((status >> 3) & 1) != crit:
            raise AssertionError(f"cycle {self.cycle}: status critical {(status >> 3) & 1} differs from crit_trip_o {crit}")
        return TsnOutputs(
            tready=int(dut.ths_tready_o.value),
            table_ready=(table >> 32) & 1,
            table_data=table & 0xFFFF_FFFF,
            crit_trip=crit,
            bad_index=(status >> 4) & 0xFFFF_FFFF,
            bad_index_event=(status >> 2) & 1,
            critical_event=(status >> 1) & 1,
            hot_event=status & 1,
            period=thermal["period"],
            hot=thermal["hot"],
            temp=thermal["temp"],
            predicted=thermal["predicted"],
            hottest=thermal["hottest"],
        )

    def _compare(self, expected: TsnOutputs, actual: TsnOutputs) -> None:
        problems = []
        for name in expected.__dataclass_fields__:
            want = getattr(expected, name)
            got = getattr(actual, name)
            if name == "table_data" and not expected.table_ready:
                continue
            if want != got:
                problems.append(f"{name}: expected {want}, got {got}")
        if problems:
            raise AssertionError(f"cycle {self.cycle} (rst_n {self.rst_n}): " + "; ".join(problems))

    def report(self) -> None:
        self.dut._log.info("stats %s, forwarded %d, filled %d", self.stats, self.model.forwarded, self.model.filled)


def seed_of(name: str) -> int:
    return int(os.environ.get("PMC_SEED", "1")) * 1000 + sum(map(ord, name))


# ---- Stimulus pieces -----------------------------------------------------------


class SensorPlant:
    """Per-sensor raw codes that drift, so domain maxima and slopes move."""

    def __init__(self, rng: random.Random, base: int, spread: int) -> None:
        self.rng = rng
        self.raw = [max(0, min(4095, base + rng.randint(-spread, spread))) for _ in range(NUM_SENSORS)]

    def next(self, sensor: int, step: int = 24) -> int:
        self.raw[sensor] = max(0, min(4095, self.raw[sensor] + self.rng.randint(-step, step)))
        return self.raw[sensor]


def random_cal_word(rng: random.Random, extremes: bool = True) -> int:
    choice = rng.random()
    if extremes and choice < 0.1:
        gain = rng.choice([0, 0xFFFF, 0x1000])
        offset = rng.choice([0x800, 0x7FF, 0])
    else:
        gain = rng.randint(0x0C00, 0x1400)
        offset = rng.randint(-64, 64) & 0xFFF
    noise = rng.getrandbits(4) << 28
    return noise | (offset << 16) | gain


# ---- Tests -----------------------------------------------------------------------


@cocotb.test()
async def random_traffic(dut):
    """Random records, bad indices, calibration access, clears and periods."""
    bench = Bench(dut, seed_of("random_traffic"))
    rng = bench.rng
    plant = SensorPlant(rng, 780, 80)
    bench.cfg = TsnConfig(hot_set=800, hot_clear=760, critical=2047, slope_gain=0x8000, slope_shift=0)
    bench.thermal_chance = 0.7
    await bench.start()
    bench.rst_n = 1

    def stimulus(b: Bench) -> None:
        if rng.random() < 0.8:
            if rng.random() < 0.05:
                b.offer(rng.randint(NUM_SENSORS, 255), rng.getrandbits(12))
            elif rng.random() < 0.02:
                b.offer(rng.randrange(NUM_SENSORS), rng.choice([0, 4095]))
            else:
                sensor = rng.randrange(NUM_SENSORS)
                b.offer(sensor, plant.next(sensor))
        if rng.random() < 0.03:
            if rng.random() < 0.5:
                b.request(1, rng.choice([rng.randrange(NUM_SENSORS), rng.randint(NUM_SENSORS, 4095)]), random_cal_word(rng))
            else:
                b.request(0, rng.choice([rng.randrange(NUM_SENSORS), rng.randint(NUM_SENSORS, 4095)]))
        if rng.random() < 0.01:
            b.clear = 1
        if rng.random() < 0.002:
            b.cfg = replace(b.cfg, slope_gain=rng.getrandbits(16), slope_shift=rng.getrandbits(4))

    await bench.run(8000, stimulus)
    bench.report()
    stats = bench.stats
    assert stats["accepted"] > 2500 and stats["bad"] > 50
    assert stats["publish"] >= 15 and stats["hot_event"] > 0
    assert stats["table_writes"] > 20 and stats["table_reads"] > 20
    assert bench.model.forwarded > 0


@cocotb.test()
async def back_to_back_sensor(dut):
    """Runs of records for one sensor in consecutive slots, then pairs."""
    bench = Bench(dut, seed_of("back_to_back_sensor"))
    rng = bench.rng
    bench.cfg = TsnConfig(hot_set=600, hot_clear=500, critical=2047, slope_gain=0xFFFF, slope_shift=1)
    await bench.start()
    bench.rst_n = 1
    state = {"n": 0}

    def stimulus(b: Bench) -> None:
        n = state["n"]
        if n < 400:
            sensor = 37 % NUM_SENSORS
        elif n < 1200:
            sensor = rng.choice([5, 6])
        else:
            sensor = rng.randrange(NUM_SENSORS)
        if b.offer(sensor, rng.randint(200, 1200)):
            state["n"] += 1
        if rng.random() < 0.01:
            b.request(1, sensor, random_cal_word(rng))

    await bench.run(4000, stimulus)
    bench.report()
    assert bench.model.forwarded > 500
    assert bench.stats["accepted"] > 1900


@cocotb.test()
async def calibration_access(dut):
    """Table reads and writes at the ends of the range, against records."""
    bench = Bench(dut, seed_of("calibration_access"))
    rng = bench.rng
    bench.cfg = TsnConfig(critical=2047)
    await bench.start()
    bench.rst_n = 1
    addresses = [0, 1, 142, 143, 144, 145, 255, 256, 4095]
    script = []
    for address in addresses:
        script.append((1, address, random_cal_word(rng)))
        script.append((0, address, 0))
    for address in addresses:
        script.append((0, address, 0))
    state = {"index": 0}

    def stimulus(b: Bench) -> None:
        if state["index"] < len(script) and b.request(*script[state["index"]]):
            write, address, _ = script[state["index"]]
            state["index"] += 1
            # a record of the written sensor in the same cycle as the request
            if write and address < NUM_SENSORS:
                b.offer(address, rng.getrandbits(12))
                return
        b.offer(rng.choice([0, 1, 142, 143, 144]), rng.getrandbits(12))

    await bench.run(400, stimulus)
    bench.report()
    assert state["index"] == len(script)
    assert bench.stats["table_writes"] == len(addresses)


@cocotb.test()
async def short_period(dut):
    """Thermal period of one interval at N = 256 under full traffic."""
    bench = Bench(dut, seed_of("short_period"))
    rng = bench.rng
    plant = SensorPlant(rng, 700, 200)
    bench.cfg = TsnConfig(hot_set=820, hot_clear=700, critical=2047, slope_gain=0x4000, slope_shift=2)
    bench.interval = 256
    bench.thermal_chance = 1.0
    await bench.start()
    bench.rst_n = 1

    def stimulus(b: Bench) -> None:
        sensor = rng.randrange(NUM_SENSORS)
        b.offer(sensor, plant.next(sensor, 60))

    await bench.run(256 * 20 + 10, stimulus)
    bench.report()
    assert bench.stats["publish"] == 20


@cocotb.test()
async def hot_hysteresis(dut):
    """Domain 3, or the last one of a reduced unit, walks across the set and clear thresholds."""
    bench = Bench(dut, seed_of("hot_hysteresis"))
    rng = bench.rng
    bench.cfg = TsnConfig(hot_set=800, hot_clear=720, critical=2047)
    await bench.start()
    bench.rst_n = 1
    # Each level is held for two periods, so the second boundary of a pair
    # sees settled filters: above set, between, below clear, between, at set,
    # at clear, one below clear.
    levels = [820, 760, 700, 760, 800, 720, 719]
    domain = min(3, (NUM_SENSORS - 1) // SENSORS_PER_DOMAIN)
    state = {"sensor": 0}

    def stimulus(b: Bench) -> None:
        period = b.cycle // INTERVAL
        level = levels[min(period // 2, len(levels) - 1)]
        sensor = SENSORS_PER_DOMAIN * domain + state["sensor"] % SENSORS_PER_DOMAIN
        if b.offer(sensor, level):
            state["sensor"] += 1

    await bench.run(INTERVAL * 2 * len(levels) + 16, stimulus)
    bench.report()
    settled = [hot[domain] for hot in bench.hot_log[1::2]]
    dut._log.info("domain %d hot at settled boundaries %s", domain, settled)
    assert settled == [1, 1, 0, 0, 1, 1, 0]
    assert all(hot[d] == 0 for hot in bench.hot_log for d in range(PORT_DOMAINS) if d != domain)


@cocotb.test()
async def critical_trip_holds(dut):
    """Trip, then cold traffic, table writes, clears, a raised threshold and reset."""
    bench = Bench(dut, seed_of("critical_trip_holds"))
    rng = bench.rng
    bench.cfg = TsnConfig(hot_set=800, hot_clear=720, critical=900)
    await bench.start()
    bench.rst_n = 1
    phase = {"hot": True, "sent": 0}

    # A full history of hot records trips whatever the sensor held before and
    # whatever calibration the random table writes left, down to a gain of 0.75.
    def stimulus(b: Bench) -> None:
        if phase["hot"] and phase["sent"] < SAMPLES and b.cycle >= 900:
            phase["sent"] += b.offer(min(100, NUM_SENSORS - 1), 1400)
        else:
            b.offer(rng.randrange(NUM_SENSORS), rng.randint(100, 600))
        if rng.random() < 0.02:
            b.request(1, rng.randrange(NUM_SENSORS), random_cal_word(rng, extremes=False))
        if rng.random() < 0.02:
            b.clear = 1

    await bench.run(900, stimulus)
    assert bench.model.trip == 0
    await bench.run(300, stimulus)
    assert bench.model.trip == 1 and int(dut.crit_trip_o.value) == 1
    phase["hot"] = False
    trip_before = bench.stats["trip_cycles"]
    bench.cfg = replace(bench.cfg, critical=TEMP_MAX)
    await bench.run(1500, stimulus)
    assert bench.stats["trip_cycles"] - trip_before == 1500

    # reset in mid traffic clears the trip and it stays low on cold data
    bench.rst_n = 0
    await bench.run(3, stimulus)
    assert int(dut.crit_trip_o.value) == 0
    bench.rst_n = 1
    bench.cfg = replace(bench.cfg, critical=900)
    trip_before = bench.stats["trip_cycles"]
    await bench.run(1000, stimulus)
    assert bench.stats["trip_cycles"] == trip_before
    bench.report()


@cocotb.test()
async def threshold_lowered(dut):
    """A lowered critical threshold trips on values already held."""
    bench = Bench(dut, seed_of("threshold_lowered"))
    rng = bench.rng
    bench.cfg = TsnConfig(critical=2047)
    await bench.start()
    bench.rst_n = 1

    def stimulus(b: Bench) -> None:
        b.offer(rng.randrange(16, 32) % NUM_SENSORS, rng.randint(300, 500))

    await bench.run(600, stimulus)
    assert bench.model.trip == 0
    bench.cfg = replace(bench.cfg, critical=signed(0x800, 12))
    await bench.run(4)
    assert bench.model.trip == 1
    bench.report()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Resets of random length under traffic, with access right after each."""
    bench = Bench(dut, seed_of("reset_mid_traffic"))
    rng = bench.rng
    plant = SensorPlant(rng, 800, 120)
    bench.cfg = TsnConfig(hot_set=820, hot_clear=780, critical=1000, slope_gain=0x2000, slope_shift=0)
    bench.thermal_chance = 0.8
    await bench.start()
    bench.rst_n = 1
    state = {"released": 0, "first_cycle_accepts": 0}

    def stimulus(b: Bench) -> None:
        if b.rst_n == 0:
            if rng.random() < 0.4:
                b.rst_n = 1
                state["released"] += 1
                b.offer(rng.randrange(NUM_SENSORS), 500)
                b.request(rng.getrandbits(1), rng.randrange(NUM_SENSORS), random_cal_word(rng))
            return
        if rng.random() < 0.003:
            b.rst_n = 0
            return
        sensor = rng.randrange(NUM_SENSORS)
        b.offer(sensor, plant.next(sensor, 40))
        if rng.random() < 0.03:
            b.request(rng.getrandbits(1), rng.randrange(NUM_SENSORS), random_cal_word(rng))

    await bench.run(9000, stimulus)
    bench.report()
    assert state["released"] >= 10
    assert bench.stats["publish"] >= 10
