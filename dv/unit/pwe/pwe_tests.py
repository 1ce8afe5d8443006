# =============================================================================
# pwe_tests.py : cocotb tests of the power estimator unit
# =============================================================================

from __future__ import annotations

import dataclasses
import os
import random
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from pwe_model import (
    BYPASSED,
    NUM_CLUSTERS,
    NUM_CORES,
    NUM_DOMAINS,
    NUM_EVENTS,
    LeakAxis,
    OpPoint,
    PweConfig,
    PweModel,
    domain_pass,
    factor,
    float_power,
    interval_mean,
    released_pass,
)

CLOCK_NS = 2.5
# one coefficient LSB times one event at 0.45 V and N = 65,536, in watts
SMALLEST_ESTIMATE = 2.0**-40 * 6636 / 32768 * 400e6 / 65536 * (1 - 1e-9)
COPY_BOUND = 4000
# answer bounds of the estimator specification, in cycles after the request
TABLE_READ_BOUND = 5
TABLE_WRITE_BOUND = 10
# done of the i-th of the clusters committed at boundary b, no copy running at b
COPY_FIRST_BOUND = 211
COPY_NEXT_BOUND = 209
# the bank flips two cycles after the boundary that applies the commit
FLIP_DELAY = 2
REPORT = Path(__file__).resolve().parents[3] / "build" / "unit_pwe" / "accuracy.txt"

# 0.45 V and 1.2 V, V squared U1.15 and 1/V U2.14 as the P-state table gives them
VSQ_045, VSQ_120 = 6636, 47186
VINV_045, VINV_120 = 36409, 13653


def row_point(vid: int) -> tuple[int, int, int]:
    """VID, V squared and 1/V of a table row at 0.45 V + 5 mV per VID code."""
    volts = 0.45 + 0.005 * vid
    return vid, min(round(volts * volts * 32768), 0xFFFF), min(round(16384 / volts), 0xFFFF)


# ---- Port packing ------------------------------------------------------------


def pack(fields: list[tuple[int, int]]) -> int:
    """Pack (value, width) pairs, first pair in the most significant bits."""
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def pack_array(values: list[int], width: int) -> int:
    return sum((v & ((1 << width) - 1)) << (width * i) for i, v in enumerate(values))


def pack_cfg(cfg: PweConfig) -> int:
    return pack(
        [
            (cfg.interval_len, 17),
            (cfg.tick_len, 9),
            (cfg.thermal_len, 9),
            (cfg.uncore_dyn, 24),
            (cfg.axis.temp_base, 12),
            (cfg.axis.temp_shift, 4),
            (cfg.axis.vid_base, 8),
            (cfg.axis.vid_shift, 3),
            (pack_array(cfg.leak_scale, 16), 144),
        ]
    )


def pack_record(core: int, number: int, deltas: list[int]) -> int:
    return pack([(core, 6), (number, 8), (pack_array(deltas, 12), 192)])


def pack_oppoints(points: list[OpPoint]) -> int:
    return pack_array(
        [
            pack(
                [
                    (p.known, 1),
                    (p.vid_low, 8),
                    (p.vsq_low, 16),
                    (p.vinv_low, 16),
                    (p.vid_high, 8),
                    (p.vsq_high, 16),
                    (p.vinv_high, 16),
                ]
            )
            for p in points
        ],
        81,
    )


def pack_thermal(temps: list[int]) -> int:
    return pack_array(temps, 12) << 120


def pack_cores(cores: list[tuple[int, int, int]]) -> int:
    return pack_array(
        [pack([(regulating, 1), (vid, 8), (charge, 8)]) for regulating, vid, charge in cores], 17
    )


def pack_table(valid: int, write: int, address: int, data: int) -> int:
    return pack([(valid, 1), (write, 1), (address, 12), (data, 32)])


def field(value: int, lsb: int, bits: int) -> int:
    return (value >> lsb) & ((1 << bits) - 1)


def unpack_record(value: int) -> tuple[int, int, list[int]]:
    return field(value, 200, 6), field(value, 192, 8), [field(value, 12 * e, 12) for e in range(NUM_EVENTS)]


def unpack_estimate(value: int) -> dict:
    return {
        "valid": field(value, 1037, 1),
        "tick": field(value, 1036, 1),
        "number": field(value, 1028, 8),
        "power": [field(value, 560 + 52 * d, 52) for d in range(NUM_DOMAINS)],
        "energy": [field(value, 200 + 40 * d, 40) for d in range(NUM_DOMAINS)],
        "vinv": [field(value, 56 + 16 * d, 16) for d in range(NUM_DOMAINS)],
        "package": field(value, 0, 56),
    }


# ---- Bench -------------------------------------------------------------------


class Bench:
    def __init__(self, dut, seed: int, chain: bool = False) -> None:
        self.dut = dut
        self.chain = chain
        self.stream: list[tuple[int, int, int, int]] = []
        self.rng = random.Random(seed)
        self.model = PweModel()
        self.cfg = PweConfig()
        self.enable = 1
        self.oppoints = [OpPoint.settled(1, 150, VSQ_120, VINV_120) for _ in range(NUM_DOMAINS)]
        self.temps = [0] * NUM_DOMAINS
        self.cores = list(BYPASSED)
        # charge driven per core, None for the VID driven in the cycle before
        self.charges: list[int | None] = [None] * NUM_CORES
        self.previous_vids = [0] * NUM_CORES
        self.driven_cores = [(0, 0, 0)] * NUM_CORES
        self.core_rate = 0.0
        self.core_hook = None
        self.leak_shadow = [0] * 64
        self.leak_commit = 0
        self.coef_commit = [0] * NUM_CLUSTERS
        self.flipped_at: dict[int, int] = {}
        self.copy_deadline: dict[int, int] = {}
        self.copy_answers: list[tuple[int, int]] = []
        self.table_waits = {"read": 0, "write": 0}
        self.table_ops: list[tuple[str, int, int]] = []
        self.table_active: tuple[str, int, int] | None = None
        self.table_start = 0
        self.table_gap = 0
        self.record_queue: list[tuple[int, int, list[int]]] = []
        self.record_gap = 0
        self.record_spacing = 3
        self.record_rate = 0.5
        self.collecting: int | None = None
        self.sent: set[int] = set()
        self.send_fraction = 0.9
        self.point_rate = 0.01
        self.single_event = False
        self.boundary_at: int | None = None
        self.boundary_number = 0
        self.cycle = 0
        self.published = 0
        self.errors: list[str] = []
        self.estimates: dict[int, dict] = {}
        self.boundaries: dict[int, int] = {}

    # ---- set-up --------------------------------------------------------------

    async def start(self) -> None:
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())
        await self.reset(4)

    async def reset(self, cycles: int) -> None:
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        # the cycle that follows is cycle 0
        dut.rst_ni.value = 1
        self.model.reset()
        self.boundary_at = None
        self.estimates.clear()
        self.boundaries.clear()
        self.record_queue.clear()
        self.stream.clear()
        self.table_active = None
        self.table_ops.clear()
        self.coef_commit = [0] * NUM_CLUSTERS
        self.leak_commit = 0
        self.flipped_at.clear()
        self.collecting = None
        self.sent.clear()

    def drive_idle(self) -> None:
        dut = self.dut
        dut.enable_i.value = self.enable
        dut.cfg_i.value = pack_cfg(self.cfg)
        if self.chain:
            dut.tlm_tvalid_i.value = 0
            dut.tlm_tdata_i.value = 0
            dut.tlm_tlast_i.value = 0
            dut.tlm_tid_i.value = 0
            dut.tlm_tuser_i.value = 0
        else:
            dut.record_valid_i.value = 0
            dut.record_i.value = 0
        dut.oppoint_i.value = pack_oppoints(self.oppoints)
        dut.thermal_i.value = pack_thermal(self.temps)
        dut.ldo_core_i.value = pack_cores([(0, 0, 0)] * NUM_CORES)
        dut.leak_table_i.value = pack_array(self.leak_shadow, 16)
        dut.leak_commit_i.value = 0
        dut.coef_commit_i.value = 0
        dut.table_i.value = 0

    def check(self, condition: bool, message: str) -> None:
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            assert len(self.errors) < 20, "\n".join(self.errors)

    # ---- stimulus ------------------------------------------------------------

    def random_oppoint(self) -> OpPoint:
        """A settled point or, one time in three, a range with its two rows."""
        low = self.rng.randint(0, 150)
        high = low if self.rng.random() < 0.67 else self.rng.randint(low, 150)
        point = OpPoint.moving(row_point(low), row_point(high))
        point.known = int(self.rng.random() > 0.05)
        return point

    def random_core(self) -> tuple[int, int]:
        """Regulating three times in five, at any VID including codes above 150."""
        vid = self.rng.choice([0, 150, 255, self.rng.randint(0, 150)])
        return int(self.rng.random() < 0.6), vid

    def random_config(self) -> None:
        self.cfg.uncore_dyn = self.rng.choice([0, 1, self.rng.getrandbits(24), (1 << 24) - 1])
        self.cfg.axis = LeakAxis(
            temp_base=self.rng.randint(-400, 400) & 0xFFF,
            temp_shift=self.rng.randint(0, 8),
            vid_base=self.rng.randint(0, 60),
            vid_shift=self.rng.randint(0, 5),
        )
        self.cfg.leak_scale = [self.rng.choice([0, 1, 0x1000, self.rng.getrandbits(16)]) for _ in range(NUM_DOMAINS)]

    def queue_records(self) -> None:
        """Offer records for the interval being collected, as pmc_evt would."""
        if self.collecting is None:
            return
        if self.rng.random() > self.record_rate or self.record_gap > 0:
            return
        remaining = [k for k in range(NUM_CORES) if k not in self.sent]
        if not remaining:
            return
        core = self.rng.choice(remaining)
        self.sent.add(core)
        if self.rng.random() > self.send_fraction:
            return
        style = self.rng.random()
        if style < 0.1:
            deltas = [4095] * NUM_EVENTS
        elif style < 0.2:
            deltas = [0] * NUM_EVENTS
            deltas[self.rng.randrange(NUM_EVENTS)] = 1
        else:
            deltas = [self.rng.getrandbits(12) for _ in range(NUM_EVENTS)]
        self.record_queue.append((core, self.collecting, deltas))

    def queue_stream(self) -> None:
        """Cores send their records as three beats, with late and duplicate ones."""
        if self.collecting is None or len(self.stream) > 6 or self.rng.random() > self.record_rate:
            return
        remaining = [k for k in range(NUM_CORES) if k not in self.sent]
        if not remaining:
            return
        core = self.rng.choice(remaining)
        self.sent.add(core)
        if self.rng.random() > self.send_fraction:
            return
        number = self.collecting
        roll = self.rng.random()
        if roll < 0.05:
            number = (number - 1) & 0xFF
        elif roll < 0.1:
            self.sent.discard(core)
        deltas = [self.rng.getrandbits(12) for _ in range(NUM_EVENTS)]
        word = pack_array(deltas, 12)
        for j in range(3):
            self.stream.append(((word >> (64 * j)) & ((1 << 64) - 1), int(j == 2), core, number))

    def queue_single_event(self) -> None:
        """Core 0 reports one event, every other core reports none."""
        self.sent = set(range(NUM_CORES))
        self.record_queue = []
        for core in range(NUM_CORES):
            deltas = [0] * NUM_EVENTS
            if core == 0:
                deltas[0] = 1
            self.record_queue.append((core, self.collecting, deltas))

    def next_table_request(self) -> tuple[int, int, int, int]:
        if self.table_active is None and self.table_gap == 0 and self.table_ops:
            self.table_active = self.table_ops.pop(0)
            self.table_start = self.cycle
        if self.table_active is None:
            return 0, 0, 0, 0
        kind, address, data = self.table_active
        return 1, int(kind == "write"), address, data

    def queue_coefficients(self, cluster: int, mode: str = "random") -> None:
        for index in range(128):
            if mode == "max":
                value = 0xFFFF
            elif mode == "one":
                value = 1
            else:
                value = self.rng.choice([0, 1, 0xFFFF, self.rng.getrandbits(16)])
            self.table_ops.append(("write", cluster * 128 + index, value))

    # ---- one cycle -------------------------------------------------------------

    async def step(self) -> None:
        dut = self.dut

        # stimulus of this cycle
        if self.rng.random() < self.point_rate:
            d = self.rng.randrange(NUM_DOMAINS)
            self.oppoints[d] = self.random_oppoint()
        if self.rng.random() < 0.005:
            self.temps[self.rng.randrange(NUM_DOMAINS)] = self.rng.randint(-2048, 2047)
        if self.rng.random() < self.core_rate:
            self.cores[self.rng.randrange(NUM_CORES)] = self.random_core()
        if self.core_hook is not None:
            self.core_hook(self)

        record = None
        if self.chain:
            self.queue_stream()
        else:
            if self.record_gap > 0:
                self.record_gap -= 1
            self.queue_records()
            if self.record_queue and self.record_gap == 0:
                record = self.record_queue.pop(0)
                self.record_gap = self.record_spacing
        table_valid, table_write, table_address, table_data = self.next_table_request()
        self.driven_cores = [
            (regulating, vid, self.previous_vids[k] if self.charges[k] is None else self.charges[k])
            for k, (regulating, vid) in enumerate(self.cores)
        ]
        self.previous_vids = [vid for _, vid in self.cores]

        dut.enable_i.value = self.enable
        dut.cfg_i.value = pack_cfg(self.cfg)
        dut.oppoint_i.value = pack_oppoints(self.oppoints)
        dut.thermal_i.value = pack_thermal(self.temps)
        dut.ldo_core_i.value = pack_cores(self.driven_cores)
        dut.leak_table_i.value = pack_array(self.leak_shadow, 16)
        dut.leak_commit_i.value = self.leak_commit
        dut.coef_commit_i.value = pack_array(self.coef_commit, 1)
        if self.chain:
            beat = self.stream[0] if self.stream and self.rng.random() < 0.8 else None
            dut.tlm_tvalid_i.value = int(beat is not None)
            if beat is not None:
                dut.tlm_tdata_i.value, dut.tlm_tlast_i.value, dut.tlm_tid_i.value, dut.tlm_tuser_i.value = beat
        else:
            dut.record_valid_i.value = int(record is not None)
            dut.record_i.value = pack_record(*record) if record else 0
        dut.table_i.value = pack_table(table_valid, table_write, table_address, table_data)

        await ReadOnly()

        # outputs of this cycle
        if self.chain:
            if beat is not None and int(dut.tlm_tready_o.value):
                self.stream.pop(0)
            ready = int(dut.u_pwe.record_ready_o.value)
            if int(dut.u_pwe.record_valid_i.value) and ready:
                record = unpack_record(int(dut.u_pwe.record_i.value))
        else:
            ready = int(dut.record_ready_o.value)
        timebase = int(dut.timebase_o.value)
        estimate = unpack_estimate(int(dut.estimate_o.value))
        status = int(dut.status_o.value)
        coef_rsp = int(dut.coef_commit_o.value)
        leak_rsp = int(dut.leak_commit_o.value)
        table_rsp = int(dut.table_o.value)

        coef_done = [field(coef_rsp, 3 * c + 2, 1) for c in range(NUM_CLUSTERS)]
        self.check(all(field(coef_rsp, 3 * c, 2) == 0 for c in range(NUM_CLUSTERS)), "coef refused or failed")
        self.check(field(leak_rsp, 0, 2) == 0, "leak refused or failed")
        if record is not None:
            self.check(ready == 1, "record not taken")

        out = self.model.step(
            self.cfg,
            self.enable,
            self.oppoints,
            self.temps,
            self.coef_commit,
            coef_done,
            self.leak_commit,
            self.leak_shadow,
            record if (record is not None and ready) else None,
            self.driven_cores,
        )

        # time base and status
        self.check(field(timebase, 10, 1) == out.boundary, f"boundary {field(timebase, 10, 1)} != {out.boundary}")
        self.check(field(timebase, 9, 1) == out.tick, "tick")
        self.check(field(timebase, 8, 1) == out.thermal, "thermal")
        self.check(field(timebase, 0, 8) == out.number, f"number {field(timebase, 0, 8)} != {out.number}")
        self.check(field(status, 17, 17) == out.interval_len, f"interval_len {field(status, 17, 17)} != {out.interval_len}")
        self.check(field(status, 0, 9) == out.domain_valid, f"domain_valid {field(status, 0, 9):x} != {out.domain_valid:x}")
        self.check(field(status, 9, 8) == out.estimate.number, "status number")
        self.check(field(leak_rsp, 2, 1) == out.leak_done, "leak done")

        # estimate
        self.check(estimate["valid"] == out.valid, f"estimate valid {estimate['valid']} != {out.valid}")
        expected = out.estimate
        if estimate["valid"]:
            self.published += 1
            self.estimates[estimate["number"]] = estimate
        if field(timebase, 10, 1):
            self.boundaries[field(timebase, 0, 8)] = self.cycle
        self.check(estimate["number"] == expected.number, "estimate number")
        self.check(estimate["tick"] == expected.tick, "estimate tick")
        self.check(estimate["power"] == expected.power, f"power {estimate['power']} != {expected.power}")
        self.check(estimate["energy"] == expected.energy, f"energy {estimate['energy']} != {expected.energy}")
        self.check(estimate["vinv"] == expected.vinv, "vinv")
        self.check(estimate["package"] == expected.package, "package power")

        # commits
        for c in range(NUM_CLUSTERS):
            if coef_done[c]:
                self.check(self.coef_commit[c] == 1 and c in self.flipped_at, f"unexpected done {c}")
                if c in self.copy_deadline:
                    deadline = self.copy_deadline.pop(c)
                    self.check(self.cycle <= deadline, f"done of cluster {c} in {self.cycle}, bound {deadline}")
                    self.copy_answers.append((c, deadline - self.cycle))
                self.coef_commit[c] = 0
                self.flipped_at.pop(c, None)
                self.model.copy_done(c)
        busy = bool(self.flipped_at)
        flipped = [c for c in range(NUM_CLUSTERS) if self.model.copy_running[c] and c not in self.flipped_at]
        for rank, c in enumerate(flipped):
            self.flipped_at[c] = self.cycle
            if not busy:
                boundary = self.cycle - FLIP_DELAY
                self.copy_deadline[c] = boundary + COPY_FIRST_BOUND + COPY_NEXT_BOUND * rank
        for c in range(NUM_CLUSTERS):
            if c in self.flipped_at:
                self.check(self.cycle - self.flipped_at[c] < COPY_BOUND, f"copy of cluster {c} never ends")
        if out.leak_done:
            self.leak_commit = 0

        # table bus
        if self.table_gap > 0:
            self.table_gap -= 1
        if self.table_active is not None:
            kind, address, data = self.table_active
            bound = TABLE_WRITE_BOUND if kind == "write" else TABLE_READ_BOUND
            self.check(self.cycle - self.table_start <= bound, f"table {kind} waits over {bound} cycles")
            if field(table_rsp, 32, 1):
                wait = self.cycle - self.table_start
                self.table_waits[kind] = max(self.table_waits[kind], wait)
                if kind == "write":
                    self.model.table_write(address, data)
                else:
                    expected_word = self.model.table_read(address)
                    self.check(
                        expected_word is None or field(table_rsp, 0, 32) == expected_word,
                        f"table read {address}: {field(table_rsp, 0, 32):#x} != {expected_word}",
                    )
                self.table_active = None
                self.table_gap = 1

        # collecting interval as pmc_evt sees it, two cycles late at most
        if out.boundary:
            self.boundary_at = self.cycle
            self.boundary_number = out.number
        delay = 0 if self.chain else 1
        if self.boundary_at is not None and self.cycle == self.boundary_at + delay:
            self.collecting = self.boundary_number
            self.sent.clear()
            self.record_queue = [r for r in self.record_queue if r[1] == self.collecting]
            if self.single_event:
                self.queue_single_event()

        self.cycle += 1
        await RisingEdge(dut.clk_i)

    async def run(self, cycles: int) -> None:
        for _ in range(cycles):
            await self.step()
        assert not self.errors, "\n".join(self.errors)

    async def run_until(self, condition, limit: int) -> None:
        for _ in range(limit):
            await self.step()
            if condition():
                break
        else:
            raise AssertionError(f"condition not reached in {limit} cycles")
        assert not self.errors, "\n".join(self.errors)

    # ---- helpers -------------------------------------------------------------

    async def load_all_coefficients(self, mode: str = "random") -> None:
        for c in range(NUM_CLUSTERS):
            self.queue_coefficients(c, mode)
        await self.run_until(lambda: not self.table_ops and self.table_active is None, 20000)

    async def commit(self, clusters: list[int], leak: bool = False) -> None:
        for c in clusters:
            self.coef_commit[c] = 1
        if leak:
            self.leak_commit = 1
        await self.run_until(lambda: not any(self.coef_commit) and not self.leak_commit, 300000)

    def seed_leak_table(self, mode: str = "random") -> None:
        if mode == "max":
            self.leak_shadow = [0xFFFF] * 64
        else:
            self.leak_shadow = [self.rng.choice([0, 1, 0xFFFF, self.rng.getrandbits(16)]) for _ in range(64)]


def seed_of(name: str) -> int:
    return int(os.environ.get("PMC_SEED", "1")) * 1000 + sum(map(ord, name))


# ---- Tests -------------------------------------------------------------------


@cocotb.test()
async def random_traffic(dut):
    """Records, operating points, leakage and coefficient commits under traffic."""
    bench = Bench(dut, seed_of("random_traffic"))
    await bench.start()
    bench.random_config()
    await bench.run(900)
    await bench.load_all_coefficients()
    bench.seed_leak_table()
    await bench.commit(list(range(NUM_CLUSTERS)), leak=True)
    await bench.run(2500)

    # recommit two clusters under traffic, with reads of the shadow in between
    for c in (2, 5):
        bench.queue_coefficients(c)
    for _ in range(40):
        bench.table_ops.append(("read", bench.rng.randrange(1024), 0))
    await bench.run_until(lambda: not bench.table_ops and bench.table_active is None, 20000)
    bench.random_config()
    await bench.commit([2, 5])
    for _ in range(40):
        bench.table_ops.append(("read", bench.rng.randrange(1024), 0))
    bench.seed_leak_table()
    await bench.commit([], leak=True)
    await bench.run(3000)
    assert bench.published >= 10, f"only {bench.published} estimates published"


@cocotb.test()
async def copy_under_table_traffic(dut):
    """Eight clusters committed together under records and back-to-back table reads."""
    bench = Bench(dut, seed_of("copy_under_table_traffic"))
    await bench.start()
    bench.cfg.interval_len = 256
    bench.record_rate = 1.0
    await bench.load_all_coefficients()
    for round_index in range(3):
        for _ in range(3000):
            bench.table_ops.append(("read", bench.rng.randrange(1024), 0))
        await bench.run(bench.rng.randint(0, 255))
        await bench.commit(list(range(NUM_CLUSTERS)))
        bench.table_ops.clear()
        await bench.run_until(lambda: bench.table_active is None, 100)

    # writes of clusters 0 to 3 while the copies of clusters 4 to 7 run
    for c in range(4):
        bench.queue_coefficients(c)
    await bench.run(bench.rng.randint(0, 255))
    await bench.commit(list(range(4, NUM_CLUSTERS)))
    await bench.run_until(lambda: not bench.table_ops and bench.table_active is None, 20000)
    await bench.commit(list(range(4)))
    await bench.run(600)
    assert len(bench.copy_answers) >= 28, f"only {len(bench.copy_answers)} copies timed"
    dut._log.info(f"longest table waits {bench.table_waits}, "
                  f"least copy slack {min(slack for _, slack in bench.copy_answers)} cycles")
    # records alone delay a write to a+8 at most, so a longer wait was behind the copy
    assert bench.table_waits["write"] > 8, "no table write waited behind a copy access"


@cocotb.test()
async def interval_changes(dut):
    """N changed in both directions under traffic, with T and H changes."""
    bench = Bench(dut, seed_of("interval_changes"))
    await bench.start()
    bench.random_config()
    await bench.load_all_coefficients()
    bench.seed_leak_table()
    await bench.commit(list(range(NUM_CLUSTERS)), leak=True)
    for length, tick, thermal in ((256, 3, 2), (2000, 1, 5), (300, 2, 1), (257, 256, 1), (1200, 4, 3), (256, 1, 1)):
        bench.cfg.interval_len = length
        bench.cfg.tick_len = tick
        bench.cfg.thermal_len = thermal
        await bench.run(bench.rng.randint(30, 600))
        await bench.run(3 * length + 200)
    # out-of-range values are clamped
    bench.cfg.interval_len = 5
    bench.cfg.tick_len = 0
    await bench.run(1200)
    bench.cfg.interval_len = 100000 & 0x1FFFF
    await bench.run(500)
    assert bench.model.n in (256, 65536)


@cocotb.test()
async def commit_at_every_phase(dut):
    """Coefficient commits requested at many phases of the interval, back to back."""
    bench = Bench(dut, seed_of("commit_at_every_phase"))
    await bench.start()
    bench.cfg.interval_len = 256
    bench.record_rate = 1.0
    await bench.load_all_coefficients()
    await bench.commit(list(range(NUM_CLUSTERS)))
    for round_index in range(6):
        clusters = bench.rng.sample(range(NUM_CLUSTERS), bench.rng.randint(1, NUM_CLUSTERS))
        for c in clusters:
            bench.queue_coefficients(c)
        await bench.run_until(lambda: not bench.table_ops and bench.table_active is None, 30000)
        await bench.run(bench.rng.randint(0, 255))
        await bench.commit(clusters)
    await bench.run(1000)


@cocotb.test()
async def enable_and_unknown_point(dut):
    """Valid follows enable, and an unknown operating point uses the conservative ends."""
    bench = Bench(dut, seed_of("enable_and_unknown_point"))
    await bench.start()
    bench.enable = 0
    await bench.load_all_coefficients()
    await bench.commit(list(range(NUM_CLUSTERS)))
    bench.point_rate = 0.0
    for d in range(NUM_DOMAINS):
        bench.oppoints[d] = OpPoint.settled(0, 10, VSQ_045, VINV_045)
    await bench.run(1500)
    bench.enable = 1
    for d in range(NUM_DOMAINS):
        bench.oppoints[d] = OpPoint.settled(1, 0, VSQ_045, VINV_045)
    await bench.run(1500)
    assert bench.published >= 2


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-traffic and in mid-copy, then a table write in cycle 0."""
    bench = Bench(dut, seed_of("reset_mid_traffic"))
    await bench.start()
    bench.random_config()
    await bench.load_all_coefficients()
    await bench.commit(list(range(NUM_CLUSTERS)))
    await bench.run(1234)
    for c in range(NUM_CLUSTERS):
        bench.queue_coefficients(c)
    await bench.run_until(lambda: not bench.table_ops and bench.table_active is None, 30000)
    bench.coef_commit = [1] * NUM_CLUSTERS
    await bench.run_until(lambda: any(bench.model.copy_running), 2000)
    await bench.run(5)
    await bench.reset(3)

    # RAM contents are kept but unknown to the model, so every entry is written again
    bench.table_ops.append(("write", 5, 0x1234))
    bench.table_ops.append(("read", 5, 0))
    await bench.run(600)
    await bench.load_all_coefficients()
    await bench.commit(list(range(NUM_CLUSTERS)))
    await bench.run(2000)
    assert bench.published >= 3


# ---- Rail moves inside an interval ---------------------------------------------

Segment = tuple[int, OpPoint]


def settled_at(vid: int) -> OpPoint:
    return OpPoint.settled(1, *row_point(vid))


def range_of(low: int, high: int) -> OpPoint:
    return OpPoint.moving(row_point(low), row_point(high))


def segment_totals(segments: list[Segment]) -> tuple[int, int, int]:
    """Sums of V squared, VID and 1/V over the cycles of the segments."""
    totals = [0, 0, 0]
    for cycles, point in segments:
        for kind, value in enumerate(point.charged()):
            totals[kind] += cycles * value
    return tuple(totals)


def point_at(segments: list[Segment], cycle: int) -> OpPoint:
    for cycles, point in segments:
        if cycle < cycles:
            return point
        cycle -= cycles
    raise AssertionError("segments shorter than the interval")


async def show_point_effects(bench: Bench) -> None:
    """Uncore power shows V squared and a leakage table shows the VID of every domain."""
    bench.point_rate = 0.0
    bench.random_config()
    bench.cfg.uncore_dyn = 0xFFFFFF
    bench.cfg.axis = LeakAxis(temp_base=0xF80, temp_shift=8, vid_base=0, vid_shift=4)
    bench.cfg.leak_scale = [0x1000] * NUM_DOMAINS
    bench.leak_shadow = [0x0400 + 0x0100 * (i % 8) for i in range(64)]
    await bench.commit([], leak=True)


async def next_interval(bench: Bench) -> tuple[int, int]:
    """Run to the first cycle of an interval and return its number and length."""
    await bench.run_until(lambda: bench.model.remaining == bench.model.n - 1, 70000)
    return bench.model.current, bench.model.n


async def drive_interval(bench: Bench, plans: dict[int, list[Segment]]) -> tuple[int, int, dict]:
    """Drive one whole interval, each planned domain through its segments, and
    return the interval's number, its length and the planned sums per domain."""
    number, n = bench.model.current, bench.model.n
    for d, segments in plans.items():
        assert sum(cycles for cycles, _ in segments) == n, f"domain {d}: plan is not {n} cycles"
    for cycle in range(n):
        for d, segments in plans.items():
            bench.oppoints[d] = point_at(segments, cycle)
        await bench.step()
    assert bench.boundaries.get(number) == bench.cycle - 1, f"interval {number} did not end after {n} cycles"
    totals = {d: segment_totals(segments) for d, segments in plans.items()}
    return number, n, totals


def check_interval(bench: Bench, number: int, n: int, totals: dict) -> None:
    """Published 1/V of interval number against the rule, its own N and Q."""
    estimate = bench.estimates.get(number)
    assert estimate is not None, f"interval {number} not published"
    recorded = [entry for entry in bench.model.interval_sums if entry[0] == number][-1]
    assert recorded[1] == n
    for d, total in totals.items():
        assert recorded[2][d] == total, f"interval {number} domain {d}: driven sums {recorded[2][d]} != plan {total}"
        expected = interval_mean(total[2], factor(n))
        assert estimate["vinv"][d] == expected, (
            f"interval {number} domain {d}: 1/V {estimate['vinv'][d]} != {expected}"
        )
        # within half an LSB of the exact mean of one end
        assert abs(2 * n * estimate["vinv"][d] - total[2]) <= n, f"interval {number} domain {d}: not the mean"


async def publish(bench: Bench, number: int) -> None:
    await bench.run_until(lambda: number in bench.estimates, 3 * 65536)


@cocotb.test()
async def interval_with_one_move(dut):
    """One rail move per domain, at every phase of the interval, in both directions."""
    bench = Bench(dut, seed_of("interval_with_one_move"))
    await bench.start()
    rng = bench.rng
    await show_point_effects(bench)
    for n in (400, 1000):
        bench.cfg.interval_len = n
        await bench.run_until(lambda: bench.model.n == n, 4000)
        start = [rng.randint(0, 150) for _ in range(NUM_DOMAINS)]
        end = [rng.randint(0, 150) for _ in range(NUM_DOMAINS)]
        low, high = sorted(rng.sample(range(151), 2))
        start[0], end[0] = low, high
        start[1], end[1] = high, low
        end[2] = start[2]
        # raise, lower, no move, from the first cycle, into the boundary cycle, one cycle, random
        moves = [(n // 3, n // 4), (n // 2, n // 5), (n, 0), (0, n // 2), (n - 7, 7), (n // 2, 1),
                 (1, n - 2), (rng.randint(0, n - 1), 0), (rng.randint(0, n // 2), rng.randint(1, n // 2))]
        await next_interval(bench)
        before = await drive_interval(bench, {d: [(n, settled_at(start[d]))] for d in range(NUM_DOMAINS)})
        plans = {}
        for d, (first, length) in enumerate(moves):
            length = max(length, 1) if d != 2 else 0
            first = min(first, n - length)
            low, high = min(start[d], end[d]), max(start[d], end[d])
            plans[d] = [(first, settled_at(start[d])), (length, range_of(low, high)),
                        (n - first - length, settled_at(end[d]))]
        moved = await drive_interval(bench, plans)
        after = await drive_interval(bench, {d: [(n, settled_at(end[d]))] for d in range(NUM_DOMAINS)})
        await publish(bench, after[0])
        for number, length, totals in (before, moved, after):
            check_interval(bench, number, length, totals)
        # a settled interval gives the row's own value exactly
        for d in range(NUM_DOMAINS):
            assert bench.estimates[before[0]]["vinv"][d] == row_point(start[d])[2]
            assert bench.estimates[after[0]]["vinv"][d] == row_point(end[d])[2]
    assert not bench.errors, "\n".join(bench.errors)


@cocotb.test()
async def interval_with_several_moves(dut):
    """Several moves, unknown stretches and records in consecutive intervals."""
    bench = Bench(dut, seed_of("interval_with_several_moves"))
    await bench.start()
    rng = bench.rng
    await show_point_effects(bench)
    await bench.load_all_coefficients()
    await bench.commit(list(range(NUM_CLUSTERS)))
    bench.cfg.interval_len = 600
    await bench.run_until(lambda: bench.model.n == 600, 4000)
    await next_interval(bench)
    driven = []
    for _ in range(4):
        n = bench.model.n
        plans = {}
        for d in range(NUM_DOMAINS):
            cuts = sorted(rng.sample(range(1, n), rng.randint(2, 7)))
            lengths = [b - a for a, b in zip([0] + cuts, cuts + [n])]
            vid = rng.randint(0, 150)
            segments = []
            for index, length in enumerate(lengths):
                if index % 2:
                    target = rng.randint(0, 150)
                    point = range_of(min(vid, target), max(vid, target))
                    if rng.random() < 0.15:
                        point.known = 0
                    vid = target
                else:
                    point = settled_at(vid)
                segments.append((length, point))
            plans[d] = segments
        driven.append(await drive_interval(bench, plans))
    await publish(bench, driven[-1][0])
    for number, length, totals in driven:
        check_interval(bench, number, length, totals)
    assert not bench.errors, "\n".join(bench.errors)


@cocotb.test()
async def timed_out_move(dut):
    """A range held open after a timeout is charged at its midpoint until it collapses."""
    bench = Bench(dut, seed_of("timed_out_move"))
    await bench.start()
    rng = bench.rng
    await show_point_effects(bench)
    n = 512
    bench.cfg.interval_len = n
    await bench.run_until(lambda: bench.model.n == n, 4000)
    start = [rng.randint(0, 150) for _ in range(NUM_DOMAINS)]
    end = [rng.randint(0, 150) for _ in range(NUM_DOMAINS)]
    # a second request below the range widens it during the wait (domains 0 and 1)
    lower = [max(0, min(start[d], end[d]) - rng.randint(1, 20)) for d in range(NUM_DOMAINS)]
    open_at = [rng.randint(0, n - 1) for _ in range(NUM_DOMAINS)]
    close_at = [rng.randint(0, n - 1) for _ in range(NUM_DOMAINS)]
    await next_interval(bench)
    driven = []
    for phase in range(3):
        plans = {}
        for d in range(NUM_DOMAINS):
            low, high = min(start[d], end[d]), max(start[d], end[d])
            wide = range_of(lower[d], high) if d < 2 else range_of(low, high)
            if phase == 0:
                plans[d] = [(open_at[d], settled_at(start[d])), (n - open_at[d], range_of(low, high))]
            elif phase == 1:
                plans[d] = [(n // 2, range_of(low, high)), (n - n // 2, wide)]
            else:
                plans[d] = [(close_at[d], wide), (n - close_at[d], settled_at(end[d]))]
        driven.append(await drive_interval(bench, plans))
    await publish(bench, driven[-1][0])
    for number, length, totals in driven:
        check_interval(bench, number, length, totals)
    # the second interval of domains 2 to 8 is charged at the midpoint of the range alone
    for d in range(2, NUM_DOMAINS):
        low, high = min(start[d], end[d]), max(start[d], end[d])
        total = row_point(low)[2] + row_point(high)[2]
        assert bench.estimates[driven[1][0]]["vinv"][d] == interval_mean(n * total, factor(n))
        assert abs(2 * bench.estimates[driven[1][0]]["vinv"][d] - total) <= 1
    assert not bench.errors, "\n".join(bench.errors)


@cocotb.test()
async def length_changes_with_moves(dut):
    """Every interval is scaled by the Q of its own N across changes of N."""
    bench = Bench(dut, seed_of("length_changes_with_moves"))
    await bench.start()
    rng = bench.rng
    await show_point_effects(bench)
    ends = []
    for d in range(NUM_DOMAINS):
        low = rng.randint(0, 150)
        ends.append((low, low if d == 0 else rng.randint(low, 150)))
    for d in range(NUM_DOMAINS):
        bench.oppoints[d] = range_of(*ends[d])
    first = bench.model.current
    lengths = (256, 1024, 257, 300, 4099, 256, 999, 400, 2000, 256)
    for index, length in enumerate(lengths):
        bench.cfg.interval_len = length
        if index % 2:
            # the next change arrives while the divider is still busy with this one
            await bench.run(rng.choice([5, 20, 39]))
        else:
            await bench.run_until(lambda: bench.model.n == length, 20000)
            await bench.run(2 * length + rng.randint(0, 300))
    await bench.run(1200)
    last = max(bench.estimates)
    checked = set()
    for number in range(first + 1, last + 1):
        if number not in bench.estimates or number - 1 not in bench.boundaries or number not in bench.boundaries:
            continue
        n = bench.boundaries[number] - bench.boundaries[number - 1]
        checked.add(n)
        for d in range(NUM_DOMAINS):
            total = row_point(ends[d][0])[2] + row_point(ends[d][1])[2]
            value = bench.estimates[number]["vinv"][d]
            assert value == interval_mean(n * total, factor(n)), f"interval {number} (N = {n}) domain {d}"
            assert abs(2 * value - total) <= 1
            if d == 0:
                assert value == row_point(ends[0][0])[2]
    assert len(checked) >= 5, f"only lengths {sorted(checked)} checked"
    assert not bench.errors, "\n".join(bench.errors)


@cocotb.test()
async def accuracy(dut):
    """Target 2: published power against float64 over voltage, temperature, coefficients and N."""
    bench = Bench(dut, seed_of("accuracy"))
    rng = bench.rng
    await bench.start()
    results = []
    smallest = None

    # every case drives passes through the RTL, each compared with float64
    cases = [
        (256, "max", VSQ_120),
        (256, "one", VSQ_045),
        (400, "random", None),
        (4099, "max", VSQ_045),
        (256, "random", VSQ_120),
        (1000, "one", VSQ_120),
        (16384, "random", None),
        (65536, "one", VSQ_045),
    ]
    if os.environ.get("PWE_ACCURACY_CASES"):
        cases = cases[-int(os.environ["PWE_ACCURACY_CASES"]) :]

    bench.point_rate = 0.0
    for n, coef_mode, vsq in cases:
        bench.record_rate = 0.0
        bench.single_event = False
        bench.random_config()
        for d in range(NUM_DOMAINS):
            if vsq is None:
                bench.oppoints[d] = bench.random_oppoint()
                bench.oppoints[d].known = 1
            elif vsq == VSQ_045:
                bench.oppoints[d] = OpPoint.settled(1, 0, VSQ_045, VINV_045)
            else:
                bench.oppoints[d] = OpPoint.settled(1, 150, VSQ_120, VINV_120)
            bench.temps[d] = rng.randint(-2048, 2047)
        single = coef_mode == "one" and vsq == VSQ_045
        if single:
            # the smallest nonzero estimate: one event of core 0, no leakage in cluster 0
            bench.cfg.leak_scale[0] = 0
        for c in range(NUM_CLUSTERS):
            bench.queue_coefficients(c, coef_mode)
        await bench.run_until(lambda: not bench.table_ops and bench.table_active is None, 30000)
        bench.seed_leak_table()
        await bench.commit(list(range(NUM_CLUSTERS)), leak=True)

        # the third pass after N is adopted sums a whole interval of length n
        bench.cfg.interval_len = n
        bench.single_event = single
        bench.record_rate = 0.0 if single else 0.5
        await bench.run_until(lambda: bench.model.n == n, 4 * 65536)
        count = bench.published
        await bench.run_until(lambda: bench.published >= count + 3, 4 * 65536)

    for estimate, inputs in bench.model.passes:
        reference = float_power(inputs)
        for d in range(NUM_DOMAINS):
            value = estimate.power[d] * 2.0**-40
            if reference[d] == 0.0:
                assert estimate.power[d] == 0, f"domain {d}: nonzero power for a zero reference"
                continue
            if reference[d] >= 4096.0:
                continue
            error = abs(value - reference[d]) / reference[d]
            if reference[d] >= SMALLEST_ESTIMATE:
                results.append(error)
                if smallest is None or reference[d] < smallest[0]:
                    smallest = (reference[d], error)

    assert results, "no estimate compared"
    worst = max(results)
    REPORT.parent.mkdir(parents=True, exist_ok=True)
    REPORT.write_text(
        f"estimates compared: {len(results)}\n"
        f"worst relative error: {worst:.3e}\n"
        f"smallest estimate: {smallest[0]:.4e} W, error {smallest[1]:.3e}\n"
    )
    dut._log.info(REPORT.read_text())
    assert worst < 0.0025, f"target 2 missed: worst relative error {worst:.3e}"


# ---- Regulating cores ------------------------------------------------------------


def regulating_passes(bench: Bench) -> list:
    return [(estimate, inputs) for estimate, inputs in bench.model.passes if any(r for r, _ in inputs.cores)]


async def load_everything(bench: Bench, mode: str = "random") -> None:
    await bench.load_all_coefficients(mode)
    bench.seed_leak_table()
    await bench.commit(list(range(NUM_CLUSTERS)), leak=True)


@cocotb.test()
async def regulating_random_traffic(dut):
    """Cores enter and leave regulation at random cycles under records, moves and commits."""
    bench = Bench(dut, seed_of("regulating_random_traffic"))
    await bench.start()
    bench.random_config()
    bench.core_rate = 0.1
    bench.point_rate = 0.02
    await load_everything(bench)
    for length in (256, 400, 1000, 257):
        bench.cfg.interval_len = length
        bench.random_config()
        await bench.run(4 * length + 300)
    bench.seed_leak_table()
    await bench.commit([1, 6], leak=True)
    await bench.run(1500)
    passes = regulating_passes(bench)
    assert len(passes) >= 15, f"only {len(passes)} passes with regulating cores"
    mixed = [inputs for _, inputs in passes if not all(r for r, _ in inputs.cores)]
    assert mixed, "no pass mixed regulating and bypassed cores"


@cocotb.test()
async def regulating_every_mix(dut):
    """Every set of regulating cores in every cluster, one set per interval."""
    bench = Bench(dut, seed_of("regulating_every_mix"))
    await bench.start()
    rng = bench.rng
    bench.random_config()
    bench.record_rate = 1.0
    bench.point_rate = 0.01
    await load_everything(bench)
    bench.cfg.interval_len = 256
    await bench.run_until(lambda: bench.model.n == 256, 4000)
    await next_interval(bench)
    vids = [rng.randint(0, 150) for _ in range(NUM_CORES)]

    # the set of cluster c in interval i is (37 i + 29 c) mod 256, every set once in 256 intervals
    for index in range(256):
        for c in range(NUM_CLUSTERS):
            mask = (37 * index + 29 * c) & 0xFF
            for j in range(8):
                k = 8 * c + j
                if rng.random() < 0.1:
                    vids[k] = rng.choice([0, 150, rng.randint(0, 150)])
                bench.cores[k] = ((mask >> j) & 1, vids[k])
        await bench.run(256)
    # the last set is summed after the next boundary
    await bench.run(256 + 60)

    seen = [set() for _ in range(NUM_CLUSTERS)]
    for _, inputs in bench.model.passes:
        for c in range(NUM_CLUSTERS):
            seen[c].add(sum(inputs.cores[8 * c + j][0] << j for j in range(8)))
    for c in range(NUM_CLUSTERS):
        assert len(seen[c]) == 256, f"cluster {c}: {len(seen[c])} sets of regulating cores published"
    assert not bench.errors, "\n".join(bench.errors)


@cocotb.test()
async def regulating_changes_within_interval(dut):
    """Flags and VIDs changed next to the boundary and inside the interval, with rail moves."""
    bench = Bench(dut, seed_of("regulating_changes_within_interval"))
    await bench.start()
    rng = bench.rng
    await show_point_effects(bench)
    bench.record_rate = 1.0
    await bench.load_all_coefficients()
    await bench.commit(list(range(NUM_CLUSTERS)))
    n = 300
    bench.cfg.interval_len = n
    await bench.run_until(lambda: bench.model.n == n, 4000)

    # in every interval the cores take one state in the boundary cycle and others next to it
    def near_boundary(b: Bench) -> None:
        remaining = b.model.remaining
        if remaining in (0, 1, 2, b.model.n - 1, b.model.n // 2):
            for k in range(NUM_CORES):
                b.cores[k] = b.random_core()

    bench.core_hook = near_boundary
    await next_interval(bench)
    driven = []
    for _ in range(6):
        plans = {}
        for d in range(NUM_DOMAINS):
            low, high = sorted(rng.sample(range(151), 2))
            cut = rng.randint(1, n - 2)
            plans[d] = [(cut, settled_at(high)), (1, range_of(low, high)), (n - cut - 1, settled_at(low))]
        driven.append(await drive_interval(bench, plans))
    bench.core_hook = None
    await publish(bench, driven[-1][0])
    for number, length, totals in driven:
        check_interval(bench, number, length, totals)
    assert len(regulating_passes(bench)) >= 6
    assert not bench.errors, "\n".join(bench.errors)


@cocotb.test()
async def bypassed_matches_released(dut):
    """With every core bypassed, whatever VID it shows, each result is the released one."""
    bench = Bench(dut, seed_of("bypassed_matches_released"))
    await bench.start()
    bench.random_config()
    bench.point_rate = 0.02
    await load_everything(bench)

    # bypassed cores show any VID and charge
    def bypassed_cores(b: Bench) -> None:
        if b.rng.random() < 0.2:
            b.cores[b.rng.randrange(NUM_CORES)] = (0, b.rng.randint(0, 255))
        if b.rng.random() < 0.5:
            b.charges[b.rng.randrange(NUM_CORES)] = b.rng.randint(0, 255)

    bench.core_hook = bypassed_cores
    for length in (256, 700):
        bench.cfg.interval_len = length
        bench.random_config()
        await bench.run(5 * length + 300)
    compared = 0
    for estimate, inputs in bench.model.passes:
        assert not any(r for r, _ in inputs.cores)
        released = released_pass(inputs)
        assert estimate == released, f"interval {estimate.number}: {estimate} != released {released}"
        compared += 1
    assert compared >= 10, f"only {compared} passes compared"
    assert not bench.errors, "\n".join(bench.errors)


@cocotb.test()
async def regulating_accuracy(dut):
    """Published power with regulating cores against float64 over the whole VID range."""
    bench = Bench(dut, seed_of("regulating_accuracy"))
    rng = bench.rng
    await bench.start()
    bench.point_rate = 0.0
    cases = [
        (256, "max", 150),
        (400, "random", 0),
        (1000, "random", None),
        (256, "one", 1),
        (4099, "random", 75),
        (300, "max", None),
        (65536, "random", 16),
        (512, "random", -1),
    ]
    if os.environ.get("PWE_ACCURACY_CASES"):
        cases = cases[-int(os.environ["PWE_ACCURACY_CASES"]) :]
    for n, coef_mode, rail in cases:
        bench.record_rate = 0.0
        bench.random_config()
        bench.cfg.leak_scale = [rng.choice([0x1000, rng.randint(1, 0xFFFF)]) for _ in range(NUM_DOMAINS)]
        rails = []
        for d in range(NUM_DOMAINS):
            vid = rail if rail is not None and rail >= 0 else rng.randint(0, 150)
            rails.append(vid)
            bench.oppoints[d] = settled_at(vid)
            # an unknown rail is charged at 1.2 V squared, VID 150 and 1/V of 0.45 V
            if rail == -1 and d % 2:
                bench.oppoints[d].known = 0
            bench.temps[d] = rng.randint(-2048, 2047)
        # regulating cores 1 to 15 steps below the rail, a few bypassed, every core of a cluster in some
        for k in range(NUM_CORES):
            rail_vid = rails[k >> 3]
            if rail_vid == 0 or rng.random() < 0.2:
                bench.cores[k] = (0, rng.randint(0, 150))
            else:
                bench.cores[k] = (1, rail_vid - rng.randint(1, min(15, rail_vid)))
        for c in range(NUM_CLUSTERS):
            bench.queue_coefficients(c, coef_mode)
        await bench.run_until(lambda: not bench.table_ops and bench.table_active is None, 30000)
        bench.leak_shadow = [rng.randint(1, 0xFFFF) for _ in range(64)]
        await bench.commit(list(range(NUM_CLUSTERS)), leak=True)
        bench.cfg.interval_len = n
        bench.record_rate = 0.5
        await bench.run_until(lambda: bench.model.n == n, 4 * 65536)
        count = bench.published
        await bench.run_until(lambda: bench.published >= count + 3, 4 * 65536)

    results = []
    regulating = 0
    for estimate, inputs in bench.model.passes:
        reference = float_power(inputs)
        for d in range(NUM_DOMAINS):
            if reference[d] == 0.0 or reference[d] >= 4096.0:
                continue
            error = abs(estimate.power[d] * 2.0**-40 - reference[d]) / reference[d]
            if reference[d] >= SMALLEST_ESTIMATE:
                results.append(error)
                if d < NUM_CLUSTERS and any(inputs.cores[8 * d + j][0] for j in range(8)):
                    regulating += 1
    assert regulating >= 100, f"only {regulating} domains with regulating cores compared"
    worst = max(results)
    report = REPORT.with_name("accuracy_regulating.txt")
    report.parent.mkdir(parents=True, exist_ok=True)
    report.write_text(
        f"estimates compared: {len(results)}\n"
        f"domains with regulating cores: {regulating}\n"
        f"worst relative error: {worst:.3e}\n"
    )
    dut._log.info(report.read_text())
    assert worst < 0.0025, f"regulating accuracy missed: worst relative error {worst:.3e}"


# ---- Charged supply within the interval ---------------------------------------------


def nearest_code(total: int, n: int) -> int:
    """Mean code of N charges by the rule of the specification, from exact fractions."""
    mean = Fraction(total, n)
    low = mean.numerator // mean.denominator
    half = mean - low
    if half != Fraction(1, 2):
        return low + int(half > Fraction(1, 2))
    return low + int(n & (n - 1) == 0)


class ChargePlan:
    """Per-core plans for each interval, driven with the charge one cycle late,
    and the flags and charge totals of every completed interval."""

    KINDS = ("ramp", "partial", "zones", "half", "constant", "bypass")

    def __init__(self, bench: Bench, kinds: tuple[str, ...] = KINDS) -> None:
        self.bench = bench
        self.kinds = kinds
        self.plans: list[tuple] | None = None
        self.number = 0
        self.flags = [0] * NUM_CORES
        self.totals = [0] * NUM_CORES
        self.last = [0] * NUM_CORES
        self.previous = [0] * NUM_CORES
        self.history: dict[int, tuple] = {}

    def plan(self, n: int) -> tuple:
        rng = self.bench.rng
        kind = rng.choice(self.kinds)
        rail = rng.randint(5, 150)
        vref = rail - rng.randint(1, min(15, rail))
        start, end = sorted(rng.sample(range(n + 1), 2))
        return kind, rail, vref, start, end, rng.randint(0, 255), rng.randint(0, 255)

    def state(self, plan: tuple, position: int, n: int) -> tuple[int, int, int]:
        """Regulating flag, reference VID and charged code of one cycle."""
        kind, rail, vref, start, end, first, last = plan
        if kind == "ramp":
            return 1, vref, first + (last - first) * position // (n - 1)
        if kind == "partial":
            if start <= position < end:
                return 1, vref, min(vref + 1, rail)
            return 0, rail, rail
        if kind == "zones":
            edge = self.bench.rng.choice([vref - 4, vref - 1, vref + 1, vref + 4, rail])
            return 1, vref, min(max(edge, 0), rail)
        if kind == "half":
            return 1, vref, vref + position % 2
        if kind == "constant":
            return 1, first, first
        return 0, first, self.bench.rng.randint(0, 255)

    def __call__(self, bench: Bench) -> None:
        model = bench.model
        n = model.n
        position = n - 1 - model.remaining
        if position == 0:
            self.plans = [self.plan(n) for _ in range(NUM_CORES)]
            self.number = model.current
            self.flags = [0] * NUM_CORES
            self.totals = [0] * NUM_CORES
        if self.plans is None:
            return
        for k in range(NUM_CORES):
            regulating, vid, charge = self.state(self.plans[k], position, n)
            bench.cores[k] = (regulating, vid)
            bench.charges[k] = self.previous[k]
            self.previous[k] = charge
            self.flags[k] |= regulating
            self.totals[k] += charge
            self.last[k] = charge
        if position == n - 1:
            self.history[self.number] = (
                n,
                [(self.flags[k], self.totals[k]) for k in range(NUM_CORES)],
                [plan[0] for plan in self.plans],
                list(self.last),
                list(bench.cores),
            )

    def check(self, bench: Bench) -> dict[str, int]:
        """Compare the flags and mean codes of every summed interval with the rule."""
        counts = {"passes": 0, "moved": 0, "ties_upper": 0, "ties_lower": 0, "partial": 0, "changed": 0}
        for estimate, inputs in bench.model.passes:
            if inputs.number not in self.history:
                continue
            n, cores, kinds, last, boundary_state = self.history[inputs.number]
            assert n == inputs.n, f"interval {inputs.number}: N {inputs.n} != {n}"
            expected = [(flag, nearest_code(total, n)) for flag, total in cores]
            assert inputs.cores == expected, f"interval {inputs.number}: flags or mean codes differ from the rule"
            counts["passes"] += 1
            for k, (flag, code) in enumerate(expected):
                if not flag:
                    continue
                counts["moved"] += int(code != last[k])
                counts["partial"] += int(kinds[k] == "partial")
                if kinds[k] == "half" and n % 2 == 0:
                    counts["ties_upper" if n & (n - 1) == 0 else "ties_lower"] += 1
            # the state of the boundary cycle alone, as released, charges another estimate
            released = domain_pass(dataclasses.replace(inputs, cores=boundary_state))
            counts["changed"] += int(released != estimate)
        return counts


@cocotb.test()
async def charge_within_interval(dut):
    """Ramps, zone edges, exact halves and part-time regulation, summed and averaged per interval."""
    bench = Bench(dut, seed_of("charge_within_interval"))
    await bench.start()
    bench.random_config()
    bench.record_rate = 1.0
    bench.point_rate = 0.01
    await load_everything(bench)
    plan = ChargePlan(bench)
    bench.core_hook = plan
    for length in (300, 256, 1000, 257):
        bench.cfg.interval_len = length
        await bench.run_until(lambda: bench.model.n == length, 4000)
        await bench.run(4 * length + 100)
    counts = plan.check(bench)
    dut._log.info(f"charge counts {counts}")
    assert counts["passes"] >= 12, f"only {counts['passes']} passes checked"
    for key in ("moved", "ties_upper", "ties_lower", "partial", "changed"):
        assert counts[key] > 0, f"nothing covered for {key}: {counts}"
    assert not bench.errors, "\n".join(bench.errors)

    # a charge of 255 in the first cycle after reset belongs to no interval
    bench.core_hook = None
    bench.cores = [(1, 255)] * NUM_CORES
    bench.charges = [255] * NUM_CORES
    await bench.run(50)
    await bench.reset(3)
    plan = ChargePlan(bench, kinds=("constant", "ramp"))
    plan.previous = [255] * NUM_CORES
    bench.core_hook = plan
    await bench.run(3 * 400 + 100)
    counts = plan.check(bench)
    assert 0 in plan.history and counts["passes"] >= 2, f"after reset: {counts}"
    assert not bench.errors, "\n".join(bench.errors)


@cocotb.test()
async def constant_charge_matches_sample(dut):
    """A core held at one state for a whole interval, charged at its VID, gives the released result."""
    bench = Bench(dut, seed_of("constant_charge_matches_sample"))
    await bench.start()
    rng = bench.rng
    bench.random_config()
    bench.record_rate = 1.0
    bench.point_rate = 0.02
    await load_everything(bench)
    held: dict[int, list[tuple[int, int]]] = {}

    # one state per core and interval, changed in the first cycle of each interval
    def hold(b: Bench) -> None:
        if b.model.remaining == b.model.n - 1:
            for k in range(NUM_CORES):
                if rng.random() < 0.5:
                    b.cores[k] = (int(rng.random() < 0.7), rng.choice([0, 255, rng.randint(0, 255)]))
            held[b.model.current] = list(b.cores)

    for length in (256, 300, 1000):
        bench.cfg.interval_len = length
        await bench.run_until(lambda: bench.model.n == length, 4000)
        await next_interval(bench)
        bench.core_hook = hold
        await bench.run(5 * length)
        bench.core_hook = None
    compared = 0
    for estimate, inputs in bench.model.passes:
        if inputs.number not in held:
            continue
        sample = held[inputs.number]
        assert inputs.cores == sample, f"interval {inputs.number}: charged state differs from the held state"
        assert estimate == domain_pass(dataclasses.replace(inputs, cores=sample))
        compared += 1
    assert compared >= 10, f"only {compared} passes compared"
    assert not bench.errors, "\n".join(bench.errors)
