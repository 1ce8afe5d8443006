# =============================================================================
# ldo_tests.py : cocotb tests of the per-core LDO control
# =============================================================================

from __future__ import annotations

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from ldo_model import (
    ABOVE,
    BACKOFFS,
    BELOW,
    BOOSTS,
    BYPASS,
    CORES_PER_CLUSTER,
    COUNT_NAMES,
    DROPOUT,
    FAR_ABOVE,
    FAR_BELOW,
    IN_BAND,
    LEGS_MAX,
    LOWERED,
    MODE_NAMES,
    NUM_CLUSTERS,
    NUM_CORES,
    RAISED,
    RAMP,
    REGULATE,
    SETTINGS_W,
    TRANSFERS,
    Inputs,
    LdoModel,
    Settings,
    Window,
)

SEED = int(os.environ.get("PMC_SEED", "1"))
COUNT_W = 32
CORE_STATUS_W = 15
CORE_W = 17
HINT_W = 4
OPPOINT_W = 81
VID_LOW_LSB = 72
NOT_THERMOMETER = [code for code in range(16) if code not in (FAR_BELOW, BELOW, IN_BAND, ABOVE, FAR_ABOVE)]


def pack(values: list[int], width: int) -> int:
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def unpack(word: int, width: int, count: int) -> list[int]:
    mask = (1 << width) - 1
    return [(word >> (width * index)) & mask for index in range(count)]


def cores_of(cluster: int) -> range:
    return range(cluster * CORES_PER_CLUSTER, (cluster + 1) * CORES_PER_CLUSTER)


# ---- Bench -----------------------------------------------------------------------


class Bench:
    """Drives pmc_ldo once per cycle and checks every output against the model."""

    def __init__(self, dut, seed: int) -> None:
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = LdoModel()
        self.now = Inputs()
        self.cycle = 0
        self.seen_modes: set[tuple[int, int]] = set()

    async def start(self) -> None:
        width = len(self.dut.cfg_i)
        assert width == SETTINGS_W * NUM_CLUSTERS, f"cfg_i is {width} bits, the bench packs {SETTINGS_W}"
        status_w = len(COUNT_NAMES) * NUM_CLUSTERS * COUNT_W + NUM_CORES * CORE_STATUS_W + 1
        for name, want in (("hint_i", HINT_W * NUM_CORES), ("core_o", CORE_W * NUM_CORES), ("status_o", status_w)):
            width = len(getattr(self.dut, name))
            assert width == want, f"{name} is {width} bits, the bench decodes {want}"
        self.dut.rst_ni.value = 0
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        await self.reset(4)

    async def reset(self, cycles: int) -> None:
        """Hold reset for some cycles with the inputs of self.now, checking the
        reset values, and release it at a falling edge."""
        for cycle in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.dut.rst_ni.value = 0
            self.drive()
            await ReadOnly()
            # a reset that is low from time zero takes effect at the first edge
            if cycle:
                self.model.reset()
                self.check()
        await self.tick(release=True)

    def drive(self) -> None:
        dut, now = self.dut, self.now
        dut.cfg_i.value = pack([cfg.pack() for cfg in now.settings], SETTINGS_W)
        dut.cmp_i.value = pack(now.cmp, 4)
        dut.core_min_i.value = pack(now.core_min, 8)
        dut.warning_i.value = pack(now.warning, 1)
        dut.emergency_now_i.value = pack(now.emergency, 1)
        dut.window_i.value = pack([window.pack() for window in now.window], 5)
        # only vid_low is read, so the other fields of the operating point are left random
        oppoint = 0
        for c in range(NUM_CLUSTERS):
            word = self.rng.getrandbits(OPPOINT_W) & ~(0xFF << VID_LOW_LSB)
            oppoint |= (word | (now.vid_low[c] << VID_LOW_LSB)) << (OPPOINT_W * c)
        dut.oppoint_i.value = oppoint
        dut.hold_i.value = pack(now.hold, 1)
        dut.fault_clear_i.value = pack(now.fault_clear, 1)
        dut.clear_i.value = pack(now.clear, 1)
        dut.hint_i.value = pack(now.hint, HINT_W)

    def check(self) -> None:
        dut, model = self.dut, self.model
        where = f"cycle {self.cycle}"
        legs = unpack(int(dut.legs_o.value), 8, NUM_CORES)
        vref = unpack(int(dut.vref_o.value), 8, NUM_CORES)
        core = unpack(int(dut.core_o.value), CORE_W, NUM_CORES)
        status = int(dut.status_o.value)
        core_status = unpack(status >> (1 + len(COUNT_NAMES) * NUM_CLUSTERS * COUNT_W), CORE_STATUS_W, NUM_CORES)
        regulating = model.regulating()
        charges = model.charges()
        for k, state in enumerate(model.cores):
            want = (state.u, state.count, state.mode, state.fault)
            word = core_status[k]
            got = (word >> 11, (word >> 3) & 0xFF, (word >> 1) & 3, word & 1)
            assert got == want, (f"{where}: core {k} (u, count, mode, fault) is {got}, model {want}")
            assert legs[k] == state.count, f"{where}: core {k} legs_o {legs[k]}, model {state.count}"
            assert vref[k] == state.vref, f"{where}: core {k} vref_o {vref[k]}, model {state.vref}"
            want_core = regulating[k] << 16 | state.vref << 8 | charges[k]
            assert core[k] == want_core, (
                f"{where}: core {k} core_o {core[k]:05x}, model regulating {regulating[k]} vid {state.vref} "
                f"charge {charges[k]}")
            self.seen_modes.add((k, state.mode))
        transfer_ok = unpack(int(dut.transfer_ok_o.value), 1, NUM_CLUSTERS)
        assert transfer_ok == model.transfer_ok(self.now), (
            f"{where}: transfer_ok_o {transfer_ok}, model {model.transfer_ok(self.now)}")
        bypass = unpack(int(dut.bypass_o.value), 1, NUM_CLUSTERS)
        want_bypass = [cluster.bypass for cluster in model.clusters]
        assert bypass == want_bypass, f"{where}: bypass_o {bypass}, model {want_bypass}"
        for index, name in enumerate(COUNT_NAMES):
            offset = 1 + (len(COUNT_NAMES) - 1 - index) * NUM_CLUSTERS * COUNT_W
            got_counts = unpack(status >> offset, COUNT_W, NUM_CLUSTERS)
            want_counts = [cluster.counts[index] for cluster in model.clusters]
            assert got_counts == want_counts, f"{where}: {name} counts {got_counts}, model {want_counts}"
        assert status & 1 == model.fault_event, f"{where}: fault_event {status & 1}, model {model.fault_event}"

    async def tick(self, release: bool = False) -> None:
        """Present self.now for one cycle, check, and step the model. Window,
        clear and fault clear pulses last one cycle."""
        await FallingEdge(self.dut.clk_i)
        if release:
            self.dut.rst_ni.value = 1
            self.model.reset()
        self.drive()
        await ReadOnly()
        self.check()
        self.model.step(self.now)
        self.cycle += 1
        self.now.window = [Window() for _ in range(NUM_CLUSTERS)]
        self.now.clear = [0] * NUM_CLUSTERS
        self.now.fault_clear = [0] * NUM_CORES

    async def ticks(self, count: int) -> None:
        for _ in range(count):
            await self.tick()

    # ---- Helpers ------------------------------------------------------------------

    def u(self, k: int) -> int:
        return self.model.cores[k].u

    def mode(self, k: int) -> int:
        return self.model.cores[k].mode

    def count(self, k: int) -> int:
        return self.model.cores[k].count

    def dut_legs(self, k: int) -> int:
        return (int(self.dut.legs_o.value) >> (8 * k)) & 0xFF

    def dut_vref(self, k: int) -> int:
        return (int(self.dut.vref_o.value) >> (8 * k)) & 0xFF

    async def restart(self, clusters) -> None:
        """A restart alone, which loads the window copy."""
        for c in clusters:
            self.now.window[c] = Window(restart=1)
        await self.tick()

    async def window(self, clusters, length: int = 3, lower=(), transfer=()) -> None:
        """A counted window: length cycles that take the minimum, then its end,
        with TrimLower and the transfer flag on the clusters named."""
        for _ in range(length):
            for c in clusters:
                self.now.window[c] = Window(take=1)
            await self.tick()
        for c in clusters:
            self.now.window[c] = Window(restart=1, last=1, lower=int(c in lower or c in transfer),
                                        transfer=int(c in transfer))
        await self.tick()

    async def regulate(self, clusters, trim: int, rail: int = 100, **settings) -> None:
        """Enable the clusters and raise every u of them to trim by window ends
        with minima above UPPER."""
        for c in clusters:
            self.now.settings[c].enable = 0
        await self.tick()
        # the limit is written while the cluster is disabled, as the register block requires
        for c in clusters:
            self.now.settings[c] = Settings(enable=0, limit=settings.get("limit", max(trim, 1)),
                                            lower=settings.get("lower", 100), upper=settings.get("upper", 150),
                                            coarse=settings.get("coarse", 4), ramp=settings.get("ramp", 8),
                                            floor=settings.get("floor", 32), holdoff=settings.get("holdoff", 0),
                                            mask=settings.get("mask", 0xFF))
            self.now.vid_low[c] = rail
        await self.tick()
        for c in clusters:
            self.now.settings[c].enable = 1
            for k in cores_of(c):
                self.now.core_min[k] = 200
                self.now.cmp[k] = IN_BAND
        await self.restart(clusters)
        for _ in range(trim):
            await self.window(clusters)
        await self.ticks(2)
        for c in clusters:
            for k in cores_of(c):
                if (self.now.settings[c].mask >> (k % CORES_PER_CLUSTER)) & 1:
                    assert self.u(k) == trim, f"core {k} reached u {self.u(k)}, not {trim}"
                    assert self.mode(k) == REGULATE, f"core {k} is in {MODE_NAMES[self.mode(k)]}"
        for c in clusters:
            for k in cores_of(c):
                self.now.core_min[k] = 125


async def setup(dut, seed_offset: int = 0) -> Bench:
    bench = Bench(dut, SEED + seed_offset)
    await bench.start()
    return bench


# ---- Fast loop ----------------------------------------------------------------------


@cocotb.test()
async def zone_steps(dut):
    """Every zone moves the count by its step, the floor and 255 stop it, and
    a count at 255 below the reference is dropout."""
    bench = await setup(dut, 1)
    clusters = range(NUM_CLUSTERS)
    await bench.regulate(clusters, 2)
    for c in clusters:
        bench.now.settings[c].coarse = 1 + 2 * c
        bench.now.settings[c].floor = 20 + 10 * c
    await bench.restart(clusters)

    # walk down from 255 by far above, then one of every zone
    sequence = [FAR_ABOVE] * 3 + [ABOVE, IN_BAND, BELOW, FAR_BELOW, ABOVE, ABOVE, IN_BAND]
    for code in sequence:
        before = [bench.count(k) for k in range(NUM_CORES)]
        bench.now.cmp = [code] * NUM_CORES
        await bench.tick()     # into the input flop
        await bench.tick()     # the count moves
        # the first cycle fills the input flop, the second moves the count
        for k in range(NUM_CORES):
            c = k // CORES_PER_CLUSTER
            coarse, floor = 1 + 2 * c, 20 + 10 * c
            step = {FAR_ABOVE: -coarse, ABOVE: -1, IN_BAND: 0, BELOW: 1, FAR_BELOW: coarse}[code]
            want = min(LEGS_MAX, max(floor, before[k] + step))
            assert bench.mode(k) == REGULATE
            assert bench.count(k) == want, f"core {k} code {code:04b}: {before[k]} to {bench.count(k)}"
        bench.now.cmp = [IN_BAND] * NUM_CORES
        await bench.tick()

    # far above until every core sits at its own floor
    bench.now.cmp = [FAR_ABOVE] * NUM_CORES
    await bench.ticks(250)
    for k in range(NUM_CORES):
        assert bench.count(k) == 20 + 10 * (k // CORES_PER_CLUSTER), f"core {k} not at its floor"
        assert bench.dut_legs(k) == bench.count(k)

    # far below until 255, which is dropout in Regulate
    bench.now.cmp = [FAR_BELOW] * NUM_CORES
    await bench.ticks(260)
    for k in range(NUM_CORES):
        assert bench.count(k) == LEGS_MAX and bench.mode(k) == REGULATE
    before = [cluster.counts[DROPOUT] for cluster in bench.model.clusters]
    await bench.ticks(5)
    for c, cluster in enumerate(bench.model.clusters):
        assert cluster.counts[DROPOUT] == before[c] + 5, f"cluster {c} dropout not counted"

    # below at 255 is dropout too, in band is not
    bench.now.cmp = [BELOW] * NUM_CORES
    await bench.ticks(3)
    bench.now.cmp = [IN_BAND] * NUM_CORES
    await bench.ticks(2)
    before = [cluster.counts[DROPOUT] for cluster in bench.model.clusters]
    await bench.ticks(3)
    assert [cluster.counts[DROPOUT] for cluster in bench.model.clusters] == before


@cocotb.test()
async def single_steps(dut):
    """One cycle of each code moves the count by exactly its step."""
    bench = await setup(dut, 2)
    clusters = range(NUM_CLUSTERS)
    await bench.regulate(clusters, 1, coarse=5, floor=10)
    bench.now.cmp = [FAR_ABOVE] * NUM_CORES
    await bench.ticks(21)
    bench.now.cmp = [IN_BAND] * NUM_CORES
    await bench.ticks(2)
    for code, step in ((FAR_ABOVE, -5), (ABOVE, -1), (IN_BAND, 0), (BELOW, 1), (FAR_BELOW, 5)):
        before = [bench.count(k) for k in range(NUM_CORES)]
        bench.now.cmp = [code] * NUM_CORES
        await bench.tick()
        bench.now.cmp = [IN_BAND] * NUM_CORES
        await bench.tick()
        await bench.tick()
        for k in range(NUM_CORES):
            assert bench.count(k) == min(LEGS_MAX, max(10, before[k] + step)), (
                f"core {k} code {code:04b}: {before[k]} to {bench.count(k)}")
            assert bench.dut_legs(k) == bench.count(k)


@cocotb.test()
async def non_thermometer_every_mode(dut):
    """A code that is not a thermometer code sets the fault in Bypass,
    Regulate and Ramp, steps up by COARSE, and takes the core out by the ramp."""
    bench = await setup(dut, 3)
    clusters = range(NUM_CLUSTERS)
    await bench.regulate(range(4), 3, ramp=16, floor=40)
    bench.now.cmp = [FAR_ABOVE] * NUM_CORES
    await bench.ticks(60)
    bench.now.cmp = [IN_BAND] * NUM_CORES
    await bench.ticks(2)

    # put cluster 1 into Ramp by a hold
    bench.now.hold[1] = 1
    await bench.tick()
    bench.now.hold[1] = 0
    await bench.tick()
    assert all(bench.mode(k) == RAMP for k in cores_of(1))
    # clusters 4 to 7 enabled in Bypass
    for c in range(4, NUM_CLUSTERS):
        bench.now.settings[c].enable = 1
    # masked core 0 of cluster 2 sees a bad code with no fault
    bench.now.settings[2].mask = 0xFE

    for index, k in enumerate(range(NUM_CORES)):
        bench.now.cmp[k] = NOT_THERMOMETER[index % len(NOT_THERMOMETER)]
    modes = [bench.mode(k) for k in range(NUM_CORES)]
    counts = [bench.count(k) for k in range(NUM_CORES)]
    await bench.tick()
    bench.now.cmp = [IN_BAND] * NUM_CORES
    await bench.tick()
    assert bench.model.fault_event == 1
    for k in range(NUM_CORES):
        masked = k == 2 * CORES_PER_CLUSTER
        assert bench.model.cores[k].fault == int(not masked), f"core {k} fault"
        if modes[k] == REGULATE and not masked:
            assert bench.count(k) == min(LEGS_MAX, counts[k] + 4)
    await bench.tick()
    assert bench.model.fault_event == 0, "fault event longer than one cycle"
    for k in range(NUM_CORES):
        if k != 2 * CORES_PER_CLUSTER:
            assert bench.u(k) == 0 and bench.mode(k) != REGULATE
    await bench.ticks(20)
    assert all(bench.mode(k) == BYPASS for k in range(NUM_CORES))
    assert {mode for mode in modes} == {BYPASS, REGULATE, RAMP}

    # a clear and a new set in the same cycle: the set wins and raises the event
    bench.now.fault_clear[5] = 1
    bench.now.cmp[5] = 0b0101
    await bench.tick()
    bench.now.cmp[5] = IN_BAND
    bench.now.fault_clear[5] = 1
    await bench.tick()
    assert bench.model.cores[5].fault == 1 and bench.model.fault_event == 1
    bench.now.fault_clear[5] = 1
    await bench.tick()
    assert bench.model.cores[5].fault == 0 and bench.model.fault_event == 0
    # clear every fault and regulate again
    bench.now.fault_clear = [1] * NUM_CORES
    await bench.tick()
    await bench.regulate(range(2), 1)


@cocotb.test()
async def emergency_two_edges(dut):
    """An emergency in cycle t gives 255 legs in cycle t+1 in every mode."""
    bench = await setup(dut, 4)
    clusters = range(NUM_CLUSTERS)
    await bench.regulate(clusters, 2, holdoff=3, floor=32)
    bench.now.cmp = [FAR_ABOVE] * NUM_CORES
    await bench.ticks(60)
    assert all(bench.count(k) == 32 for k in range(NUM_CORES))
    backoffs = [cluster.counts[BACKOFFS] for cluster in bench.model.clusters]

    # one core per cluster, a different one each
    hit = [c * CORES_PER_CLUSTER + c for c in clusters]
    for k in hit:
        bench.now.emergency[k] = 1
    await bench.tick()
    for k in hit:
        bench.now.emergency[k] = 0
    await bench.tick()
    for k in range(NUM_CORES):
        if k in hit:
            assert bench.dut_legs(k) == LEGS_MAX and bench.mode(k) == BYPASS and bench.u(k) == 0
            assert bench.model.cores[k].holdoff == 3
        else:
            assert bench.dut_legs(k) == 32
    assert [cluster.counts[BACKOFFS] for cluster in bench.model.clusters] == [n + 1 for n in backoffs]

    # the hold-off blocks a rise for three window ends
    bench.now.cmp = [IN_BAND] * NUM_CORES
    for k in range(NUM_CORES):
        bench.now.core_min[k] = 200
    for end in range(3):
        await bench.window(clusters)
        assert all(bench.u(k) == 0 for k in hit), f"rise during hold-off at end {end}"
    await bench.window(clusters)
    await bench.tick()
    assert all(bench.u(k) == 1 for k in hit)

    # an emergency in Bypass and in Ramp counts no back-off, and in Ramp still gives 255
    bench.now.hold[0] = 1
    await bench.tick()
    bench.now.hold[0] = 0
    await bench.tick()
    assert bench.mode(1) == RAMP
    before = bench.model.clusters[0].counts[BACKOFFS]
    bench.now.emergency[1] = 1
    await bench.tick()
    bench.now.emergency[1] = 0
    await bench.tick()
    assert bench.dut_legs(1) == LEGS_MAX and bench.mode(1) == BYPASS
    assert bench.model.clusters[0].counts[BACKOFFS] == before + 1
    bench.now.emergency[1] = 1
    await bench.tick()
    bench.now.emergency[1] = 0
    await bench.tick()
    assert bench.model.clusters[0].counts[BACKOFFS] == before + 1


@cocotb.test()
async def ramp_out(dut):
    """With u at zero the count rises by RAMP each cycle until 255."""
    bench = await setup(dut, 5)
    ramps = [1, 3, 8, 16, 100, 200, 254, 255]
    await bench.regulate(range(NUM_CLUSTERS), 1, floor=0)
    for c in range(NUM_CLUSTERS):
        bench.now.settings[c].ramp = ramps[c]
        bench.now.settings[c].floor = 5
    await bench.restart(range(NUM_CLUSTERS))
    bench.now.cmp = [FAR_ABOVE] * NUM_CORES
    await bench.ticks(70)
    assert all(bench.count(k) == 5 for k in range(NUM_CORES))

    counts = {k: [bench.count(k)] for k in range(NUM_CORES)}
    for c in range(NUM_CLUSTERS):
        bench.now.settings[c].enable = 0
    for _ in range(260):
        await bench.tick()
        for k in range(NUM_CORES):
            counts[k].append(bench.count(k))
    for k in range(NUM_CORES):
        ramp = ramps[k // CORES_PER_CLUSTER]
        want = [min(LEGS_MAX, 5 + ramp * n) for n in range(len(counts[k]))]
        assert counts[k] == want, f"core {k} ramp {counts[k][:8]}..."
        assert bench.mode(k) == BYPASS


# ---- Core trim ---------------------------------------------------------------------


@cocotb.test()
async def window_rise_blocking(dut):
    """A window end above UPPER raises u unless one of its conditions blocks
    it: the limit (cluster 1), R_low at u (2), the hold-off (3), TrimLower at
    the same end (4), the ramp (5), a minimum exactly at UPPER (6) or a hold (7)."""
    bench = await setup(dut, 6)
    clusters = range(NUM_CLUSTERS)
    await bench.regulate([0, 3, 4, 5, 6, 7], 2, rail=100, limit=4, holdoff=2)
    await bench.regulate([1], 2, rail=100, limit=2, holdoff=2)
    await bench.regulate([2], 2, rail=2, limit=4, holdoff=2)
    bench.now.cmp = [FAR_ABOVE] * NUM_CORES
    await bench.ticks(60)
    bench.now.cmp = [IN_BAND] * NUM_CORES
    for k in range(NUM_CORES):
        bench.now.core_min[k] = 150 if k in cores_of(6) else 200
    await bench.ticks(2)

    # a warning edge on cluster 3 loads the hold-off, which blocks one end and
    # is at one for the next
    for k in cores_of(3):
        bench.now.warning[2 * k + 1] = 1
    await bench.tick()
    assert all(bench.u(k) == 0 and bench.model.cores[k].holdoff == 2 for k in cores_of(3))
    await bench.window([3])
    assert all(bench.u(k) == 0 and bench.model.cores[k].holdoff == 1 for k in cores_of(3))
    await bench.ticks(40)
    assert all(bench.mode(k) == BYPASS for k in cores_of(3))

    # cluster 5 ramps out by a one-cycle hold, cluster 7 is held
    bench.now.hold[5] = 1
    await bench.tick()
    bench.now.hold[5] = 0
    bench.now.hold[7] = 1
    assert all(bench.mode(k) == RAMP for k in cores_of(5))
    before = [bench.u(k) for k in range(NUM_CORES)]
    await bench.window(clusters, lower=[4])
    await bench.tick()
    want = [3, 2, 2, 0, 2, 0, 2, 0]
    for k in range(NUM_CORES):
        c = k // CORES_PER_CLUSTER
        assert bench.u(k) == want[c], f"core {k} u from {before[k]} to {bench.u(k)}, want {want[c]}"
        assert bench.dut_vref(k) == bench.now.vid_low[c] - want[c]

    # with the blocks gone each rises, except at the limit, at R_low and at UPPER
    bench.now.hold[7] = 0
    await bench.ticks(40)
    assert all(bench.mode(k) == BYPASS for k in cores_of(5))
    await bench.window(clusters)
    await bench.tick()
    want = [4, 2, 2, 1, 3, 1, 2, 1]
    for k in range(NUM_CORES):
        c = k // CORES_PER_CLUSTER
        assert bench.u(k) == want[c], f"core {k} u {bench.u(k)}, want {want[c]} after the blocks"
    for k in cores_of(6):
        bench.now.core_min[k] = 151
    await bench.ticks(2)
    await bench.window([6])
    await bench.tick()
    assert all(bench.u(k) == 3 for k in cores_of(6))


@cocotb.test()
async def window_fall(dut):
    """A window minimum below LOWER takes one step off u, one at LOWER keeps it."""
    bench = await setup(dut, 7)
    clusters = range(NUM_CLUSTERS)
    await bench.regulate(clusters, 3, rail=60, limit=5)
    raised = [cluster.counts[RAISED] for cluster in bench.model.clusters]
    for k in range(NUM_CORES):
        c = k // CORES_PER_CLUSTER
        bench.now.core_min[k] = 99 if c % 2 else 100
    await bench.ticks(2)
    await bench.window(clusters)
    await bench.tick()
    for k in range(NUM_CORES):
        c = k // CORES_PER_CLUSTER
        assert bench.u(k) == (2 if c % 2 else 3), f"core {k} u {bench.u(k)}"
        assert bench.dut_vref(k) == 60 - bench.u(k)
    # one low code in the middle of a window is enough
    for k in range(NUM_CORES):
        bench.now.core_min[k] = 130
    for c in clusters:
        bench.now.window[c] = Window(take=1)
    await bench.tick()
    bench.now.core_min[3] = 20
    for c in clusters:
        bench.now.window[c] = Window(take=1)
    await bench.tick()
    bench.now.core_min[3] = 130
    await bench.window(clusters)
    await bench.tick()
    assert bench.u(3) == 2 and bench.u(4) == 3
    # falls until zero take the core out by the ramp
    for k in range(NUM_CORES):
        bench.now.core_min[k] = 50
    for _ in range(4):
        await bench.window(clusters)
    await bench.ticks(40)
    assert all(bench.u(k) == 0 and bench.mode(k) == BYPASS for k in range(NUM_CORES))
    assert all(cluster.counts[RAISED] > raised[c] for c, cluster in enumerate(bench.model.clusters))


@cocotb.test()
async def rail_falls(dut):
    """A fall of R_low lowers u by the same steps, so vref_o holds still, and a
    fall larger than u takes the core to bypass."""
    bench = await setup(dut, 8)
    clusters = range(NUM_CLUSTERS)
    await bench.regulate(clusters, 6, rail=80, limit=15)
    falls = [1, 2, 3, 6, 7, 15, 1, 0]
    vref = [bench.dut_vref(k) for k in range(NUM_CORES)]
    assert all(value == 74 for value in vref)
    for c in clusters:
        bench.now.vid_low[c] = 80 - falls[c]
    await bench.tick()
    await bench.tick()
    for k in range(NUM_CORES):
        c = k // CORES_PER_CLUSTER
        assert bench.u(k) == max(0, 6 - falls[c])
        if falls[c] <= 6:
            assert bench.dut_vref(k) == 74, f"core {k} vref moved to {bench.dut_vref(k)}"
        else:
            assert bench.dut_vref(k) == 80 - falls[c]
    # a fall of one step at a time
    for step in range(3):
        bench.now.vid_low[6] -= 1
        await bench.ticks(2)
        assert all(bench.dut_vref(k) == 74 for k in cores_of(6))
    # a raise leaves u alone and the reference rises with the rail
    bench.now.vid_low[7] = 85
    await bench.ticks(2)
    assert all(bench.u(k) == 6 and bench.dut_vref(k) == 79 for k in cores_of(7))
    # a fall in the cycle of a window end with a rise: the rise lowers vref by one
    for k in cores_of(7):
        bench.now.core_min[k] = 200
    await bench.ticks(2)
    bench.now.vid_low[7] = 83
    for c in clusters:
        bench.now.window[c] = Window(restart=1, last=1)
    await bench.tick()
    await bench.tick()
    assert all(bench.u(k) == 5 and bench.dut_vref(k) == 78 for k in cores_of(7))


@cocotb.test()
async def hold_mask_limit(dut):
    """hold_i, a mask bit and L_ldo each keep u at zero or at the limit."""
    bench = await setup(dut, 9)
    clusters = range(NUM_CLUSTERS)
    await bench.regulate(clusters, 1, limit=3)
    for k in range(NUM_CORES):
        bench.now.core_min[k] = 200
    # hold on cluster 0, mask of cores 1 and 6 on cluster 1
    bench.now.hold[0] = 1
    bench.now.settings[1].mask = 0xBD
    for _ in range(5):
        await bench.window(clusters)
    await bench.ticks(40)
    for k in range(NUM_CORES):
        c, j = divmod(k, CORES_PER_CLUSTER)
        if c == 0 or (c == 1 and j in (1, 6)):
            assert bench.u(k) == 0 and bench.mode(k) == BYPASS
        else:
            assert bench.u(k) == 3, f"core {k} u {bench.u(k)} not at the limit"
    assert bench.model.transfer_ok(bench.now)[2] == 1
    assert bench.model.transfer_ok(bench.now)[1] == 0
    assert bench.model.transfer_ok(bench.now)[0] == 0
    bench.now.hold[0] = 0
    bench.now.settings[1].mask = 0xFF
    # mask 0 blocks the transfer
    bench.now.settings[3].mask = 0
    await bench.ticks(2)
    assert bench.model.transfer_ok(bench.now)[3] == 0
    # a new limit, written with the cluster disabled
    bench.now.settings[2].enable = 0
    await bench.ticks(30)
    bench.now.settings[2].limit = 15
    await bench.tick()
    bench.now.settings[2].enable = 1
    await bench.restart([2])
    for _ in range(16):
        await bench.window([2])
    await bench.tick()
    assert all(bench.u(k) == 15 for k in cores_of(2))


@cocotb.test()
async def transfers_and_counts(dut):
    """transfer_ok_o follows u and LOWER, transfers are counted, and a clear
    in the cycle of an addition leaves that addition."""
    bench = await setup(dut, 10)
    clusters = range(NUM_CLUSTERS)
    await bench.regulate(clusters, 2, limit=6)
    for k in range(NUM_CORES):
        bench.now.core_min[k] = 120
    await bench.ticks(3)
    assert bench.model.transfer_ok(bench.now) == [1] * NUM_CLUSTERS
    # one core of cluster 4 with a minimum below LOWER blocks the transfer in
    # the window, and the restart clears it
    bench.now.core_min[4 * CORES_PER_CLUSTER + 3] = 90
    for c in clusters:
        bench.now.window[c] = Window(take=1)
    await bench.ticks(3)
    assert bench.model.transfer_ok(bench.now)[4] == 0
    bench.now.core_min[4 * CORES_PER_CLUSTER + 3] = 120
    await bench.restart(clusters)
    await bench.ticks(2)
    assert bench.model.transfer_ok(bench.now)[4] == 1

    # a transfer: the window end with TrimLower, then the rail falls a step
    for c in clusters:
        bench.now.window[c] = Window(restart=1, last=1, lower=1, transfer=1)
    await bench.tick()
    for c in clusters:
        bench.now.vid_low[c] -= 1
    await bench.ticks(2)
    assert all(bench.u(k) == 1 for k in range(NUM_CORES))
    assert all(cluster.counts[TRANSFERS] == 1 for cluster in bench.model.clusters)

    # clear in the cycle of an addition on every count, seen two edges later
    for k in range(NUM_CORES):
        bench.now.core_min[k] = 200
    await bench.ticks(2)
    bench.now.clear = [1] * NUM_CLUSTERS
    for c in clusters:
        bench.now.window[c] = Window(restart=1, last=1, transfer=1)
    await bench.tick()
    bench.now.clear = [1] * NUM_CLUSTERS
    await bench.tick()
    assert all(cluster.counts[LOWERED] == CORES_PER_CLUSTER for cluster in bench.model.clusters)
    assert all(cluster.counts[TRANSFERS] == 1 for cluster in bench.model.clusters)
    await bench.tick()
    assert all(sum(cluster.counts) == 0 for cluster in bench.model.clusters)
    # back-offs, raises and dropout with a clear in the same cycle
    bench.now.cmp = [FAR_BELOW] * NUM_CORES
    await bench.ticks(4)
    for k in cores_of(0):
        bench.now.warning[2 * k] = 1
    for k in range(NUM_CORES):
        bench.now.core_min[k] = 10
    await bench.ticks(2)
    for c in clusters:
        bench.now.window[c] = Window(restart=1, last=1)
    bench.now.clear = [1] * NUM_CLUSTERS
    await bench.ticks(2)
    counts = bench.model.clusters
    assert counts[0].counts[BACKOFFS] == 0 and counts[1].counts[RAISED] == CORES_PER_CLUSTER
    assert counts[1].counts[DROPOUT] == 1
    await bench.ticks(5)


@cocotb.test()
async def reset_while_regulating(dut):
    """A reset puts every core in bypass at 255 with u at zero."""
    bench = await setup(dut, 11)
    await bench.regulate(range(NUM_CLUSTERS), 4, limit=8)
    bench.now.cmp = [FAR_ABOVE] * NUM_CORES
    await bench.ticks(40)
    assert all(bench.count(k) < LEGS_MAX for k in range(NUM_CORES))
    await bench.reset(3)
    await bench.tick()
    assert all(bench.dut_legs(k) == LEGS_MAX for k in range(NUM_CORES))
    # settings are still enabled, so the cores climb back after reset
    bench.now.cmp = [IN_BAND] * NUM_CORES
    for k in range(NUM_CORES):
        bench.now.core_min[k] = 200
    await bench.restart(range(NUM_CLUSTERS))
    await bench.window(range(NUM_CLUSTERS))
    await bench.ticks(3)
    assert all(bench.mode(k) == REGULATE for k in range(NUM_CORES))


# ---- Boost ------------------------------------------------------------------------


@cocotb.test()
async def boost_from_hints(dut):
    """A hint step of THRESHOLD boosts for WINDOW cycles, holds the count at 255
    for HOLD cycles after the last boost with the charge at R, and ends a ramp."""
    bench = await setup(dut, 13)
    clusters = range(NUM_CLUSTERS)
    rail, trim = 100, 5
    await bench.regulate(clusters, trim, rail=rail, floor=32)
    bench.now.cmp = [FAR_ABOVE] * NUM_CORES
    await bench.ticks(60)
    assert all(bench.count(k) == 32 for k in range(NUM_CORES))

    # above the band the count leaves 255 one leg a cycle, and cluster 7 keeps the boost off in band
    bench.now.cmp = [ABOVE] * NUM_CORES
    for c in clusters:
        settings = bench.now.settings[c]
        settings.boost_enable = int(c != 7)
        settings.boost_window = 1 + c % 4
        settings.boost_threshold = 4
        settings.boost_hold = 6 + c
    for k in cores_of(7):
        bench.now.cmp[k] = IN_BAND
    await bench.ticks(6)
    boosts = [cluster.counts[BOOSTS] for cluster in bench.model.clusters]

    # hint step of 5 in cycle t, so B in cycles t to t + Wb - 1
    bench.now.hint = [5] * NUM_CORES
    await bench.tick()
    longest = max(1 + c % 4 + 6 + c for c in clusters)
    counts = {k: [] for k in range(NUM_CORES)}
    charges = {k: [] for k in range(NUM_CORES)}
    for _ in range(longest + 2):
        for k in range(NUM_CORES):
            counts[k].append(bench.count(k))
            charges[k].append(bench.model.cores[k].charge)
        await bench.tick()
    for c in clusters:
        window, hold = 1 + c % 4, 6 + c
        added = bench.model.clusters[c].counts[BOOSTS] - boosts[c]
        for k in cores_of(c):
            assert bench.u(k) == trim and bench.mode(k) == REGULATE, f"core {k} left regulation"
            if c == 7:
                assert set(counts[k]) == {32}, f"core {k} moved without the boost: {counts[k]}"
                assert set(charges[k]) == {rail - trim}, f"core {k} charges {charges[k]}"
                continue
            # counts[k][j] is the count of cycle t + 1 + j, 255 through t + Wb + HOLD
            held = window + hold
            assert counts[k][:held] == [LEGS_MAX] * held, f"core {k} counts {counts[k]}"
            assert counts[k][held] == LEGS_MAX - 1, f"core {k} counts {counts[k]}"
            # charges[k][j] describes cycle t + j, boosted or held through t + Wb + HOLD - 1
            assert charges[k][:held] == [rail] * held, f"core {k} charges {charges[k]}"
            assert charges[k][held] == rail - trim + 4, f"core {k} charges {charges[k]}"
        assert added == (0 if c == 7 else CORES_PER_CLUSTER * window), f"cluster {c} counted {added} boosts"

    # a falling hint never boosts
    boosts = [cluster.counts[BOOSTS] for cluster in bench.model.clusters]
    bench.now.hint = [0] * NUM_CORES
    await bench.ticks(6)
    assert [cluster.counts[BOOSTS] for cluster in bench.model.clusters] == boosts

    # a boost in Ramp ends the ramp at 255 in Bypass
    bench.now.hold[0] = 1
    await bench.tick()
    bench.now.hold[0] = 0
    assert all(bench.mode(k) == RAMP and bench.count(k) < LEGS_MAX for k in cores_of(0))
    bench.now.hint = [4] * NUM_CORES
    await bench.tick()
    for k in cores_of(0):
        assert bench.mode(k) == BYPASS and bench.count(k) == LEGS_MAX, f"core {k} still ramps"
    await bench.ticks(4)


# ---- Random ------------------------------------------------------------------------


@cocotb.test()
async def random_traffic(dut):
    """Random codes, windows, rails, flags and settings within the register rules."""
    bench = await setup(dut, 12)
    rng = bench.rng
    now = bench.now
    disabled_for = [0] * NUM_CLUSTERS
    lag = [0] * NUM_CLUSTERS
    for c in range(NUM_CLUSTERS):
        now.settings[c] = Settings(enable=1, limit=rng.randrange(1, 16), lower=110, upper=130,
                                   holdoff=rng.choice([0, 1, 2]), boost_enable=int(c % 4 != 3),
                                   boost_window=rng.randrange(1, 5), boost_threshold=rng.randrange(1, 8),
                                   boost_hold=rng.choice([0, 1, 8, 32]))
        now.vid_low[c] = rng.randrange(0, 151) if c else 3
    level = [125] * NUM_CORES
    events = {"rise": 0, "fall": 0, "zero_d": 0, "bad": 0, "dropout": 0, "boost": 0}

    for cycle in range(15000):
        for c in range(NUM_CLUSTERS):
            cfg = now.settings[c]
            if cfg.enable and rng.random() < 0.002:
                cfg.enable = 0
            elif not cfg.enable and disabled_for[c] > 3 and rng.random() < 0.05:
                cfg.enable = 1
            if not cfg.enable and disabled_for[c] >= 1 and rng.random() < 0.2:
                cfg.limit = rng.randrange(16)
            disabled_for[c] = 0 if cfg.enable else disabled_for[c] + 1
            if rng.random() < 0.004:
                cfg.mask = rng.choice([0xFF, 0xFF, 0x7F, 0x00, rng.randrange(256)])
            if rng.random() < 0.003:
                cfg.lower = rng.randrange(100, 130)
                cfg.upper = rng.randrange(cfg.lower, 140)
                cfg.coarse = rng.randrange(1, 16)
                cfg.ramp = rng.choice([1, 4, 8, 16, 64, rng.randrange(1, 256)])
                cfg.floor = rng.choice([0, 32, 32, 128, rng.randrange(256)])
                cfg.holdoff = rng.choice([0, 0, 1, 3, 255])
            # boost settings act in the cycle they are presented
            if rng.random() < 0.002:
                cfg.boost_enable = int(rng.random() < 0.7)
                cfg.boost_window = rng.randrange(1, 5)
                cfg.boost_threshold = rng.randrange(1, 16)
                cfg.boost_hold = rng.choice([0, 1, 4, 32, 255, rng.randrange(256)])
            # rail: mostly still, falls of one or more steps, raises
            r = rng.random()
            if r < 0.01:
                now.vid_low[c] = max(0, now.vid_low[c] - rng.choice([1, 1, 2, 5, 16]))
            elif r < 0.015:
                now.vid_low[c] = min(150, now.vid_low[c] + rng.choice([1, 3, 10]))
            now.hold[c] = int(rng.random() < 0.05) if not now.hold[c] else int(rng.random() < 0.8)
            now.clear[c] = int(rng.random() < 0.003)
            # windows in the pattern of pmc_vtr: an end restarts, takes after a lag
            restart = rng.random() < 0.08
            last = restart and rng.random() < 0.6
            lower = restart and rng.random() < 0.2
            transfer = last and lower and rng.random() < 0.5
            take = not restart and lag[c] == 0
            lag[c] = 2 if restart else max(0, lag[c] - 1)
            now.window[c] = Window(int(restart), int(take), int(last), int(lower), int(transfer))
        for k in range(NUM_CORES):
            level[k] = max(0, min(255, level[k] + rng.randrange(-3, 4)))
            if rng.random() < 0.01:
                level[k] = rng.choice([60, 105, 115, 125, 135, 160, 200])
            now.core_min[k] = max(0, min(255, level[k] + rng.randrange(-4, 5)))
            r = rng.random()
            count = bench.count(k)
            if r < 0.0025:
                now.cmp[k] = rng.choice([code for code in range(16)])
            elif count > 180:
                now.cmp[k] = rng.choice([FAR_ABOVE, ABOVE, ABOVE, IN_BAND, BELOW])
            elif count < 60:
                now.cmp[k] = rng.choice([FAR_BELOW, BELOW, BELOW, IN_BAND, ABOVE])
            else:
                now.cmp[k] = rng.choice([FAR_ABOVE, ABOVE, IN_BAND, IN_BAND, BELOW, FAR_BELOW])
            now.emergency[k] = int(rng.random() < 0.001)
            # issue hints mostly still, with steps up and down
            if rng.random() < 0.01:
                now.hint[k] = rng.randrange(16)
            elif rng.random() < 0.05:
                now.hint[k] = max(0, min(15, now.hint[k] + rng.choice([-1, 1])))
            now.fault_clear[k] = int(rng.random() < 0.02)
        for m in range(2 * NUM_CORES):
            w = now.warning[m]
            now.warning[m] = int(rng.random() < 0.0005) if not w else int(rng.random() < 0.9)
        await bench.tick()
        for event in bench.model.events:
            events["rise"] += event.rise and not event.zero
            events["fall"] += event.fall and not event.zero
            events["zero_d"] += event.d > 0
            events["bad"] += event.bad
            events["dropout"] += event.dropout
            events["boost"] += event.boost

    dut._log.info(f"events {events}")
    totals = [sum(cluster.counts[i] for cluster in bench.model.clusters) for i in range(len(COUNT_NAMES))]
    dut._log.info("counts " + ", ".join(f"{name} {n}" for name, n in zip(COUNT_NAMES, totals)))
    for name, total in events.items():
        assert total > 0, f"no {name} in the random run"
    for k in range(NUM_CORES):
        for mode in (BYPASS, REGULATE, RAMP):
            assert (k, mode) in bench.seen_modes, f"core {k} never in {MODE_NAMES[mode]}"
