# =============================================================================
# vtr_tests.py : cocotb tests of the trim windows and decisions
# =============================================================================

from __future__ import annotations

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from vtr_model import (
    BACKOFF,
    CLEAR,
    COMMAND_CODES,
    COMMAND_NAMES,
    COMMAND_W,
    KEEP,
    LOWER,
    MONITORS_PER_CLUSTER,
    NUM_CLUSTERS,
    RAISE,
    ClusterInputs,
    Settings,
    VtrModel,
)

SEED = int(os.environ.get("PMC_SEED", "1"))
SETTINGS_W = 44
SEQ_W = 16
COUNT_W = 32


def pack(values: list[int], width: int) -> int:
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def unpack(word: int, width: int, count: int) -> list[int]:
    mask = (1 << width) - 1
    return [(word >> (width * index)) & mask for index in range(count)]


# ---- Bench -----------------------------------------------------------------------


class Bench:
    """Drives pmc_vtr once per cycle, checks it against the model and plays the
    part of the sequencer's trim register."""

    def __init__(self, dut, seed: int) -> None:
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = VtrModel()
        self.now = [ClusterInputs(Settings()) for _ in range(NUM_CLUSTERS)]
        self.trim = [0] * NUM_CLUSTERS
        self.issued = [[0] * 5 for _ in range(NUM_CLUSTERS)]
        self.history: list[list[int]] = []
        self.cycle = 0

    async def start(self) -> None:
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        self.dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
            self.drive()
            await ReadOnly()
            self.check([CLEAR] * NUM_CLUSTERS)
        await FallingEdge(self.dut.clk_i)
        self.model.reset()
        self.dut.rst_ni.value = 1

    def drive(self) -> None:
        dut = self.dut
        warning = [0] * (NUM_CLUSTERS * MONITORS_PER_CLUSTER)
        emergency = [0] * (NUM_CLUSTERS * MONITORS_PER_CLUSTER)
        for cluster, now in enumerate(self.now):
            base = cluster * MONITORS_PER_CLUSTER
            if now.warning:
                warning[base + self.rng.randrange(MONITORS_PER_CLUSTER)] = 1
            if now.emergency:
                emergency[base + self.rng.randrange(MONITORS_PER_CLUSTER)] = 1
            now.trim = self.trim[cluster]
        seq = [(now.settled << 15) | (now.backoff_ack << 14) | (now.trim << 9) |
               (self.rng.randrange(256) << 1) | self.rng.randrange(2) for now in self.now]
        dut.cfg_i.value = pack([now.settings.pack() for now in self.now], SETTINGS_W)
        dut.strobe_i.value = self.now[0].strobe
        dut.cluster_min_i.value = pack([now.minimum for now in self.now], 8)
        dut.warning_i.value = pack(warning, 1)
        dut.emergency_i.value = pack(emergency, 1)
        dut.droop_busy_i.value = pack([now.busy for now in self.now], 1)
        dut.seq_i.value = pack(seq, SEQ_W)
        dut.clear_i.value = pack([now.clear for now in self.now], 1)

    def check(self, want: list[int]) -> None:
        where = f"cycle {self.cycle}"
        got = unpack(int(self.dut.cmd_o.value), COMMAND_W, NUM_CLUSTERS)
        for cluster in range(NUM_CLUSTERS):
            code = got[cluster]
            name = COMMAND_NAMES[COMMAND_CODES.index(code)] if code in COMMAND_CODES else f"{code:04b}"
            assert code == COMMAND_CODES[want[cluster]], (
                f"{where}: cluster {cluster} command {name}, model {COMMAND_NAMES[want[cluster]]}")
        status = int(self.dut.status_o.value)
        width = NUM_CLUSTERS * COUNT_W
        lowered, raised, backoffs = self.model.status()
        assert unpack(status >> (2 * width), COUNT_W, NUM_CLUSTERS) == lowered, f"{where}: lowered counts"
        assert unpack(status >> width, COUNT_W, NUM_CLUSTERS) == raised, f"{where}: raised counts"
        assert unpack(status, COUNT_W, NUM_CLUSTERS) == backoffs, f"{where}: back-off counts"

    async def tick(self) -> list[int]:
        """Present self.now for one cycle, check, and apply the commands."""
        await FallingEdge(self.dut.clk_i)
        self.drive()
        await ReadOnly()
        want = self.model.commands(self.now)
        self.check(want)
        self.model.step(self.now)
        for cluster, (now, command) in enumerate(zip(self.now, want)):
            self.issued[cluster][command] += 1
            self.trim[cluster] = self.apply(command, now)
        self.history.append(want)
        self.cycle += 1
        return want

    def apply(self, command: int, now: ClusterInputs) -> int:
        """The sequencer's rule for t, with the rail range taken at the wanted VID."""
        trim, cfg = now.trim, now.settings
        if not cfg.enable or command == CLEAR:
            return 0
        if command == LOWER and trim < cfg.limit and now.settled:
            return trim + 1
        if command == RAISE and trim > 0:
            return trim - 1
        if command == BACKOFF:
            return max(0, trim - cfg.backoff)
        return trim


async def setup(dut, seed_offset: int = 0) -> Bench:
    bench = Bench(dut, SEED + seed_offset)
    await bench.start()
    return bench


# ---- Tests -----------------------------------------------------------------------


@cocotb.test()
async def random_decisions(dut):
    """Random flags, minima, strobes, settings and clears on every cluster."""
    bench = await setup(dut)
    rng = bench.rng
    period = 5

    def flip(value: int, rise: float, fall: float) -> int:
        return int(rng.random() < rise) if not value else int(rng.random() >= fall)

    for now in bench.now:
        now.settings = Settings(enable=1, limit=rng.randrange(1, 32), lower=105, upper=115, window=2)
        now.settled = 1

    for cycle in range(6000):
        for cluster, now in enumerate(bench.now):
            cfg = now.settings
            cfg.enable = flip(cfg.enable, 0.02, 0.001)
            if not cfg.enable and rng.random() < 0.1:
                cfg.limit = rng.randrange(32)
            if rng.random() < 0.003:
                cfg.lower = rng.randrange(90, 130)
                cfg.upper = rng.randrange(cfg.lower, 140)
                cfg.window = rng.choice([1, 1, 2, 3, 4, 256])
                cfg.backoff = rng.randrange(1, 32)
                cfg.holdoff = rng.choice([0, 0, 1, 2, 3, 255])
            now.settled = flip(now.settled, 0.05, 0.005)
            now.busy = flip(now.busy, 0.002, 0.05)
            now.warning = flip(now.warning, 0.004, 0.1)
            now.emergency = int(rng.random() < 0.001)
            now.backoff_ack = int(rng.random() < 0.1)
            now.clear = int(rng.random() < 0.005)
            now.minimum = max(0, min(255, 125 - 3 * bench.trim[cluster] + rng.randrange(-12, 13)))
        strobe = int(cycle % period == 0)
        for now in bench.now:
            now.strobe = strobe
        await bench.tick()

    totals = [sum(bench.issued[cluster][command] for cluster in range(NUM_CLUSTERS)) for command in range(5)]
    dut._log.info("commands issued: " + ", ".join(f"{COMMAND_NAMES[c]} {n}" for c, n in enumerate(totals)))
    for cluster in range(NUM_CLUSTERS):
        for command in (KEEP, LOWER, RAISE, BACKOFF, CLEAR):
            assert bench.issued[cluster][command] > 0, (
                f"cluster {cluster} never issued {COMMAND_NAMES[command]}")


@cocotb.test()
async def hunting_band(dut):
    """A band narrower than one step's code change makes t alternate each window."""
    bench = await setup(dut, 1)
    for now in bench.now:
        now.settings = Settings(enable=1, limit=31, lower=101, upper=103, window=2, holdoff=0)
        now.settled = 1

    ends: list[tuple[int, int]] = []
    for cycle in range(400):
        for cluster, now in enumerate(bench.now):
            now.minimum = 120 - 8 * bench.trim[cluster]
            now.strobe = int(cycle % 4 == 3)
        trim_before = bench.trim[0]
        commands = await bench.tick()
        if commands[0] in (LOWER, RAISE):
            ends.append((commands[0], trim_before))

    tail = ends[-10:]
    assert len(ends) > 20, f"only {len(ends)} trim steps"
    assert [command for command, _ in tail] == [LOWER, RAISE] * 5 or \
           [command for command, _ in tail] == [RAISE, LOWER] * 5, f"no alternation: {tail}"
    assert {trim for _, trim in tail} == {2, 3}, f"t does not alternate between 2 and 3: {tail}"


@cocotb.test()
async def backoff_walk_and_clear(dut):
    """A persisting warning backs off once per acknowledge, and a clear in the
    cycle of a back-off leaves a count of 1."""
    bench = await setup(dut, 2)
    for now in bench.now:
        now.settings = Settings(enable=1, limit=31, lower=100, upper=110, window=1, backoff=1, holdoff=2)
        now.settled = 1
        now.minimum = 140

    # raise t to 6 on every cluster
    for cycle in range(200):
        for now in bench.now:
            now.strobe = int(cycle % 3 == 2)
        await bench.tick()
        if min(bench.trim) >= 6:
            break
    assert min(bench.trim) >= 6, f"trim reached only {bench.trim}"
    for now in bench.now:
        now.strobe = 0

    # warning edge, then an acknowledge every fourth cycle while it stays
    for now in bench.now:
        now.warning = 1
    commands = await bench.tick()
    assert commands == [BACKOFF] * NUM_CLUSTERS
    acknowledged = 0
    for cycle in range(24):
        ack = int(cycle % 4 == 3)
        for now in bench.now:
            now.backoff_ack = ack
            now.clear = int(cycle == 7)
        commands = await bench.tick()
        assert commands == [BACKOFF if ack else KEEP] * NUM_CLUSTERS
        acknowledged += ack
    for now in bench.now:
        now.backoff_ack = 0
        now.clear = 0
    assert bench.model.status()[2] == [acknowledged - 1] * NUM_CLUSTERS

    # an acknowledge after the warning has gone is ignored
    for now in bench.now:
        now.warning = 0
        now.backoff_ack = 1
    commands = await bench.tick()
    assert BACKOFF not in commands
    for now in bench.now:
        now.backoff_ack = 0
    await bench.tick()
