# =============================================================================
# evt_tests.py : cocotb tests of the telemetry ingest unit
# =============================================================================

from __future__ import annotations

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from evt_model import NUM_CORES, EvtInputs, EvtModel

CLOCK_NS = 2.5


def field(value: int, lsb: int, bits: int) -> int:
    return (value >> lsb) & ((1 << bits) - 1)


def unpack_status(value: int) -> dict:
    return {
        "collecting": field(value, 227, 8),
        "accepted": field(value, 195, 32),
        "duplicate": field(value, 163, 32),
        "late": field(value, 131, 32),
        "gap": field(value, 99, 32),
        "malformed": field(value, 67, 32),
        "stale": field(value, 3, 64),
        "error_event": field(value, 2, 1),
        "gap_event": field(value, 1, 1),
        "stale_event": field(value, 0, 1),
    }


class Bench:
    def __init__(self, dut, seed: int) -> None:
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = EvtModel()
        self.beats: list[tuple[int, int, int, int]] = []
        self.current: tuple[int, int, int, int] | None = None
        self.interval = 120
        self.until_boundary = self.interval
        self.number = 0
        self.collecting: int | None = None
        self.sent: set[int] = set()
        self.ready_rate = 1.0
        self.idle_rate = 0.2
        self.fault_rate = 0.2
        self.skips = 3
        self.silent: set[int] = set()
        self.previous_stale = 0
        self.cycle = 0
        self.seen = {"accepted": 0, "fifo_full": 0, "stale_event": 0, "gap_event": 0}
        self.errors: list[str] = []

    async def start(self) -> None:
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())
        await self.reset(3)

    async def reset(self, cycles: int) -> None:
        dut = self.dut
        dut.rst_ni.value = 0
        dut.tlm_tvalid_i.value = 0
        dut.timebase_i.value = 0
        dut.record_ready_i.value = 0
        dut.clear_i.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.model.reset()
        self.previous_stale = 0
        self.collecting = None
        self.until_boundary = self.interval

    def check(self, condition: bool, message: str) -> None:
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            assert len(self.errors) < 10, "\n".join(self.errors)

    # ---- records -------------------------------------------------------------

    def queue_record(self) -> None:
        rng = self.rng
        if self.collecting is None:
            core, number = rng.randrange(NUM_CORES), rng.getrandbits(8)
        else:
            talking = [k for k in range(NUM_CORES) if k not in self.silent]
            remaining = [k for k in talking if k not in self.sent]
            core = rng.choice(remaining) if remaining and rng.random() < 0.9 else rng.choice(talking)
            self.sent.add(core)
            number = self.collecting
        data = [rng.getrandbits(64) for _ in range(3)]
        beats = [(data[j], int(j == 2), core, number) for j in range(3)]
        if rng.random() < self.fault_rate:
            fault = rng.choice(["late", "ahead", "early", "missing", "tid", "tuser", "duplicate"])
            if fault == "late":
                beats = [(d, l, c, (n - rng.randint(1, 128)) & 0xFF) for d, l, c, n in beats]
            elif fault == "ahead":
                beats = [(d, l, c, (n + rng.randint(1, 127)) & 0xFF) for d, l, c, n in beats]
            elif fault == "early":
                beats = beats[: rng.randint(1, 2)]
                beats[-1] = (beats[-1][0], 1, core, number)
            elif fault == "missing":
                extra = rng.randint(1, 3)
                beats = [(d, 0, c, n) for d, _, c, n in beats] + [
                    (rng.getrandbits(64), int(j == extra - 1), core, number) for j in range(extra)
                ]
            elif fault == "tid":
                j = rng.randint(1, 2)
                beats[j] = (beats[j][0], beats[j][1], (core + 1) % NUM_CORES, number)
            elif fault == "tuser":
                j = rng.randint(1, 2)
                beats[j] = (beats[j][0], beats[j][1], core, (number + 1) & 0xFF)
            elif fault == "duplicate":
                self.beats += beats
        self.beats += beats

    # ---- one cycle -------------------------------------------------------------

    async def step(self, clear: int = 0) -> None:
        dut = self.dut
        rng = self.rng

        if self.current is None and len(self.beats) < 3 and rng.random() < 0.5:
            self.queue_record()
        if self.current is None and self.beats and rng.random() > self.idle_rate:
            self.current = self.beats.pop(0)

        boundary = int(self.until_boundary == 0)
        inputs = EvtInputs(
            tvalid=int(self.current is not None),
            tdata=self.current[0] if self.current else rng.getrandbits(64),
            tlast=self.current[1] if self.current else rng.getrandbits(1),
            tid=self.current[2] if self.current else rng.randrange(NUM_CORES),
            tuser=self.current[3] if self.current else rng.getrandbits(8),
            boundary=boundary,
            number=self.number,
            record_ready=int(rng.random() < self.ready_rate),
            clear=clear,
        )
        dut.tlm_tvalid_i.value = inputs.tvalid
        dut.tlm_tdata_i.value = inputs.tdata
        dut.tlm_tlast_i.value = inputs.tlast
        dut.tlm_tid_i.value = inputs.tid
        dut.tlm_tuser_i.value = inputs.tuser
        dut.timebase_i.value = (boundary << 10) | (rng.getrandbits(2) << 8 if boundary else 0) | self.number
        dut.record_ready_i.value = inputs.record_ready
        dut.clear_i.value = clear

        await ReadOnly()
        out = self.model.step(inputs)
        self.check(int(dut.tlm_tready_o.value) == out.tready, f"tready {int(dut.tlm_tready_o.value)} != {out.tready}")
        self.check(int(dut.record_valid_o.value) == out.record_valid, "record_valid")
        if out.record_valid:
            self.check(int(dut.record_o.value) == out.record, "record contents")
        status = unpack_status(int(dut.status_o.value))
        self.check(status["collecting"] == out.collecting, "collecting")
        for name, count in out.counts.items():
            self.check(status[name] == count, f"{name} {status[name]} != {count}")
        self.check(status["stale"] == out.stale, "stale flags")
        for name in ("error_event", "gap_event"):
            self.check(status[name] == getattr(out, name), name)

        # TLM_STALE only for a core whose flag was clear in the cycle before
        stale_event = int(bool(out.stale_event) and (out.stale & ~self.previous_stale) != 0)
        self.check(status["stale_event"] == stale_event, f"stale_event {status['stale_event']} != {stale_event}")
        self.previous_stale = out.stale

        self.seen["accepted"] += out.accepted
        self.seen["fifo_full"] += int(not out.tready)
        self.seen["stale_event"] += stale_event
        self.seen["gap_event"] += out.gap_event

        if out.beat:
            self.current = None
        if boundary:
            self.until_boundary = self.interval + rng.randint(-20, 20)
            self.pending_collect = self.number
            self.number = (self.number + 1) & 0xFF
        else:
            self.until_boundary -= 1
        if boundary:
            self.collecting = self.pending_collect
            self.sent.clear()
            # a core that skips an interval now and then
            for core in rng.sample(range(NUM_CORES), self.skips):
                self.sent.add(core)

        self.cycle += 1
        await RisingEdge(dut.clk_i)

    async def run(self, cycles: int) -> None:
        for _ in range(cycles):
            await self.step(clear=int(self.rng.random() < 0.002))
        assert not self.errors, "\n".join(self.errors)


def seed_of(name: str) -> int:
    return int(os.environ.get("PMC_SEED", "1")) * 1000 + sum(map(ord, name))


@cocotb.test()
async def random_stream(dut):
    """Good, late, ahead, duplicate and malformed records with random gaps."""
    bench = Bench(dut, seed_of("random_stream"))
    await bench.start()
    await bench.run(12000)
    assert bench.seen["accepted"] > 100 and bench.seen["gap_event"] > 0 and bench.seen["stale_event"] > 0


@cocotb.test()
async def backpressure(dut):
    """The estimator side stalls, so the FIFO fills and TREADY falls."""
    bench = Bench(dut, seed_of("backpressure"))
    await bench.start()
    bench.ready_rate = 0.2
    bench.idle_rate = 0.0
    bench.fault_rate = 0.0
    await bench.run(6000)
    assert bench.seen["fifo_full"] > 50


@cocotb.test()
async def reset_mid_stream(dut):
    """Reset in mid-record, then a beat in the first cycle after reset."""
    bench = Bench(dut, seed_of("reset_mid_stream"))
    await bench.start()
    for _ in range(5):
        await bench.run(bench.rng.randint(200, 900))
        await bench.reset(bench.rng.randint(1, 4))
        # the beat of cycle 0 is taken, and the record is late
        bench.current = (0x1234, 0, 5, 0)
        bench.beats = [(0x5678, 0, 5, 0), (0x9ABC, 1, 5, 0)]
        bench.idle_rate = 0.0
        for _ in range(3):
            await bench.step()
        bench.idle_rate = 0.2
        assert not bench.errors, "\n".join(bench.errors)
        assert bench.model.counts["late"] == 1
    await bench.run(2000)


@cocotb.test()
async def silent_core(dut):
    """A core that stays silent raises TLM_STALE once, and again after it talks."""
    bench = Bench(dut, seed_of("silent_core"))
    await bench.start()
    bench.interval = 700
    bench.until_boundary = 700
    bench.fault_rate = 0.0
    bench.skips = 0
    bench.silent = {7}

    # the first boundary only opens a collection
    while bench.collecting is None:
        await bench.step()
    for _ in range(6 * 720):
        await bench.step()
    assert not bench.errors, "\n".join(bench.errors)
    assert bench.model.stale[7] and sum(bench.model.stale) == 1
    assert bench.seen["stale_event"] == 1

    # one whole interval with a record from core 7, then silent again
    bench.silent = set()
    for _ in range(2):
        number = bench.number
        while bench.number == number:
            await bench.step()
    bench.silent = {7}
    for _ in range(4 * 720):
        await bench.step()
    assert not bench.errors, "\n".join(bench.errors)
    assert bench.seen["stale_event"] == 2
