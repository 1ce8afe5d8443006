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
COUNT_W = 32

# fields of seq_trim_t, most significant first
SEQ_FIELDS = (("settled", 1), ("backoff_ack", 1), ("trim", 5), ("implied", 8), ("untrimmed", 1),
              ("deeper", 1), ("memory", 5))
SEQ_W = sum(width for _, width in SEQ_FIELDS)

# fields of vtr_window_t, most significant first
WINDOW_FIELDS = ("restart", "take", "last", "lower", "transfer")
WINDOW_W = len(WINDOW_FIELDS)


def pack(values: list[int], width: int) -> int:
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def unpack(word: int, width: int, count: int) -> list[int]:
    mask = (1 << width) - 1
    return [(word >> (width * index)) & mask for index in range(count)]


def unpack_window(word: int) -> dict[str, int]:
    return {name: (word >> (WINDOW_W - 1 - index)) & 1 for index, name in enumerate(WINDOW_FIELDS)}


def pack_seq(values: dict[str, int]) -> int:
    word = 0
    for name, width in SEQ_FIELDS:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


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
        self.steps = [0] * NUM_CLUSTERS
        self.last: list[tuple[int, bool, bool, int]] = []
        self.windows: list[dict[str, int]] = []
        self.transfers = [0] * NUM_CLUSTERS
        self.cycle = 0

    async def start(self) -> None:
        width = len(self.dut.seq_i)
        assert width == SEQ_W * NUM_CLUSTERS, f"seq_i is {width} bits, the bench packs {SEQ_W} per cluster"
        width = len(self.dut.window_o)
        assert width == WINDOW_W * NUM_CLUSTERS, f"window_o is {width} bits, the bench reads {WINDOW_W} per cluster"
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        # A reset that is low from time zero has no falling edge, so the flops
        # take their reset values at the first clock edge. The first check waits for it.
        self.dut.rst_ni.value = 0
        for cycle in range(4):
            await FallingEdge(self.dut.clk_i)
            self.drive()
            await ReadOnly()
            if cycle:
                self.check([CLEAR] * NUM_CLUSTERS, self.model.windows(self.now))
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
        # implied and untrimmed go to the register block only, so they are left free
        seq = [pack_seq({"settled": now.settled, "backoff_ack": now.backoff_ack, "trim": now.trim,
                         "implied": self.rng.randrange(256), "untrimmed": self.rng.randrange(2),
                         "deeper": now.deeper, "memory": now.memory}) for now in self.now]
        dut.cfg_i.value = pack([now.settings.pack() for now in self.now], SETTINGS_W)
        dut.strobe_i.value = self.now[0].strobe
        dut.cluster_min_i.value = pack([now.minimum for now in self.now], 8)
        dut.warning_i.value = pack(warning, 1)
        dut.emergency_i.value = pack(emergency, 1)
        dut.droop_busy_i.value = pack([now.busy for now in self.now], 1)
        dut.seq_i.value = pack(seq, SEQ_W)
        dut.clear_i.value = pack([now.clear for now in self.now], 1)
        dut.transfer_ok_i.value = pack([now.transfer_ok for now in self.now], 1)

    def check(self, want: list[int], windows: list[dict[str, int]]) -> None:
        where = f"cycle {self.cycle}"
        got = unpack(int(self.dut.cmd_o.value), COMMAND_W, NUM_CLUSTERS)
        flags = unpack(int(self.dut.window_o.value), WINDOW_W, NUM_CLUSTERS)
        for cluster in range(NUM_CLUSTERS):
            code = got[cluster]
            name = COMMAND_NAMES[COMMAND_CODES.index(code)] if code in COMMAND_CODES else f"{code:04b}"
            assert code == COMMAND_CODES[want[cluster]], (
                f"{where}: cluster {cluster} command {name}, model {COMMAND_NAMES[want[cluster]]}")
        for cluster in range(NUM_CLUSTERS):
            seen = unpack_window(flags[cluster])
            assert seen == windows[cluster], f"{where}: cluster {cluster} window {seen}, model {windows[cluster]}"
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
        self.last = self.model.decisions(self.now)
        self.windows = self.model.windows(self.now)
        want = [command for command, _, _, _ in self.last]
        self.check(want, self.windows)
        self.model.step(self.now)
        for cluster, (now, command) in enumerate(zip(self.now, want)):
            self.issued[cluster][command] += 1
            self.steps[cluster] += int(command == LOWER and self.last[cluster][2])
            self.transfers[cluster] += self.windows[cluster]["transfer"]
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
            now.memory = rng.randrange(32)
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


# ---- Memory steps ------------------------------------------------------------------


def dut_counts(bench: Bench) -> tuple[list[int], list[int], list[int]]:
    """Lowered, raised and back-off counts as the unit shows them."""
    status = int(bench.dut.status_o.value)
    width = NUM_CLUSTERS * COUNT_W
    return (unpack(status >> (2 * width), COUNT_W, NUM_CLUSTERS), unpack(status >> width, COUNT_W, NUM_CLUSTERS),
            unpack(status, COUNT_W, NUM_CLUSTERS))


async def expect(bench: Bench, commands: list[int], what: str) -> None:
    got = await bench.tick()
    assert got == commands, (f"{what}: model gives {[COMMAND_NAMES[c] for c in got]}, "
                             f"expected {[COMMAND_NAMES[c] for c in commands]}")


def quiet_clusters(bench: Bench, **settings) -> None:
    for now in bench.now:
        now.settings = Settings(enable=1, **settings)
        now.settled = 1
        now.minimum = 105
        now.deeper = 0
        now.strobe = 0


@cocotb.test()
async def memory_step_conditions(dut):
    """A memory step needs the cluster quiet, deeper, T < L and the hold-off zero."""
    bench = await setup(dut, 3)
    quiet_clusters(bench, limit=8, lower=100, upper=110, window=2, holdoff=0)
    bench.now[5].settings.holdoff = 3
    for _ in range(4):
        await expect(bench, [KEEP] * NUM_CLUSTERS, "quiet, not deeper")

    # cluster 2 keeps its warning high, cluster 5 is left with a hold-off of 3
    bench.now[2].warning = 1
    bench.now[5].warning = 1
    await expect(bench, [KEEP, KEEP, BACKOFF, KEEP, KEEP, BACKOFF, KEEP, KEEP], "warning edges")
    bench.now[5].warning = 0
    await expect(bench, [KEEP] * NUM_CLUSTERS, "warning held")
    bench.trim = [2] * NUM_CLUSTERS
    bench.trim[4] = 8

    # one condition missing on every cluster but the first
    for now in bench.now:
        now.deeper = 1
    bench.now[1].busy = 1
    bench.now[3].deeper = 0
    bench.now[6].settled = 0
    bench.now[7].emergency = 1
    before = dut_counts(bench)
    await expect(bench, [LOWER, KEEP, KEEP, KEEP, KEEP, KEEP, KEEP, CLEAR], "one condition missing")
    assert bench.steps[0] == 1 and sum(bench.steps) == 1, bench.steps
    bench.now[0].deeper = 0
    await expect(bench, [KEEP] * 7 + [CLEAR], "cluster 0 no longer deeper")
    lowered, raised, backoffs = dut_counts(bench)
    assert lowered == [before[0][0] + 1] + before[0][1:], f"lowered counts {lowered}"
    assert raised == before[1] and backoffs == before[2]

    # each condition restored in turn gives the step
    releases = [
        (1, lambda: setattr(bench.now[1], "busy", 0)),
        (2, lambda: setattr(bench.now[2], "warning", 0)),
        (3, lambda: setattr(bench.now[3], "deeper", 1)),
        (4, lambda: bench.trim.__setitem__(4, 7)),
        (6, lambda: setattr(bench.now[6], "settled", 1)),
        (7, lambda: setattr(bench.now[7], "emergency", 0)),
    ]
    for cluster, release in releases:
        release()
        want = [KEEP] * 7 + [CLEAR if bench.now[7].emergency else KEEP]
        want[cluster] = LOWER
        await expect(bench, want, f"cluster {cluster} released")
        bench.now[cluster].deeper = 0
    assert bench.trim[4] == 8

    # the hold-off of cluster 5 counts down at window ends and blocks the step until then
    ends = 0
    stepped_at = None
    for cycle in range(200):
        for now in bench.now:
            now.strobe = int(cycle % 4 == 3)
        commands = await bench.tick()
        if commands[5] == LOWER:
            stepped_at = ends
            break
        ends += int(bench.last[5][1])
    assert stepped_at == 3, f"step of cluster 5 after {stepped_at} window ends, hold-off was 3"
    assert bench.last[5][2], "the step of cluster 5 was taken as a window end"


async def restart_at(bench: Bench) -> None:
    """One cycle with settled low restarts every window, then the clusters are quiet."""
    for now in bench.now:
        now.settled = 0
    await expect(bench, [KEEP] * NUM_CLUSTERS, "restart")
    for now in bench.now:
        now.settled = 1


@cocotb.test()
async def memory_step_restarts_window(dut):
    """A step restarts the window, so the strobe count and the minimum start again."""
    bench = await setup(dut, 4)
    quiet_clusters(bench, limit=8, lower=100, upper=110, window=2, holdoff=0)
    await bench.tick()
    bench.trim = [2] * NUM_CLUSTERS

    # restart in cycle 0, strobes in cycles 1, 5, 9 and so on. Codes below LOWER
    # until the step in cycle 7 would give TrimRaise at the end in cycle 9.
    await restart_at(bench)
    start = dut_counts(bench)
    for cycle in range(1, 21):
        for now in bench.now:
            now.strobe = int(cycle % 4 == 1)
            now.deeper = int(cycle == 7)
            now.minimum = 90 if cycle < 7 else 120
        commands = await bench.tick()
        if cycle == 7:
            assert commands == [LOWER] * NUM_CLUSTERS, f"no memory step: {commands}"
            assert all(step for _, _, step, _ in bench.last)
        elif cycle == 17:
            # K counted strobes after the step, and its minimum holds only the new codes
            assert commands == [LOWER] * NUM_CLUSTERS, f"window after the step: {commands}"
            assert not any(step for _, _, step, _ in bench.last) and all(end for _, end, _, _ in bench.last)
        else:
            assert commands == [KEEP] * NUM_CLUSTERS, f"cycle {cycle}: {commands}"
    # the counts of cycle 20 hold every command up to cycle 19
    lowered, raised, _ = dut_counts(bench)
    assert lowered == [count + 2 for count in start[0]] and raised == start[1], (lowered, raised)
    assert bench.trim == [4] * NUM_CLUSTERS


@cocotb.test()
async def memory_step_at_window_end(dut):
    """At a window end TrimRaise wins over a step, and a step is one counted TrimLower."""
    bench = await setup(dut, 5)
    quiet_clusters(bench, limit=8, lower=100, upper=110, window=2, holdoff=0)
    await bench.tick()
    bench.trim = [2] * NUM_CLUSTERS
    await restart_at(bench)
    start = dut_counts(bench)

    # window ends in cycles 9, 17, 25 and 33, deeper only in those cycles
    minimum = {9: 90, 17: 105, 25: 120, 33: 90}
    want = {9: RAISE, 17: LOWER, 25: LOWER, 33: LOWER}
    for cycle in range(1, 35):
        end = next((end for end in minimum if cycle <= end), 33)
        for now in bench.now:
            now.strobe = int(cycle % 4 == 1)
            now.deeper = int(cycle in want)
            now.minimum = minimum[end]
        if cycle == 26:
            bench.trim = [0] * NUM_CLUSTERS
        commands = await bench.tick()
        expected = want.get(cycle, KEEP)
        assert commands == [expected] * NUM_CLUSTERS, f"cycle {cycle}: {commands}, expected {COMMAND_NAMES[expected]}"
        if cycle in want:
            assert all(end for _, end, _, _ in bench.last), f"cycle {cycle} is not a window end"
    lowered, raised, _ = dut_counts(bench)
    assert raised == [count + 1 for count in start[1]], raised
    assert lowered == [count + 3 for count in start[0]], lowered


@cocotb.test()
async def memory_step_backoff_clear(dut):
    """Back-off, emergency, disable and the count clear behave as without the memory."""
    bench = await setup(dut, 6)
    quiet_clusters(bench, limit=8, lower=100, upper=110, window=256, holdoff=2)
    await bench.tick()
    bench.trim = [2] * NUM_CLUSTERS
    bench.now[3].warning = 1
    await expect(bench, [KEEP, KEEP, KEEP, BACKOFF, KEEP, KEEP, KEEP, KEEP], "warning of cluster 3")
    bench.trim = [2] * NUM_CLUSTERS
    for _ in range(3):
        bench.now[5].deeper = 1
        await expect(bench, [KEEP] * 5 + [LOWER, KEEP, KEEP], "steps of cluster 5")
    bench.now[5].deeper = 0
    await expect(bench, [KEEP] * NUM_CLUSTERS, "steps done")
    assert dut_counts(bench)[0][5] == 3
    assert dut_counts(bench)[2][3] == 1

    for now in bench.now:
        now.deeper = 1
    bench.now[0].warning = 1
    bench.now[1].emergency = 1
    bench.now[2].settings.enable = 0
    bench.now[3].backoff_ack = 1
    bench.now[4].backoff_ack = 1
    bench.now[5].clear = 1
    await expect(bench, [BACKOFF, CLEAR, CLEAR, BACKOFF, LOWER, LOWER, LOWER, LOWER], "events while deeper")
    for now in bench.now:
        now.backoff_ack = 0
        now.clear = 0
    bench.now[0].warning = 0
    bench.now[1].emergency = 0
    bench.now[2].settings.enable = 1
    for cluster in (4, 5, 6, 7):
        bench.now[cluster].settled = 0

    # the hold-off of a back-off and of an emergency blocks the step, a disable clears it
    await expect(bench, [KEEP, KEEP, LOWER, KEEP, KEEP, KEEP, KEEP, KEEP], "after the events")
    lowered, raised, backoffs = dut_counts(bench)
    assert lowered == [0, 0, 0, 0, 1, 1, 1, 1], lowered
    assert raised == [0] * NUM_CLUSTERS, raised
    assert backoffs == [1, 0, 0, 2, 0, 0, 0, 0], backoffs


class ClimbSequencer:
    """Trim and memory of one domain per cluster as pmc_seq keeps them, with a
    rail move of a fixed length after every change of t."""

    def __init__(self, move: int) -> None:
        self.move = move
        self.memory = [0] * NUM_CLUSTERS
        self.moving = [0] * NUM_CLUSTERS

    def present(self, bench: Bench) -> None:
        for cluster, now in enumerate(bench.now):
            now.settled = int(self.moving[cluster] == 0)
            now.deeper = int(self.memory[cluster] > bench.trim[cluster])
            now.memory = self.memory[cluster]

    def follow(self, bench: Bench, before: list[int], commands: list[int]) -> None:
        for cluster, (now, command) in enumerate(zip(bench.now, commands)):
            after = bench.trim[cluster]
            if not now.settings.enable or command in (BACKOFF, CLEAR):
                self.memory[cluster] = 0
            elif now.settled and (not now.deeper or after < before[cluster]):
                self.memory[cluster] = after
            if after != before[cluster]:
                self.moving[cluster] = self.move
            elif self.moving[cluster]:
                self.moving[cluster] -= 1


@cocotb.test()
async def memory_climb(dut):
    """Steps climb one per settled cycle to the memory, stop at L and end on a warning edge."""
    bench = await setup(dut, 7)
    quiet_clusters(bench, limit=8, lower=100, upper=110, window=256, holdoff=2)
    bench.now[7].settings.limit = 4
    await bench.tick()
    sequencer = ClimbSequencer(move=6)
    sequencer.memory = [6] * NUM_CLUSTERS
    steps: list[list[int]] = [[] for _ in range(NUM_CLUSTERS)]
    for cycle in range(120):
        bench.now[1].warning = int(cycle >= 16)
        sequencer.present(bench)
        before = list(bench.trim)
        commands = await bench.tick()
        sequencer.follow(bench, before, commands)
        for cluster, command in enumerate(commands):
            if command == LOWER:
                steps[cluster].append(cycle)
    assert steps[0] == [0, 7, 14, 21, 28, 35], steps[0]
    assert all(steps[cluster] == steps[0] for cluster in range(2, 7)), steps
    assert steps[1] == [0, 7, 14], f"steps after the warning edge: {steps[1]}"
    assert steps[7] == [0, 7, 14, 21], f"steps above L: {steps[7]}"
    assert bench.trim == [6, 1, 6, 6, 6, 6, 6, 4], bench.trim
    # the memory forgotten at the back-off follows t again once the domain is settled
    assert sequencer.memory[1] == 1
    assert dut_counts(bench)[0] == [6, 3, 6, 6, 6, 6, 6, 4]


@cocotb.test()
async def random_memory_steps(dut):
    """Random flags, minima and strobes with deeper and the memory left free."""
    bench = await setup(dut, 8)
    rng = bench.rng

    def flip(value: int, rise: float, fall: float) -> int:
        return int(rng.random() < rise) if not value else int(rng.random() >= fall)

    for now in bench.now:
        now.settings = Settings(enable=1, limit=rng.randrange(1, 32), lower=105, upper=115, window=2)
        now.settled = 1

    window_lowers = [0] * NUM_CLUSTERS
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
            now.settled = flip(now.settled, 0.05, 0.02)
            now.busy = flip(now.busy, 0.002, 0.05)
            now.warning = flip(now.warning, 0.004, 0.1)
            now.emergency = int(rng.random() < 0.001)
            now.backoff_ack = int(rng.random() < 0.1)
            now.clear = int(rng.random() < 0.005)
            now.deeper = flip(now.deeper, 0.01, 0.2)
            now.memory = rng.randrange(32)
            now.minimum = max(0, min(255, 125 - 3 * bench.trim[cluster] + rng.randrange(-12, 13)))
        strobe = int(cycle % 5 == 0)
        for now in bench.now:
            now.strobe = strobe
        commands = await bench.tick()
        for cluster, command in enumerate(commands):
            window_lowers[cluster] += int(command == LOWER and bench.last[cluster][1])

    dut._log.info("memory steps %s, TrimLower at window ends %s", bench.steps, window_lowers)
    assert sum(bench.steps) >= 200, f"{sum(bench.steps)} memory steps"
    for cluster in range(NUM_CLUSTERS):
        assert bench.steps[cluster] >= 5, f"cluster {cluster} made {bench.steps[cluster]} memory steps"
        assert window_lowers[cluster] > 0, f"cluster {cluster} never lowered at a window end"
        for command in (KEEP, RAISE, BACKOFF, CLEAR):
            assert bench.issued[cluster][command] > 0, f"cluster {cluster} never issued {COMMAND_NAMES[command]}"


# ---- Transfer rule -----------------------------------------------------------------


async def to_window_end(bench: Bench, cluster: int = 0, limit: int = 40) -> list[int]:
    """Strobes every fourth cycle until the window of the cluster ends, and the
    commands of that cycle. Every cycle before it must give TrimKeep."""
    for cycle in range(limit):
        for now in bench.now:
            now.strobe = int(cycle % 4 == 3)
        commands = await bench.tick()
        if bench.last[cluster][1]:
            for now in bench.now:
                now.strobe = 0
            return commands
        assert all(command in (KEEP, CLEAR) for command in commands), f"cycle {cycle}: {commands}"
    raise AssertionError(f"no window end of cluster {cluster} in {limit} cycles")


@cocotb.test()
async def transfer_conditions(dut):
    """A window end inside the band gives a transfer only with transfer_ok, T < L,
    no hold-off and m at or above LOWER, and a minimum above UPPER stays a window lower."""
    bench = await setup(dut, 9)
    quiet_clusters(bench, limit=8, lower=100, upper=110, window=2, holdoff=0)
    bench.now[3].settings.holdoff = 2
    await bench.tick()

    # hold-off of 2 on cluster 3, from a warning edge
    bench.now[3].warning = 1
    await expect(bench, [KEEP, KEEP, KEEP, BACKOFF] + [KEEP] * 4, "warning edge of cluster 3")
    bench.now[3].warning = 0
    bench.trim = [2] * NUM_CLUSTERS
    bench.trim[2] = 8
    await restart_at(bench)

    for now in bench.now:
        now.transfer_ok = 1
    bench.now[1].transfer_ok = 0
    bench.now[4].minimum = 95
    bench.now[5].minimum = 120
    bench.now[6].minimum = 100
    bench.now[7].minimum = 110
    start = dut_counts(bench)
    commands = await to_window_end(bench)
    assert commands == [LOWER, KEEP, KEEP, KEEP, RAISE, LOWER, LOWER, LOWER], commands
    transfers = [window["transfer"] for window in bench.windows]
    assert transfers == [1, 0, 0, 0, 0, 0, 1, 1], f"transfer flags {transfers}"
    assert all(window["last"] for window in bench.windows)
    await expect(bench, [KEEP] * NUM_CLUSTERS, "cycle after the window end")
    lowered, raised, _ = dut_counts(bench)
    assert lowered == [count + int(command == LOWER) for count, command in zip(start[0], commands)], lowered
    assert raised == [count + int(command == RAISE) for count, command in zip(start[1], commands)], raised

    # the hold-off of cluster 3 has one window end left, then it transfers
    bench.trim[3] = 2
    commands = await to_window_end(bench, 3)
    assert commands[3] == KEEP and not bench.windows[3]["transfer"], commands
    commands = await to_window_end(bench, 3)
    assert commands[3] == LOWER and bench.windows[3]["transfer"], commands

    # at T = 0 a minimum below LOWER neither raises nor transfers
    bench.trim = [0] * NUM_CLUSTERS
    for now in bench.now:
        now.minimum = 99
    commands = await to_window_end(bench)
    assert commands == [KEEP] * NUM_CLUSTERS, commands
    assert not any(window["transfer"] or window["lower"] for window in bench.windows)


@cocotb.test()
async def transfer_same_cycle(dut):
    """A transfer that meets a warning edge, an emergency, the memory, a disable,
    a busy droop or an acknowledge with the warning low."""
    bench = await setup(dut, 10)
    quiet_clusters(bench, limit=8, lower=100, upper=110, window=2, holdoff=3)
    await bench.tick()
    bench.trim = [2] * NUM_CLUSTERS
    bench.trim[6] = 8
    await restart_at(bench)
    for now in bench.now:
        now.transfer_ok = 1

    # strobes until the cycle before the window end
    for cycle in range(40):
        for now in bench.now:
            now.strobe = int(cycle % 4 == 3)
        due = (bench.model.clusters[0].lag == 0 and bench.now[0].strobe and
               bench.model.clusters[0].count == bench.model.clusters[0].window - 1)
        if due:
            break
        await expect(bench, [KEEP] * NUM_CLUSTERS, f"cycle {cycle} of the window")
    else:
        raise AssertionError("no window end")

    bench.now[0].warning = 1
    bench.now[1].emergency = 1
    bench.now[2].deeper = 1
    bench.now[3].settings.enable = 0
    bench.now[4].busy = 1
    bench.now[5].backoff_ack = 1
    bench.now[6].deeper = 1
    bench.now[7].minimum = 99
    commands = await bench.tick()
    assert commands == [BACKOFF, CLEAR, LOWER, CLEAR, KEEP, LOWER, KEEP, RAISE], commands
    transfers = [window["transfer"] for window in bench.windows]
    assert transfers == [0, 0, 1, 0, 0, 1, 0, 0], f"transfer flags {transfers}"
    lasts = [window["last"] for window in bench.windows]
    assert lasts == [0, 0, 1, 0, 0, 1, 1, 1], f"window ends {lasts}"
    assert all(window["restart"] for window in bench.windows)

    # the back-off and the emergency load the hold-off, which then blocks the transfer
    for now in bench.now:
        now.warning = now.emergency = now.busy = now.backoff_ack = now.deeper = 0
        now.minimum = 105
        now.settings.enable = 1
    bench.trim = [2] * NUM_CLUSTERS
    commands = await to_window_end(bench)
    assert commands == [KEEP, KEEP, LOWER, LOWER, LOWER, LOWER, LOWER, LOWER], commands
    assert [window["transfer"] for window in bench.windows] == [0, 0, 1, 1, 1, 1, 1, 1]


@cocotb.test()
async def random_transfers(dut):
    """Random flags, minima, strobes and transfer_ok, with window_o checked every cycle."""
    bench = await setup(dut, 11)
    rng = bench.rng

    def flip(value: int, rise: float, fall: float) -> int:
        return int(rng.random() < rise) if not value else int(rng.random() >= fall)

    for now in bench.now:
        now.settings = Settings(enable=1, limit=rng.randrange(1, 32), lower=105, upper=115, window=2)
        now.settled = 1

    blocked = [0] * NUM_CLUSTERS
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
                cfg.holdoff = rng.choice([0, 0, 1, 2, 3, 255])
            now.settled = flip(now.settled, 0.05, 0.02)
            now.busy = flip(now.busy, 0.002, 0.05)
            now.warning = flip(now.warning, 0.004, 0.1)
            now.emergency = int(rng.random() < 0.001)
            now.backoff_ack = int(rng.random() < 0.1)
            now.clear = int(rng.random() < 0.005)
            now.deeper = flip(now.deeper, 0.005, 0.2)
            now.transfer_ok = flip(now.transfer_ok, 0.05, 0.05)
            now.minimum = max(0, min(255, 120 - 2 * bench.trim[cluster] + rng.randrange(-6, 7)))
        strobe = int(cycle % 5 == 0)
        for now in bench.now:
            now.strobe = strobe
        commands = await bench.tick()
        for cluster, window in enumerate(bench.windows):
            blocked[cluster] += int(window["last"] and bench.now[cluster].transfer_ok and
                                    commands[cluster] != LOWER)
        if cycle % 700 == 699:
            # T falls back so that the limit does not stop the transfers for good
            bench.trim = [rng.randrange(3) for _ in range(NUM_CLUSTERS)]

    dut._log.info("transfers %s, window ends with transfer_ok and no TrimLower %s", bench.transfers, blocked)
    for cluster in range(NUM_CLUSTERS):
        assert bench.transfers[cluster] >= 5, f"cluster {cluster} made {bench.transfers[cluster]} transfers"
        assert blocked[cluster] > 0, f"cluster {cluster} never had a transfer blocked"
