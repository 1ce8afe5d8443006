# =============================================================================
# pwe_tests.py : cocotb tests of the power estimator unit
# =============================================================================

from __future__ import annotations

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from pwe_model import (
    NUM_CLUSTERS,
    NUM_CORES,
    NUM_DOMAINS,
    NUM_EVENTS,
    LeakAxis,
    OpPoint,
    PweConfig,
    PweModel,
    float_power,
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
    return pack_array([pack([(p.known, 1), (p.vid, 8), (p.vsq, 16), (p.vinv, 16)]) for p in points], 41)


def pack_thermal(temps: list[int]) -> int:
    return pack_array(temps, 12) << 120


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
        self.oppoints = [OpPoint(1, 150, VSQ_120, VINV_120) for _ in range(NUM_DOMAINS)]
        self.temps = [0] * NUM_DOMAINS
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
        vid = self.rng.randint(0, 150)
        volts = 0.45 + 0.005 * vid
        return OpPoint(
            known=int(self.rng.random() > 0.05),
            vid=vid,
            vsq=min(round(volts * volts * 32768), 0xFFFF),
            vinv=min(round(16384 / volts), 0xFFFF),
        )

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

        dut.enable_i.value = self.enable
        dut.cfg_i.value = pack_cfg(self.cfg)
        dut.oppoint_i.value = pack_oppoints(self.oppoints)
        dut.thermal_i.value = pack_thermal(self.temps)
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
        bench.oppoints[d] = OpPoint(0, 10, VSQ_045, VINV_045)
    await bench.run(1500)
    bench.enable = 1
    for d in range(NUM_DOMAINS):
        bench.oppoints[d] = OpPoint(1, 0, VSQ_045, VINV_045)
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
                bench.oppoints[d] = OpPoint(1, 0, VSQ_045, VINV_045)
            else:
                bench.oppoints[d] = OpPoint(1, 150, VSQ_120, VINV_120)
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
