# =============================================================================
# droop_tests.py : cocotb tests of the droop path and the predictor merge
# =============================================================================

from __future__ import annotations

import json
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from droop_model import (
    CORES_PER_CLUSTER,
    HOLD,
    IDLE,
    MONITORS_PER_CLUSTER,
    NUM_CLUSTERS,
    NUM_CORES,
    NUM_MONITORS,
    RELEASE,
    DdtConfig,
    DroopModel,
    DrpConfig,
    Inputs,
)

LATENCY_LIMIT = 3
SEED = int(os.environ.get("PMC_SEED", "1"))


def pack(values: list[int], width: int) -> int:
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def unpack(word: int, width: int, count: int) -> list[int]:
    mask = (1 << width) - 1
    return [(word >> (width * index)) & mask for index in range(count)]


def bits(word: int, count: int) -> list[int]:
    return [(word >> index) & 1 for index in range(count)]


# ---- Bench -----------------------------------------------------------------------


class Bench:
    """Drives the pair once per cycle and checks every output against the model."""

    def __init__(self, dut, seed: int) -> None:
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = DroopModel()
        self.codes = [255] * NUM_MONITORS
        self.warning = [0] * NUM_CLUSTERS
        self.emergency = [0] * NUM_CLUSTERS
        self.drp = DrpConfig()
        self.div_failed = [0] * NUM_CLUSTERS
        self.min_clear = 0
        self.table = {"valid": 0, "write": 0, "address": 0, "data": 0}
        self.table_answered = 0
        self.hints = [0] * NUM_CORES
        self.ddt = [DdtConfig() for _ in range(NUM_CLUSTERS)]
        self.ddt_clear = [0] * NUM_CLUSTERS
        self.hint_storm = False
        self.answer_due: list[tuple[int, int, int]] = []
        self.predictor_answers = 0
        self.load = [0] * NUM_CLUSTERS
        self.cycle = 0
        self.in_reset = True
        self.checks = 0
        # target 1 bookkeeping
        self.pending: list[tuple[int, int, int]] = []
        self.crossed: list[tuple[int, int]] = []
        self.latencies: list[int] = []

    # ---- Clock and reset ----------------------------------------------------------

    async def start(self) -> None:
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        self.drive()
        await self.reset(4)

    async def reset(self, cycles: int) -> None:
        self.dut.rst_ni.value = 0
        self.in_reset = True
        self.pending.clear()
        self.crossed.clear()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.expect_reset_outputs()
        self.model.reset()
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.check()

    def expect_reset_outputs(self) -> None:
        dut = self.dut
        assert int(dut.skip_ratio_o.value) == 0, "skip ratio not zero in reset"
        assert int(dut.throttle_o.value) == 0, "throttle not zero in reset"
        assert int(dut.busy_o.value) == 0, "busy in reset"
        assert int(dut.table_ready_o.value) == 0, "table ready in reset"
        assert int(dut.emergency_now_o.value) == 0, "emergency in reset"
        assert int(dut.ddt_state_o.value) == 0, "predictor not idle in reset"
        assert int(dut.ddt_pre_skip_o.value) == 0, "pre-skip not zero in reset"
        assert int(dut.ddt_pre_throttle_o.value) == 0, "pre-throttle not zero in reset"
        assert int(dut.ddt_events_o.value) == 0, "event count not zero in reset"

    # ---- One cycle -----------------------------------------------------------------------

    def inputs(self) -> Inputs:
        return Inputs(
            codes=list(self.codes),
            warning=list(self.warning),
            emergency=list(self.emergency),
            drp=DrpConfig(**vars(self.drp)),
            table_valid=self.table["valid"],
            table_write=self.table["write"],
            table_address=self.table["address"],
            table_data=self.table["data"],
            min_clear=self.min_clear,
            div_failed=list(self.div_failed),
            hints=list(self.hints),
            ddt=[DdtConfig(**vars(cfg)) for cfg in self.ddt],
            ddt_clear=list(self.ddt_clear),
        )

    def drive(self) -> None:
        dut = self.dut
        dut.mon_code_i.value = pack(self.codes, 8)
        dut.warning_threshold_i.value = pack(self.warning, 8)
        dut.emergency_threshold_i.value = pack(self.emergency, 8)
        dut.emergency_level_i.value = self.drp.emergency_level
        dut.hold_i.value = self.drp.hold
        dut.release_step_i.value = self.drp.release_step
        dut.dwell_i.value = self.drp.dwell
        dut.escalate_step_i.value = self.drp.escalate_step
        dut.emergency_throttle_i.value = self.drp.emergency_throttle
        dut.warning_throttle_i.value = self.drp.warning_throttle
        dut.fallback_i.value = self.drp.fallback
        dut.throttle_step_i.value = self.drp.throttle_step
        dut.table_valid_i.value = self.table["valid"]
        dut.table_write_i.value = self.table["write"]
        dut.table_address_i.value = self.table["address"]
        dut.table_write_data_i.value = self.table["data"]
        dut.min_clear_i.value = self.min_clear
        dut.div_failed_i.value = pack(self.div_failed, 1)
        dut.issue_hint_i.value = pack(self.hints, 4)
        dut.ddt_enable_i.value = pack([cfg.enable for cfg in self.ddt], 1)
        dut.ddt_window_i.value = pack([cfg.window for cfg in self.ddt], 4)
        dut.ddt_rise_i.value = pack([cfg.rise for cfg in self.ddt], 7)
        dut.ddt_level_i.value = pack([cfg.level for cfg in self.ddt], 7)
        dut.ddt_throttle_i.value = pack([cfg.throttle for cfg in self.ddt], 3)
        dut.ddt_skip_i.value = pack([cfg.skip for cfg in self.ddt], 4)
        dut.ddt_hold_i.value = pack([cfg.hold for cfg in self.ddt], 16)
        dut.ddt_dwell_i.value = pack([cfg.dwell for cfg in self.ddt], 16)
        dut.ddt_clear_i.value = pack(self.ddt_clear, 1)

    async def tick(self, cycles: int = 1) -> None:
        """Present the current inputs for one cycle, clock, then check."""
        for _ in range(cycles):
            self.drive()
            snapshot = self.inputs()
            self.start_latency(snapshot.drp.emergency_level)
            await RisingEdge(self.dut.clk_i)
            await FallingEdge(self.dut.clk_i)
            self.model.step(snapshot)
            self.cycle += 1
            self.check()

    def check(self) -> None:
        dut, model = self.dut, self.model
        self.checks += 1
        where = f"cycle {self.cycle}"

        def same(name: str, got, want) -> None:
            assert got == want, f"{where}: {name} is {got}, model {want}"

        skip = unpack(int(dut.skip_ratio_o.value), 4, NUM_CLUSTERS)
        same("skip_ratio_o", skip, model.skip())
        same("status skip", unpack(int(dut.status_skip_o.value), 4, NUM_CLUSTERS), model.skip())
        same("state", unpack(int(dut.state_o.value), 2, NUM_CLUSTERS), model.state())
        same("busy_o", bits(int(dut.busy_o.value), NUM_CLUSTERS), [int(s != IDLE) for s in model.state()])
        same("throttle_o", unpack(int(dut.throttle_o.value), 3, NUM_CORES), model.throttle)
        same("droop_event", int(dut.droop_event_o.value), model.droop_event)
        same("emergency_o", bits(int(dut.emergency_o.value), NUM_MONITORS), model.emergency_flag)
        same("warning_o", bits(int(dut.warning_o.value), NUM_MONITORS), model.warning_flag)
        now = model.emergency_now()
        same("emergency_now_o", bits(int(dut.emergency_now_o.value), NUM_CLUSTERS), now)
        same("core_live", unpack(int(dut.core_live_o.value), 8, NUM_CORES), model.core_live)
        same("core_lowest", unpack(int(dut.core_lowest_o.value), 8, NUM_CORES), model.core_lowest)
        same("cluster_live", unpack(int(dut.cluster_live_o.value), 8, NUM_CLUSTERS), model.cluster_live)
        same(
            "cluster_lowest",
            unpack(int(dut.cluster_lowest_o.value), 8, NUM_CLUSTERS),
            model.cluster_lowest,
        )
        same("table ready", int(dut.table_ready_o.value), model.ready)
        predictors = model.predictors
        same("predictor state", unpack(int(dut.ddt_state_o.value), 2, NUM_CLUSTERS), [p.state for p in predictors])
        same("pre-skip", unpack(int(dut.ddt_pre_skip_o.value), 4, NUM_CLUSTERS), [p.pre_skip for p in predictors])
        same(
            "pre-throttle",
            unpack(int(dut.ddt_pre_throttle_o.value), 3, NUM_CLUSTERS),
            [p.pre_throttle for p in predictors],
        )
        same("event counts", unpack(int(dut.ddt_events_o.value), 32, NUM_CLUSTERS), [p.events for p in predictors])
        same("predictor active", bits(int(dut.ddt_active_o.value), NUM_CLUSTERS), [int(p.state != IDLE) for p in predictors])
        if model.ready:
            same("table read data", int(dut.table_read_data_o.value), model.read_data)

        self.track_latency(skip, now)

    # ---- Target 1 ---------------------------------------------------------------------------

    def start_latency(self, level: int) -> None:
        """Give the crossings of the last cycle the level presented in this one."""
        skip = unpack(int(self.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)
        for start, cluster in self.crossed:
            if skip[cluster] >= level:
                self.latencies.append(0)
            else:
                self.pending.append((start, cluster, level))
        self.crossed = []

    def track_latency(self, skip: list[int], now: list[int]) -> None:
        """Cycles from a crossing at the input flop to the skip ratio at its output flop.

        The crossing comes from the model's own compare, and the skip ratio is
        read from the design.  The level to reach is the one presented in the
        next cycle, which differs from that of the crossing's cycle where a
        storm segment writes new settings.
        """
        still = []
        for start, cluster, level in self.pending:
            if skip[cluster] >= level:
                self.latencies.append(self.cycle - start)
            elif self.cycle - start > LATENCY_LIMIT:
                raise AssertionError(
                    f"cycle {self.cycle}: cluster {cluster} crossed in cycle {start} "
                    f"and its skip ratio is still {skip[cluster]} < {level}"
                )
            else:
                still.append((start, cluster, level))
        self.pending = still
        for cluster in range(NUM_CLUSTERS):
            if now[cluster]:
                self.crossed.append((self.cycle, cluster))

    # ---- Helpers --------------------------------------------------------------------------

    def code_at(self, monitor: int, calibrated: int) -> int:
        """Raw code whose calibrated value is calibrated, with the model's offset."""
        return max(0, min(255, calibrated - self.model.offset[monitor]))

    async def table_access(self, write: int, address: int, data: int = 0, hold_in_ready: bool = False) -> int:
        self.table.update(valid=1, write=write, address=address, data=data)
        for _ in range(8):
            await self.tick()
            if self.model.ready:
                value = int(self.dut.table_read_data_o.value)
                if not hold_in_ready:
                    self.table["valid"] = 0
                else:
                    await self.tick()
                    self.table["valid"] = 0
                return value
        raise AssertionError("table request not answered within 8 cycles")

    def quiet(self) -> None:
        self.codes = [255] * NUM_MONITORS

    # ---- Predictor answer ---------------------------------------------------------------------

    def check_predictor_edge(self) -> None:
        """Note the clusters whose event is in force in the cycle about to run."""
        self.answer_due = [
            (c, self.ddt[c].skip, self.ddt[c].throttle)
            for c, predictor in enumerate(self.model.predictors)
            if predictor.event and self.ddt[c].enable
        ]

    def check_predictor_answer(self) -> None:
        """An event in force in cycle t is on the outputs in cycle t+1, three edges after its hints."""
        if self.in_reset:
            return
        skip = unpack(int(self.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)
        throttle = unpack(int(self.dut.throttle_o.value), 3, NUM_CORES)
        for cluster, want_skip, want_throttle in self.answer_due:
            cores = throttle[cluster * CORES_PER_CLUSTER:(cluster + 1) * CORES_PER_CLUSTER]
            assert skip[cluster] >= want_skip, (
                f"cycle {self.cycle}: cluster {cluster} skip {skip[cluster]} below pre-skip {want_skip}"
            )
            assert min(cores) >= want_throttle, (
                f"cycle {self.cycle}: cluster {cluster} throttles {cores} below pre-throttle {want_throttle}"
            )
            self.predictor_answers += 1


async def setup(dut, seed_offset: int = 0) -> Bench:
    bench = Bench(dut, SEED * 1000 + seed_offset)
    bench.warning = [100] * NUM_CLUSTERS
    bench.emergency = [60] * NUM_CLUSTERS
    await bench.start()
    await bench.tick(2)
    return bench


# ---- Directed tests --------------------------------------------------------------------


@cocotb.test()
async def threshold_exact(dut):
    """A calibrated code exactly at a threshold crosses it, one above does not."""
    bench = await setup(dut, 1)
    await bench.table_access(1, 5, 0xF6)  # monitor 5 offset -10
    await bench.table_access(1, 20, 0x07)  # monitor 20 offset +7
    await bench.tick(2)

    for monitor, cluster in ((5, 0), (20, 1)):
        threshold = bench.emergency[cluster]
        bench.codes[monitor] = bench.code_at(monitor, threshold + 1)
        await bench.tick(4)
        assert bench.model.emergency_now()[cluster] == 0
        assert int(bench.dut.busy_o.value) == 0, "one above threshold started a droop"

        bench.codes[monitor] = bench.code_at(monitor, threshold)
        await bench.tick()  # code now in its input flop
        assert (int(bench.dut.emergency_now_o.value) >> cluster) & 1, "code at threshold not seen"
        await bench.tick(2)  # two edges later
        skip = unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)
        assert skip[cluster] == bench.drp.emergency_level, f"skip {skip[cluster]} two cycles after crossing"
        bench.quiet()
        await bench.tick(bench.drp.hold + bench.drp.dwell * 16 + 8)

    # warning threshold, exactly at and one above
    bench.codes[33] = bench.code_at(33, bench.warning[2])
    await bench.tick(3)
    throttle = unpack(int(bench.dut.throttle_o.value), 3, NUM_CORES)
    assert throttle[16] == bench.drp.warning_throttle, "warning at threshold gave no throttle"
    bench.codes[33] = bench.code_at(33, bench.warning[2] + 1)
    await bench.tick(3)
    throttle = unpack(int(bench.dut.throttle_o.value), 3, NUM_CORES)
    assert throttle[16] == 0


@cocotb.test()
async def saturating_offsets(dut):
    """Offsets that saturate the sum, thresholds of 0 and 255."""
    bench = await setup(dut, 2)
    cases = [
        # offset, emergency threshold, raw code, expect crossing
        (-128, 0, 128, True),
        (-128, 0, 129, False),
        (127, 254, 127, True),
        (127, 254, 128, False),
        (127, 0, 0, False),
        (-5, 255, 255, True),
        (100, 255, 255, True),
        (-128, 0, 0, True),
        (127, 200, 73, True),
        (127, 200, 74, False),
    ]
    for offset, threshold, code, crossing in cases:
        bench.emergency[0] = threshold
        await bench.table_access(1, 3, offset & 0xFF)
        bench.codes[3] = code
        await bench.tick(2)
        got = int(bench.dut.emergency_now_o.value) & 1
        assert got == int(crossing), f"offset {offset} threshold {threshold} code {code}: now {got}"
        bench.codes[3] = 255
        bench.emergency[0] = 0
        await bench.tick(2)
    # reads return the offset in bits [7:0], unmapped words read zero
    assert await bench.table_access(0, 3) == (127 & 0xFF)
    await bench.table_access(1, 200, 0x55)
    assert await bench.table_access(0, 200) == 0
    assert await bench.table_access(0, 3, hold_in_ready=True) == 127


@cocotb.test()
async def emergency_on_dwell_expiry(dut):
    """A code at emergency in the cycle a dwell expires blocks the step-down."""
    bench = await setup(dut, 3)
    bench.drp = DrpConfig(emergency_level=6, hold=5, release_step=2, dwell=4, escalate_step=3)
    monitor, cluster = 70, 4
    expected_peak = 6

    async def droop_on_expiry(last_step: bool) -> None:
        # present the code one cycle ahead, so it is in the input flop in the
        # cycle in which the dwell timer expires
        for _ in range(400):
            state = bench.model.clusters[cluster]
            if (
                state.state == RELEASE
                and state.timer == 2
                and (state.level <= bench.drp.release_step) == last_step
            ):
                break
            await bench.tick()
        else:
            raise AssertionError("cluster never reached the dwell expiry wanted")
        before = bench.model.skip()[cluster]
        bench.codes[monitor] = bench.code_at(monitor, bench.emergency[cluster])
        await bench.tick()
        bench.quiet()
        state = bench.model.clusters[cluster]
        assert state.state == RELEASE and state.timer <= 1, "not at the dwell expiry"
        assert (int(bench.dut.emergency_now_o.value) >> cluster) & 1, "code not at emergency"
        throttles_before = cluster_throttles(bench, cluster)
        for _ in range(2):
            await bench.tick()
            skip = unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)[cluster]
            assert skip >= before, f"skip fell from {before} to {skip} during an emergency"
            assert (int(bench.dut.busy_o.value) >> cluster) & 1, "cluster went idle during an emergency"
            throttles = cluster_throttles(bench, cluster)
            assert all(a >= b for a, b in zip(throttles, throttles_before)), (
                f"throttles fell from {throttles_before} to {throttles} during an emergency"
            )
        assert skip == expected_peak + 3, f"escalation from the peak gave {skip}"
        assert throttles == [bench.drp.emergency_throttle] * CORES_PER_CLUSTER, "escalation kept an eased throttle"

    bench.codes[monitor] = bench.code_at(monitor, bench.emergency[cluster] - 3)
    await bench.tick()
    bench.quiet()
    await droop_on_expiry(last_step=False)
    expected_peak = 9
    await droop_on_expiry(last_step=True)


@cocotb.test()
async def escalation_saturates(dut):
    """Repeated droops during release escalate from the peak and stop at 15."""
    bench = await setup(dut, 4)
    bench.drp = DrpConfig(emergency_level=9, hold=2, release_step=1, dwell=3, escalate_step=4)
    monitor, cluster = 127, 7
    expected = [13, 15, 15]
    bench.codes[monitor] = bench.code_at(monitor, 0)
    await bench.tick()
    bench.quiet()
    await bench.tick(2)
    assert bench.model.skip()[cluster] == 9
    for want in expected:
        # let one step-down happen, then droop again in release
        for _ in range(100):
            await bench.tick()
            if bench.model.clusters[cluster].state == RELEASE and bench.model.clusters[cluster].level < bench.model.clusters[cluster].peak:
                break
        bench.codes[monitor] = bench.code_at(monitor, 0)
        await bench.tick()
        bench.quiet()
        await bench.tick(2)
        got = unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)[cluster]
        assert got == want, f"escalated skip {got}, expected {want}"
    await bench.tick(200)
    assert bench.model.clusters[cluster].state == IDLE
    assert unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)[cluster] == 0


@cocotb.test()
async def all_clusters_at_once(dut):
    """Every cluster crosses in the same cycle and every skip ratio rises two edges later."""
    bench = await setup(dut, 5)
    bench.drp.emergency_level = 11
    for cluster in range(NUM_CLUSTERS):
        monitor = cluster * MONITORS_PER_CLUSTER + bench.rng.randrange(MONITORS_PER_CLUSTER)
        bench.codes[monitor] = bench.code_at(monitor, bench.emergency[cluster])
    await bench.tick()
    assert int(bench.dut.emergency_now_o.value) == 0xFF
    bench.quiet()
    await bench.tick()
    assert int(bench.dut.skip_ratio_o.value) == 0
    await bench.tick()
    assert unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS) == [11] * NUM_CLUSTERS
    assert unpack(int(bench.dut.throttle_o.value), 3, NUM_CORES) == [bench.drp.emergency_throttle] * NUM_CORES
    assert int(bench.dut.droop_event_o.value) == 1
    await bench.tick()
    assert int(bench.dut.droop_event_o.value) == 0


@cocotb.test()
async def divider_fallback(dut):
    """A failed divider handshake holds the cluster at the fallback ratio."""
    bench = await setup(dut, 6)
    bench.drp.fallback = 5
    bench.div_failed[2] = 1
    await bench.tick(2)
    assert unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)[2] == 5
    assert int(bench.dut.busy_o.value) == 0
    # a droop above the fallback level, then release back to the fallback
    bench.drp.emergency_level = 12
    bench.codes[40] = bench.code_at(40, 0)
    await bench.tick()
    bench.quiet()
    await bench.tick(2)
    assert unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)[2] == 12
    await bench.tick(bench.drp.hold + 16 * bench.drp.dwell + 20)
    assert unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)[2] == 5
    # clearing the failure while a code is at emergency does not lower the ratio
    bench.drp.emergency_level = 2
    bench.codes[40] = bench.code_at(40, bench.emergency[2])
    await bench.tick()
    bench.div_failed[2] = 0
    await bench.tick()
    assert unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)[2] == 5
    bench.quiet()
    await bench.tick(bench.drp.hold + 16 * bench.drp.dwell + 20)
    assert unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)[2] == 0


@cocotb.test()
async def minima_and_clear(dut):
    """Live and lowest minima per core and cluster, and their clear."""
    bench = await setup(dut, 7)
    bench.emergency = [0] * NUM_CLUSTERS
    bench.warning = [0] * NUM_CLUSTERS
    bench.codes[9] = 90
    await bench.tick(5)
    assert unpack(int(bench.dut.core_lowest_o.value), 8, NUM_CORES)[4] == 90
    bench.codes[9] = 200
    await bench.tick(5)
    assert unpack(int(bench.dut.core_live_o.value), 8, NUM_CORES)[4] == 200
    assert unpack(int(bench.dut.cluster_lowest_o.value), 8, NUM_CLUSTERS)[0] == 90
    bench.min_clear = 1
    await bench.tick()
    bench.min_clear = 0
    await bench.tick(4)
    assert unpack(int(bench.dut.cluster_lowest_o.value), 8, NUM_CLUSTERS)[0] == 200


# ---- Random droop storms ----------------------------------------------------------------


def random_config(rng: random.Random) -> DrpConfig:
    return DrpConfig(
        emergency_level=rng.randrange(1, 16),
        hold=rng.choice([0, 1, 2, rng.randrange(3, 40)]),
        release_step=rng.choice([0, 1, 1, 2, 3, rng.randrange(4, 16)]) if rng.random() < 0.95 else 1,
        dwell=rng.choice([0, 1, 2, rng.randrange(3, 24)]),
        escalate_step=rng.randrange(0, 8),
        emergency_throttle=rng.randrange(8),
        warning_throttle=rng.randrange(8),
        fallback=rng.randrange(16),
        throttle_step=rng.choice([0, 1, 1, 2, 3, 7]),
    )


async def storm(bench: Bench, cycles: int) -> None:
    rng = bench.rng
    droops: dict[int, int] = {}  # monitor -> cycles left
    for _ in range(cycles):
        # new droops: any monitor, any mix of clusters at once
        if rng.random() < 0.08:
            clusters = rng.sample(range(NUM_CLUSTERS), rng.choice([1, 1, 2, 3, 8]))
            for cluster in clusters:
                for _ in range(rng.choice([1, 1, 2, 5, 16])):
                    monitor = cluster * MONITORS_PER_CLUSTER + rng.randrange(MONITORS_PER_CLUSTER)
                    droops[monitor] = rng.randrange(1, 30)
        for monitor in range(NUM_MONITORS):
            cluster = monitor // MONITORS_PER_CLUSTER
            if monitor in droops:
                target = bench.emergency[cluster] + rng.choice([-20, -3, -1, 0, 0, 1, 2])
                bench.codes[monitor] = bench.code_at(monitor, max(0, min(255, target)))
                droops[monitor] -= 1
                if droops[monitor] == 0:
                    del droops[monitor]
            elif rng.random() < 0.02:
                target = bench.warning[cluster] + rng.choice([-2, 0, 0, 1, 5])
                bench.codes[monitor] = bench.code_at(monitor, max(0, min(255, target)))
            else:
                bench.codes[monitor] = rng.randrange(max(bench.warning[cluster] + 2, 150), 256) if bench.warning[cluster] < 253 else 255

        # offset writes and reads in traffic; a request is sometimes held
        # through its ready cycle, which the unit must ignore
        if bench.table["valid"] and bench.model.ready:
            if rng.random() < 0.7:
                bench.table["valid"] = 0
        elif bench.table["valid"] and bench.table_answered:
            bench.table["valid"] = 0
        elif not bench.table["valid"] and rng.random() < 0.05:
            address = rng.randrange(NUM_MONITORS) if rng.random() < 0.95 else rng.randrange(128, 4096)
            bench.table.update(
                valid=1, write=int(rng.random() < 0.7), address=address, data=rng.randrange(-12, 13) & 0xFF
            )
        bench.table_answered = bench.model.ready

        bench.min_clear = int(rng.random() < 0.01)
        if rng.random() < 0.003:
            cluster = rng.randrange(NUM_CLUSTERS)
            bench.div_failed[cluster] ^= 1
        if bench.hint_storm:
            hint_traffic(bench)
            bench.check_predictor_edge()
        await bench.tick()
        if bench.hint_storm:
            bench.check_predictor_answer()


def storm_thresholds(bench: Bench) -> None:
    rng = bench.rng
    for cluster in range(NUM_CLUSTERS):
        bench.emergency[cluster] = rng.randrange(30, 140)
        bench.warning[cluster] = min(254, bench.emergency[cluster] + rng.randrange(0, 50))


@cocotb.test()
async def droop_storms(dut):
    """Random droop storms over every monitor and cluster, target 1 measured."""
    bench = await setup(dut, 8)
    segments = int(os.environ.get("PMC_STORM_SEGMENTS", "12"))
    cycles = int(os.environ.get("PMC_STORM_CYCLES", "1500"))
    for segment in range(segments):
        bench.drp = random_config(bench.rng)
        storm_thresholds(bench)
        await storm(bench, cycles)
        if segment == segments // 2:
            # reset in the middle of traffic, with droops in flight
            await bench.reset(3)

    crossings = len(bench.latencies) + len(bench.pending) + len(bench.crossed)
    fresh = [lat for lat in bench.latencies if lat > 0]
    worst = max(bench.latencies, default=-1)
    dut._log.info(
        "target 1: %d crossings, %d from below the emergency level, maximum latency %d cycles",
        crossings,
        len(fresh),
        worst,
    )
    assert len(fresh) > 100, "too few fresh droops to measure target 1"
    assert 0 <= worst <= LATENCY_LIMIT
    result = {
        "crossings": crossings,
        "fresh_crossings": len(fresh),
        "max_latency_cycles": worst,
        "limit_cycles": LATENCY_LIMIT,
        "cycles": bench.cycle,
        "seed": SEED,
    }
    out = Path(os.environ.get("PMC_RESULT_DIR", ".")) / "target1.json"
    out.write_text(json.dumps(result, indent=2) + "\n")


# ---- Predictor merge -------------------------------------------------------------------


def cluster_skip(bench: Bench, cluster: int) -> int:
    return unpack(int(bench.dut.skip_ratio_o.value), 4, NUM_CLUSTERS)[cluster]


def cluster_throttles(bench: Bench, cluster: int) -> list[int]:
    throttle = unpack(int(bench.dut.throttle_o.value), 3, NUM_CORES)
    return throttle[cluster * CORES_PER_CLUSTER:(cluster + 1) * CORES_PER_CLUSTER]


def set_hints(bench: Bench, cluster: int, value: int) -> None:
    for core in range(cluster * CORES_PER_CLUSTER, (cluster + 1) * CORES_PER_CLUSTER):
        bench.hints[core] = value


async def rise_to_event(bench: Bench, cluster: int) -> None:
    """Step the hints of a cluster from idle to full and wait until its event is in force."""
    set_hints(bench, cluster, 15)
    for _ in range(4):
        await bench.tick()
        if bench.model.predictors[cluster].event:
            return
    raise AssertionError(f"cluster {cluster} made no event")


@cocotb.test()
async def predictor_three_edges(dut):
    """A rise in the hint input flops reaches the skip and throttle output flops three edges later."""
    bench = await setup(dut, 9)
    cluster = 3
    bench.ddt[cluster] = DdtConfig(enable=1, skip=6, throttle=5)
    await bench.tick(10)

    set_hints(bench, cluster, 15)
    await bench.tick()  # hints in the input flops, cycle t
    for edge in (1, 2):
        await bench.tick()
        assert cluster_skip(bench, cluster) == 0, f"skip rose after {edge} edges"
    await bench.tick()
    assert cluster_skip(bench, cluster) == 6, "pre-skip not in force three edges after the hints"
    assert cluster_throttles(bench, cluster) == [5] * CORES_PER_CLUSTER
    assert int(bench.dut.busy_o.value) == 0, "a pre-throttle made the droop response busy"
    assert int(bench.dut.state_o.value) == 0, "a pre-throttle changed the droop state"

    # a full step stays above RISE for one window, so one event per cycle of it
    await bench.tick(8)
    assert bench.model.predictors[cluster].events == bench.ddt[cluster].window
    assert unpack(int(bench.dut.ddt_events_o.value), 32, NUM_CLUSTERS)[cluster] == 4

    # hold, then one step every DWELL cycles down to idle
    cfg = bench.ddt[cluster]
    await bench.tick(cfg.hold + 6 * cfg.dwell + 4)
    assert bench.model.predictors[cluster].state == IDLE
    assert cluster_skip(bench, cluster) == 0
    assert cluster_throttles(bench, cluster) == [0] * CORES_PER_CLUSTER


@cocotb.test()
async def predictor_merge_cases(dut):
    """Events meeting droops, emergencies, register writes and clears in the same cycle."""
    bench = await setup(dut, 10)
    monitor_of = {c: c * MONITORS_PER_CLUSTER + 5 for c in range(NUM_CLUSTERS)}

    # an event in force and a droop flag in the same cycle t: hints in the
    # input flops in t-2, code in the input flop in t-1
    cluster = 1
    bench.drp.emergency_level = 8
    bench.ddt[cluster] = DdtConfig(enable=1, skip=10, throttle=3)
    await bench.tick(10)
    set_hints(bench, cluster, 15)
    await bench.tick()
    bench.codes[monitor_of[cluster]] = bench.code_at(monitor_of[cluster], bench.emergency[cluster])
    await bench.tick()
    bench.quiet()
    await bench.tick()
    assert bench.model.predictors[cluster].event, "event register not set in the droop cycle"
    assert any(bench.model.emergency_flag[cluster * MONITORS_PER_CLUSTER:(cluster + 1) * MONITORS_PER_CLUSTER])
    await bench.tick()
    assert cluster_skip(bench, cluster) == 10
    assert bench.model.clusters[cluster].level == 8, "the droop level loaded the ratio before the event"
    assert cluster_throttles(bench, cluster) == [bench.drp.emergency_throttle] * CORES_PER_CLUSTER
    set_hints(bench, cluster, 0)
    await bench.tick(200)
    assert cluster_skip(bench, cluster) == 0

    # pre-skip at 7 in release with dwell 2, droop response idle with an
    # emergency level of 4, a code at emergency from the dwell expiry on: the
    # skip ratio never falls below 7 while the code stays there
    cluster = 2
    bench.drp.emergency_level = 4
    bench.ddt[cluster] = DdtConfig(enable=1, skip=7, throttle=0, hold=3, dwell=2)
    await bench.tick(10)
    await rise_to_event(bench, cluster)
    set_hints(bench, cluster, 0)
    for _ in range(40):
        predictor = bench.model.predictors[cluster]
        if predictor.state == RELEASE and predictor.timer == 2 and predictor.step == 0:
            break
        await bench.tick()
    else:
        raise AssertionError("predictor never reached its first dwell")
    bench.codes[monitor_of[cluster]] = bench.code_at(monitor_of[cluster], bench.emergency[cluster])
    await bench.tick()
    assert bench.model.predictors[cluster].timer <= 1 and bench.model.emergency_now()[cluster]
    for _ in range(30):
        await bench.tick()
        assert cluster_skip(bench, cluster) >= 7, "skip fell below the pre-skip during an emergency"
    bench.quiet()
    await bench.tick(300)
    assert cluster_skip(bench, cluster) == 0

    # disable, and a lower pre-skip, written during an emergency with the
    # output at 8 and the droop level at 4: the skip does not fall
    cluster = 5
    for change in ("disable", "lower"):
        bench.ddt[cluster] = DdtConfig(enable=1, skip=8, throttle=2, hold=20, dwell=3)
        await bench.tick(10)
        await rise_to_event(bench, cluster)
        await bench.tick()
        assert cluster_skip(bench, cluster) == 8
        bench.codes[monitor_of[cluster]] = bench.code_at(monitor_of[cluster], bench.emergency[cluster])
        await bench.tick()
        if change == "disable":
            bench.ddt[cluster].enable = 0
        else:
            bench.ddt[cluster].skip = 2
        for _ in range(10):
            await bench.tick()
            assert cluster_skip(bench, cluster) >= 8, f"skip fell after a {change} during an emergency"
        bench.quiet()
        set_hints(bench, cluster, 0)
        await bench.tick(300)
        assert cluster_skip(bench, cluster) == 0

    # a lower SKIP written during release without an emergency lowers the level at once
    cluster = 6
    bench.ddt[cluster] = DdtConfig(enable=1, skip=9, throttle=4, hold=2, dwell=30)
    await bench.tick(10)
    await rise_to_event(bench, cluster)
    set_hints(bench, cluster, 0)
    await bench.tick(8)
    assert bench.model.predictors[cluster].state == RELEASE
    bench.ddt[cluster].skip = 3
    await bench.tick(2)
    assert bench.model.predictors[cluster].pre_skip == 3
    await bench.tick(300)

    # a clear and an event in force in the same cycle leave the count at 1
    cluster = 7
    bench.ddt[cluster] = DdtConfig(enable=1, window=8, skip=1, throttle=1)
    await bench.tick(10)
    await rise_to_event(bench, cluster)
    await bench.tick(2)
    assert bench.model.predictors[cluster].event and bench.model.predictors[cluster].events >= 2
    bench.ddt_clear[cluster] = 1
    await bench.tick()
    bench.ddt_clear[cluster] = 0
    assert unpack(int(bench.dut.ddt_events_o.value), 32, NUM_CLUSTERS)[cluster] == 1
    # and a clear alone restarts at zero
    set_hints(bench, cluster, 0)
    await bench.tick(12)
    bench.ddt_clear[cluster] = 1
    await bench.tick()
    bench.ddt_clear[cluster] = 0
    assert unpack(int(bench.dut.ddt_events_o.value), 32, NUM_CLUSTERS)[cluster] == 0


@cocotb.test()
async def emergency_load(dut):
    """An emergency loads the pre-skip in force into the droop level, never the fallback ratio."""
    bench = await setup(dut, 12)
    bench.drp = DrpConfig(emergency_level=3, hold=60, release_step=1, dwell=4, escalate_step=2, fallback=6)

    # fallback 6 in force on an idle cluster, then a droop: the level is 3
    cluster = 2
    monitor = cluster * MONITORS_PER_CLUSTER + 7
    bench.div_failed[cluster] = 1
    await bench.tick(3)
    assert cluster_skip(bench, cluster) == 6
    bench.codes[monitor] = bench.code_at(monitor, bench.emergency[cluster])
    await bench.tick()
    bench.quiet()
    await bench.tick(3)
    assert (int(bench.dut.busy_o.value) >> cluster) & 1, "droop not taken"
    assert cluster_skip(bench, cluster) == 6
    bench.div_failed[cluster] = 0
    await bench.tick()
    assert cluster_skip(bench, cluster) == 3, "the droop level took the fallback ratio"
    await bench.tick(bench.drp.hold + 3 * bench.drp.dwell + 10)
    assert cluster_skip(bench, cluster) == 0

    # pre-skip 10 in hold, then a droop: the level is 10 and stays there
    # after the predictor has stepped down to idle
    cluster = 4
    monitor = cluster * MONITORS_PER_CLUSTER + 3
    bench.ddt[cluster] = DdtConfig(enable=1, skip=10, throttle=2, hold=6, dwell=2)
    await bench.tick(10)
    await rise_to_event(bench, cluster)
    set_hints(bench, cluster, 0)
    await bench.tick(2)
    assert cluster_skip(bench, cluster) == 10
    assert bench.model.predictors[cluster].state == HOLD
    bench.codes[monitor] = bench.code_at(monitor, bench.emergency[cluster])
    await bench.tick()
    bench.quiet()
    await bench.tick(2)
    assert cluster_skip(bench, cluster) == 10
    for _ in range(60):
        await bench.tick()
        if bench.model.predictors[cluster].state == IDLE:
            break
    else:
        raise AssertionError("predictor never went idle")
    assert bench.model.clusters[cluster].state == HOLD, "droop hold ended before the predictor"
    assert unpack(int(bench.dut.ddt_pre_skip_o.value), 4, NUM_CLUSTERS)[cluster] == 0
    assert cluster_skip(bench, cluster) == 10, "skip fell with the predictor during the droop"

    # a droop in release escalates from the loaded peak
    for _ in range(200):
        await bench.tick()
        state = bench.model.clusters[cluster]
        if state.state == RELEASE and state.level < state.peak:
            break
    else:
        raise AssertionError("droop never stepped down")
    bench.codes[monitor] = bench.code_at(monitor, bench.emergency[cluster])
    await bench.tick()
    bench.quiet()
    await bench.tick(2)
    assert cluster_skip(bench, cluster) == 12, "escalation did not build on the pre-skip"
    await bench.tick(bench.drp.hold + 12 * bench.drp.dwell + 20)
    assert cluster_skip(bench, cluster) == 0


def random_predictor(rng: random.Random) -> DdtConfig:
    return DdtConfig(
        enable=int(rng.random() < 0.85),
        window=rng.randrange(1, 9),
        rise=rng.choice([1, rng.randrange(1, 40), rng.randrange(1, 121)]),
        level=rng.choice([0, rng.randrange(0, 80), rng.randrange(0, 128)]),
        throttle=rng.randrange(8),
        skip=rng.randrange(16),
        hold=rng.choice([0, 1, 2, rng.randrange(3, 40)]),
        dwell=rng.choice([0, 1, 2, rng.randrange(3, 16)]),
    )


def hint_traffic(bench: Bench) -> None:
    """Load steps per cluster with per-core noise, setting changes and clears."""
    rng = bench.rng
    for cluster in range(NUM_CLUSTERS):
        if rng.random() < 0.03:
            bench.load[cluster] = rng.choice([0, 0, 2, 8, 15, rng.randrange(16)])
        for core in range(cluster * CORES_PER_CLUSTER, (cluster + 1) * CORES_PER_CLUSTER):
            noise = rng.choice([-2, -1, 0, 0, 0, 1, 2])
            bench.hints[core] = max(0, min(15, bench.load[cluster] + noise))
        if rng.random() < 0.002:
            bench.ddt[cluster] = random_predictor(rng)
        elif rng.random() < 0.002:
            bench.ddt[cluster].enable ^= 1
        bench.ddt_clear[cluster] = int(rng.random() < 0.005)


@cocotb.test()
async def predictor_storms(dut):
    """Random hint steps on every cluster mixed with droop storms, every output against the model."""
    bench = await setup(dut, 11)
    bench.hint_storm = True
    segments = int(os.environ.get("PMC_STORM_SEGMENTS", "12"))
    cycles = int(os.environ.get("PMC_STORM_CYCLES", "1500"))
    for segment in range(segments):
        bench.drp = random_config(bench.rng)
        bench.ddt = [random_predictor(bench.rng) for _ in range(NUM_CLUSTERS)]
        storm_thresholds(bench)
        await storm(bench, cycles)
        if segment == segments // 2:
            await bench.reset(3)
    dut._log.info("predictor: %d events in force answered on the outputs one edge later", bench.predictor_answers)
    assert bench.predictor_answers > 500, "too few predictor events to check the merge"


# ---- Throttle release ------------------------------------------------------------------


async def pulse_droop(bench: Bench, monitor: int) -> None:
    """One cycle of a code at emergency on a monitor."""
    cluster = monitor // MONITORS_PER_CLUSTER
    bench.codes[monitor] = bench.code_at(monitor, bench.emergency[cluster])
    await bench.tick()
    bench.quiet()


async def wait_for(bench: Bench, condition, limit: int, what: str) -> None:
    for _ in range(limit):
        if condition():
            return
        await bench.tick()
    raise AssertionError(f"cycle {bench.cycle}: {what} not reached within {limit} cycles")


def cluster_busy(bench: Bench, cluster: int) -> int:
    return (int(bench.dut.busy_o.value) >> cluster) & 1


async def release_trajectory(bench: Bench, cluster: int, limit: int = 2000) -> list[tuple[int, int, int, int]]:
    """Cycle, skip ratio, throttle and busy of a cluster at every change until it is idle.

    Every core of the cluster must carry the same throttle, so no monitor of
    the cluster may be at the warning level.
    """
    changes: list[tuple[int, int, int, int]] = []
    last = None
    for _ in range(limit):
        await bench.tick()
        throttles = cluster_throttles(bench, cluster)
        assert len(set(throttles)) == 1, f"cycle {bench.cycle}: unequal throttles {throttles}"
        sample = (cluster_skip(bench, cluster), throttles[0], cluster_busy(bench, cluster))
        if not changes and not sample[2]:
            continue
        if sample != last:
            changes.append((bench.cycle, *sample))
            last = sample
        if not sample[2]:
            return changes
    raise AssertionError(f"cluster {cluster} still busy after {limit} cycles")


def check_staircase(changes, expected: list[tuple[int, int]], hold: int, dwell: int) -> None:
    """Skip and throttle pairs of a release, one step every DWELL cycles after the hold."""
    pairs = [(skip, throttle) for _, skip, throttle, _ in changes]
    assert pairs == expected, f"staircase {pairs}, expected {expected}"
    assert [busy for *_, busy in changes] == [1] * (len(expected) - 1) + [0], f"busy {changes}"
    gaps = [b[0] - a[0] for a, b in zip(changes, changes[1:])]
    want = [max(hold, 1) + max(dwell, 1)] + [max(dwell, 1)] * (len(expected) - 2)
    assert gaps == want, f"steps {gaps} cycles apart, expected {want}"


@cocotb.test()
async def throttle_release_steps(dut):
    """The throttle eases by TSTEP at every step of the staircase, saturating, until both reach zero."""
    bench = await setup(dut, 13)
    cluster = 3
    monitor = cluster * MONITORS_PER_CLUSTER + 9

    # reset settings: the throttle eases 4 to 0 while the skip ratio falls 8 to 4
    bench.drp = DrpConfig()
    await pulse_droop(bench, monitor)
    changes = await release_trajectory(bench, cluster)
    check_staircase(changes, [(8, 4), (7, 3), (6, 2), (5, 1), (4, 0), (3, 0), (2, 0), (1, 0), (0, 0)],
                    bench.drp.hold, bench.drp.dwell)

    # the level reaches zero first and the cluster stays in release for the throttle
    bench.drp = DrpConfig(emergency_level=2, hold=6, dwell=5, emergency_throttle=6, throttle_step=1)
    await pulse_droop(bench, monitor)
    changes = await release_trajectory(bench, cluster)
    check_staircase(changes, [(2, 6), (1, 5), (0, 4), (0, 3), (0, 2), (0, 1), (0, 0)], 6, 5)

    # the eased count saturates at 7
    bench.drp = DrpConfig(emergency_level=3, hold=3, dwell=4, emergency_throttle=7, throttle_step=5)
    await pulse_droop(bench, monitor)
    changes = await release_trajectory(bench, cluster)
    check_staircase(changes, [(3, 7), (2, 2), (1, 0), (0, 0)], 3, 4)

    bench.drp = DrpConfig(emergency_level=2, release_step=2, hold=1, dwell=1, emergency_throttle=7,
                          throttle_step=7)
    await pulse_droop(bench, monitor)
    changes = await release_trajectory(bench, cluster)
    check_staircase(changes, [(2, 7), (0, 0)], 1, 1)

    # a STEP of 0 keeps the level while the throttle eases, until the next droop
    bench.drp = DrpConfig(emergency_level=5, release_step=0, hold=2, dwell=3, emergency_throttle=3)
    await pulse_droop(bench, monitor)
    await bench.tick(2 + 2 + 4 * 3 + 4)
    assert cluster_busy(bench, cluster), "a STEP of 0 left release"
    assert cluster_skip(bench, cluster) == 5
    assert cluster_throttles(bench, cluster) == [0] * CORES_PER_CLUSTER
    bench.drp.release_step = 1
    await wait_for(bench, lambda: bench.model.clusters[cluster].state == IDLE, 100, "idle")


@cocotb.test()
async def emergency_on_throttle_step(dut):
    """A code at emergency on the cycle of a throttle step blocks it, and the escalation restores the throttle."""
    bench = await setup(dut, 14)
    bench.drp = DrpConfig(emergency_level=6, hold=5, release_step=1, dwell=4, escalate_step=2,
                          emergency_throttle=5, throttle_step=2)
    cluster = 6
    monitor = cluster * MONITORS_PER_CLUSTER + 2
    await pulse_droop(bench, monitor)

    # after the first step the throttle is 3; present the code one cycle
    # ahead so that it is at emergency in the cycle the next dwell expires
    await wait_for(bench, lambda: bench.model.clusters[cluster].state == RELEASE
                   and bench.model.clusters[cluster].eased == 2 and bench.model.clusters[cluster].timer == 2,
                   200, "second dwell")
    assert cluster_throttles(bench, cluster) == [3] * CORES_PER_CLUSTER
    assert cluster_skip(bench, cluster) == 5
    await pulse_droop(bench, monitor)
    model = bench.model.clusters[cluster]
    assert model.state == RELEASE and model.timer <= 1 and bench.model.emergency_now()[cluster]

    # the blocked step leaves skip and throttle as they were
    await bench.tick()
    assert cluster_skip(bench, cluster) == 5, "the skip step was taken during an emergency"
    assert cluster_throttles(bench, cluster) == [3] * CORES_PER_CLUSTER, "the throttle step was taken"
    assert bench.model.clusters[cluster].eased == 2

    # then the flag escalates from the peak of 6 and loads the eased count with zero
    await bench.tick()
    assert cluster_skip(bench, cluster) == 8
    assert cluster_throttles(bench, cluster) == [5] * CORES_PER_CLUSTER

    # a lower emergency throttle and a TSTEP written while the code stays at
    # emergency lower nothing until the compare clears
    await wait_for(bench, lambda: bench.model.clusters[cluster].state == RELEASE
                   and bench.model.clusters[cluster].eased == 2, 200, "first step after escalation")
    assert cluster_throttles(bench, cluster) == [3] * CORES_PER_CLUSTER
    bench.codes[monitor] = bench.code_at(monitor, bench.emergency[cluster])
    await bench.tick()
    bench.drp.emergency_throttle = 1
    bench.drp.throttle_step = 7
    for _ in range(6):
        await bench.tick()
        assert cluster_throttles(bench, cluster) == [3] * CORES_PER_CLUSTER, (
            f"cycle {bench.cycle}: throttle fell while the code was at emergency"
        )
    bench.quiet()
    await bench.tick(3)
    assert cluster_throttles(bench, cluster) == [1] * CORES_PER_CLUSTER, "held throttle not released"
    await wait_for(bench, lambda: bench.model.clusters[cluster].state == IDLE, 300, "idle")
    assert cluster_throttles(bench, cluster) == [0] * CORES_PER_CLUSTER


@cocotb.test()
async def warning_during_throttle_steps(dut):
    """A warned core keeps at least the warning throttle through hold and release, and while the compare is set."""
    bench = await setup(dut, 15)
    bench.drp = DrpConfig(emergency_level=4, hold=6, release_step=1, dwell=5, emergency_throttle=6,
                          warning_throttle=3, throttle_step=1)
    cluster = 2
    base = cluster * CORES_PER_CLUSTER
    monitor = cluster * MONITORS_PER_CLUSTER + 1
    warned = cluster * MONITORS_PER_CLUSTER + 10  # core 5 of the cluster
    at_warning = (bench.emergency[cluster] + bench.warning[cluster]) // 2

    await pulse_droop(bench, monitor)
    await wait_for(bench, lambda: bench.model.clusters[cluster].state == RELEASE, 100, "release")
    bench.codes[warned] = bench.code_at(warned, at_warning)
    seen = set()
    for _ in range(200):
        flagged = bench.model.warning_flag[warned]
        await bench.tick()
        throttles = cluster_throttles(bench, cluster)
        eased = bench.model.clusters[cluster].eased
        droop = max(0, 6 - eased) if cluster_busy(bench, cluster) else 0
        if flagged and bench.model.clusters[cluster].state == RELEASE:
            assert throttles[5] == max(droop, 3), f"warned core at {throttles[5]} with eased {eased}"
            assert throttles[:5] + throttles[6:] == [droop] * 7, f"unwarned cores {throttles}"
            seen.add(throttles[5])
        if not cluster_busy(bench, cluster):
            break
    assert seen == {6, 5, 4, 3}, f"warned throttles seen {sorted(seen)}"
    assert cluster_throttles(bench, cluster)[5] == 3, "idle warned core lost the warning throttle"
    bench.quiet()
    await bench.tick(3)
    assert cluster_throttles(bench, cluster) == [0] * CORES_PER_CLUSTER

    # a warning throttle above the emergency throttle applies in hold
    bench.drp.emergency_throttle = 2
    bench.drp.warning_throttle = 5
    bench.codes[warned] = bench.code_at(warned, at_warning)
    await bench.tick()
    await pulse_droop(bench, monitor)
    bench.codes[warned] = bench.code_at(warned, at_warning)
    await bench.tick(2)
    assert bench.model.clusters[cluster].state == HOLD
    # core 0 is warned too, by the code at emergency
    throttles = cluster_throttles(bench, cluster)
    assert throttles == [5, 2, 2, 2, 2, 5, 2, 2], f"hold throttles {throttles}"

    # the warning ends in a cycle with the compare set: the core is held at 5
    # until the compare clears, then falls to the droop throttle
    await wait_for(bench, lambda: bench.model.clusters[cluster].state == RELEASE, 100, "release")
    bench.codes[warned] = 255
    bench.codes[monitor] = bench.code_at(monitor, bench.emergency[cluster])
    await bench.tick()
    for _ in range(4):
        await bench.tick()
        assert not bench.model.warning_flag[warned]
        assert cluster_throttles(bench, cluster)[5] == 5, "warned core fell while the compare was set"
    bench.quiet()
    await bench.tick(3)
    assert cluster_throttles(bench, cluster) == [2] * CORES_PER_CLUSTER
    await wait_for(bench, lambda: bench.model.clusters[cluster].state == IDLE, 200, "idle")


@cocotb.test()
async def writes_during_release(dut):
    """TSTEP, DWELL and the emergency throttle written in the middle of a release."""
    bench = await setup(dut, 16)
    cluster = 5
    monitor = cluster * MONITORS_PER_CLUSTER + 12

    # TSTEP from 1 to 3 after the first step: 7, 6, then 3 and 0
    bench.drp = DrpConfig(emergency_level=8, hold=4, dwell=6, emergency_throttle=7, throttle_step=1)
    await pulse_droop(bench, monitor)
    await wait_for(bench, lambda: bench.model.clusters[cluster].eased == 1, 100, "first step")
    assert cluster_throttles(bench, cluster) == [6] * CORES_PER_CLUSTER
    bench.drp.throttle_step = 3
    changes = await release_trajectory(bench, cluster)
    pairs = [(skip, throttle) for _, skip, throttle, _ in changes]
    assert pairs == [(7, 6), (6, 3), (5, 0), (4, 0), (3, 0), (2, 0), (1, 0), (0, 0)], f"staircase {pairs}"

    # TSTEP to 0 after two steps: the throttle stays at 5 until the last skip step
    bench.drp = DrpConfig(emergency_level=4, hold=4, dwell=6, emergency_throttle=7, throttle_step=1)
    await pulse_droop(bench, monitor)
    await wait_for(bench, lambda: bench.model.clusters[cluster].eased == 2, 100, "second step")
    bench.drp.throttle_step = 0
    changes = await release_trajectory(bench, cluster)
    pairs = [(skip, throttle) for _, skip, throttle, _ in changes]
    assert pairs == [(2, 5), (1, 5), (0, 0)], f"staircase {pairs}"

    # DWELL from 6 to 3 in the middle of a dwell: the running count is kept
    # and the new DWELL applies from the next reload
    bench.drp = DrpConfig(emergency_level=3, hold=4, dwell=6, emergency_throttle=3, throttle_step=1)
    await pulse_droop(bench, monitor)
    await wait_for(bench, lambda: bench.model.clusters[cluster].state == RELEASE
                   and bench.model.clusters[cluster].timer == 4, 100, "dwell count 4")
    bench.drp.dwell = 3
    start = bench.cycle
    changes = await release_trajectory(bench, cluster)
    cycles = [cycle - start for cycle, *_ in changes]
    pairs = [(skip, throttle) for _, skip, throttle, _ in changes]
    assert pairs == [(3, 3), (2, 2), (1, 1), (0, 0)], f"staircase {pairs}"
    assert cycles == [1, 4, 7, 10], f"steps at {cycles} cycles after the write"

    # a lower emergency throttle without an emergency lowers the throttle at
    # once and ends the release earlier
    bench.drp = DrpConfig(emergency_level=1, hold=3, dwell=4, emergency_throttle=6, throttle_step=1)
    await pulse_droop(bench, monitor)
    await wait_for(bench, lambda: bench.model.clusters[cluster].eased == 2, 100, "second step")
    assert cluster_throttles(bench, cluster) == [4] * CORES_PER_CLUSTER
    bench.drp.emergency_throttle = 3
    await bench.tick()
    assert cluster_throttles(bench, cluster) == [1] * CORES_PER_CLUSTER
    changes = await release_trajectory(bench, cluster)
    pairs = [(skip, throttle) for _, skip, throttle, _ in changes]
    assert pairs == [(0, 1), (0, 0)], f"staircase {pairs}"


@cocotb.test()
async def throttle_step_zero(dut):
    """TSTEP 0 keeps the emergency throttle through the staircase and drops it with the last skip step."""
    bench = await setup(dut, 17)
    bench.drp = DrpConfig(emergency_level=5, hold=6, release_step=1, dwell=4, emergency_throttle=4,
                          warning_throttle=2, throttle_step=0)
    cluster = 1
    monitor = cluster * MONITORS_PER_CLUSTER + 4
    await pulse_droop(bench, monitor)
    changes = await release_trajectory(bench, cluster)
    check_staircase(changes, [(5, 4), (4, 4), (3, 4), (2, 4), (1, 4), (0, 0)], 6, 4)

    # the same with a larger emergency throttle and a STEP that ends in one step
    bench.drp.emergency_throttle = 7
    bench.drp.release_step = 15
    await pulse_droop(bench, monitor)
    changes = await release_trajectory(bench, cluster)
    check_staircase(changes, [(5, 7), (0, 0)], 6, 4)

    # a warned core keeps the emergency throttle while it is the larger
    warned = cluster * MONITORS_PER_CLUSTER + 15  # core 7 of the cluster
    at_warning = (bench.emergency[cluster] + bench.warning[cluster]) // 2
    bench.drp.release_step = 1
    bench.codes[warned] = bench.code_at(warned, at_warning)
    await bench.tick()
    await pulse_droop(bench, monitor)
    bench.codes[warned] = bench.code_at(warned, at_warning)
    await bench.tick(3)
    assert cluster_throttles(bench, cluster) == [7] * CORES_PER_CLUSTER
    await wait_for(bench, lambda: bench.model.clusters[cluster].state == IDLE, 200, "idle")
    assert cluster_throttles(bench, cluster)[7] == 2 and cluster_throttles(bench, cluster)[:7] == [0] * 7
    bench.quiet()
    await bench.tick(3)
