# =============================================================================
# top_ddt_tests.py : di/dt predictor tests on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import os
import random
import sys
from collections import defaultdict
from pathlib import Path

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import pmc_model as model  # noqa: E402
from pmc_model import apb_timing  # noqa: E402
import regmap  # noqa: E402
from env import TopConfig, TopEnv  # noqa: E402
from env.coverage import hit  # noqa: E402
from pmc_model.ddt import (COUNT_MAX, CORES_PER_CLUSTER, HOLD, IDLE, RELEASE, PredictorModel,  # noqa: E402
                           detect_fields)
from pmc_model.droop import CLUSTERS, CORES, MONITORS_PER_CLUSTER  # noqa: E402
from top_droop_tests import (DroopBench, Storm, edge, program_storm, set_droop, set_thresholds,  # noqa: E402
                             skip_of, storm_apb)

LOG = logging.getLogger("cocotb.top_ddt")
LOG.setLevel(logging.INFO)

TARGET_LATENCY = 3
LATENCY_WINDOW = 12
MIN_EVENTS = 1000
MASK32 = 0xFFFF_FFFF
SETTINGS = ("DDT_CTRL", "DDT_DETECT", "DDT_RESPONSE", "DDT_TIMING")
RESIDENCY = 8


def throttles_of(vector: int, cluster: int) -> list[int]:
    return [(vector >> (3 * k)) & 7 for k in range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))]


def detect_word(window: int, rise: int, level: int) -> int:
    return (level << 16) | (rise << 8) | window


def response_word(skip: int, throttle: int) -> int:
    return (skip << 4) | throttle


def timing_word(hold: int, dwell: int) -> int:
    return (dwell << 16) | hold


# =============================================================================
# Checker: the droop bench plus the predictor's own results
# =============================================================================


class DdtBench(DroopBench):
    """Droop bench with hint latency, register model, residency 8 and cover points."""

    def __init__(self, env: TopEnv, stimulus=None, hint_stimulus=None) -> None:
        if env.hints is None:
            raise AssertionError("pmc_top has no issue_hint_i port")
        super().__init__(env, stimulus, mode="")
        self.hint_stimulus = hint_stimulus
        self.registers = model.RegisterModel()
        self.register_seen = 0
        self.resets: list[int] = []
        self.setting_changes: dict[int, list] = defaultdict(list)
        self.clear_bits: dict[int, int] = defaultdict(int)
        self.enable_changes: dict[int, bool] = {}
        self.snapshots: set[int] = set()
        self.residency_reads: dict[int, list] = defaultdict(list)
        self.register_reads = 0
        self.open_events: list[tuple[int, int, int, int]] = []
        self.event_latencies: list[int] = []
        self.event_clusters: set[int] = set()
        self.history: dict[int, dict] = {}
        self.previous_hints: list[int] = [0] * CORES
        self._reset_accounting()
        env.clock_reset.on_reset(self._note_reset)

    def _reset_accounting(self) -> None:
        self.accounting_enable = False
        self.residency = 0
        self.residency_snapshot = 0
        self.was_active = False

    def _note_reset(self, asserted: bool) -> None:
        if asserted:
            self.resets.append(self.env.cycle)
            if self.was_active:
                hit("top.ddt.reset", "mid_storm")

    # ---- APB side -----------------------------------------------------------

    def _collect_apb(self) -> None:
        history = self.env.apb.history
        while self.register_seen < len(history):
            done = history[self.register_seen]
            self.register_seen += 1
            while self.resets and self.resets[0] <= done.cycle:
                self.resets.pop(0)
                self.registers.reset()
            self._check_access(done)
        super()._collect_apb()

    def _check_access(self, done) -> None:
        offset = done.address & ~0x3
        reg = model.BY_OFFSET.get(offset)
        release = self.env.clock_reset.release_cycle
        if release is not None and done.capture == release:
            hit("top.ddt.reset", "first_cycle_access")
        if not done.write:
            predicted = self.registers.read(done.address)
            if done.error != predicted.error:
                self.fail(f"cycle {done.cycle}: read 0x{done.address:04X} PSLVERR {int(done.error)}, "
                          f"expected {int(predicted.error)}")
            if reg is None or done.error:
                return
            if reg.name.startswith(SETTINGS) or reg.name.startswith("DRP_") and reg.access == model.RW:
                self.register_reads += 1
                if done.rdata != predicted.data:
                    self.fail(f"cycle {done.cycle}: read {reg.name} 0x{done.rdata & MASK32:08X}, "
                              f"expected 0x{predicted.data:08X}")
            if reg.name in (f"ACC_RESIDENCY_LO[{RESIDENCY}]", f"ACC_RESIDENCY_HI[{RESIDENCY}]"):
                self.residency_reads[done.sample].append((reg.name, done.rdata))
            return

        locked = self.registers.locked
        reason = self.registers.write_error(done.address, done.strobe, done.wdata)
        predicted = self.registers.write(done.address, done.wdata, done.strobe)
        name = reg.name if reg else f"0x{done.address:04X}"
        if done.error != predicted.error:
            self.fail(f"cycle {done.cycle}: write {name} = 0x{done.wdata & MASK32:08X} PSLVERR {int(done.error)}, "
                      f"expected {int(predicted.error)} ({reason})")
        if reg is None:
            return
        if reg.name.startswith("DDT_DETECT[") and reason == "range":
            window, rise, _ = detect_fields(done.wdata)
            hit("top.ddt.register", "refused_window" if not 1 <= window <= 8 else "refused_rise")
        if reg.name.startswith(SETTINGS) and reason == "locked":
            hit("top.ddt.register", "locked")
        if done.error:
            return
        if reg.name == "DDT_CLEAR":
            self.clear_bits[done.cycle] |= done.wdata & 0xFF
            if locked:
                hit("top.ddt.register", "clear_locked")
        elif reg.name.startswith(SETTINGS):
            self.setting_changes[done.cycle + 1].append((reg.name, done.wdata))
        elif reg.name == "CTRL":
            self.enable_changes[done.cycle + 1] = bool(done.wdata & regmap.PMC_CTRL_ENABLE)
        elif reg.name == "SNAPSHOT" and done.wdata & 1:
            self.snapshots.add(done.cycle)

    # ---- per cycle ----------------------------------------------------------

    def reset_hook(self, u: int) -> None:
        self._reset_accounting()
        self.open_events.clear()
        self.setting_changes.pop(u, None)
        self.clear_bits.pop(u, None)
        self.enable_changes.pop(u, None)
        self.snapshots.discard(u)
        for name, rdata in self.residency_reads.pop(u, []):
            self.fail(f"cycle {u}: read {name} set up in reset")
        self.previous_hints = [0] * CORES

    def cycle_hook(self, u: int, skip: int, throttle: int, hints: list[int]) -> None:
        m = self.model
        predictor = m.predictor
        if u in self.enable_changes:
            self.accounting_enable = self.enable_changes.pop(u)

        # residency reason 8 read in its setup cycle, then the snapshot and count of this cycle
        for name, rdata in self.residency_reads.pop(u, []):
            expected = self.residency_snapshot & MASK32 if name.startswith("ACC_RESIDENCY_LO") \
                else self.residency_snapshot >> 32
            self.reads_checked += 1
            if rdata != expected:
                self.fail(f"cycle {u}: read {name} 0x{rdata & MASK32:08X}, expected 0x{expected:08X}")
            elif rdata and name.startswith("ACC_RESIDENCY_LO"):
                hit("top.ddt.residency", "snapshot")
        if u in self.snapshots:
            self.snapshots.discard(u)
            self.residency_snapshot = self.residency
        if self.accounting_enable and predictor.active:
            self.residency += 1

        # latency of every event in force, from the hint input flop two cycles earlier
        still_open = []
        for origin, cluster, want_skip, want_throttle in self.open_events:
            if skip >= 0 and throttle >= 0 and skip_of(skip, cluster) >= want_skip \
                    and min(throttles_of(throttle, cluster)) >= want_throttle:
                self.event_latencies.append(u - origin)
            elif u - origin >= LATENCY_WINDOW:
                self.event_latencies.append(u - origin)
                self.fail(f"cycle {u}: event of cluster {cluster} from hints in cycle {origin} has no skip >= "
                          f"{want_skip} and throttle >= {want_throttle}")
            else:
                still_open.append((origin, cluster, want_skip, want_throttle))
        self.open_events = still_open

        nexts = predictor.evaluate(m.emergency_now)
        changes = self.setting_changes.pop(u, [])
        changed = defaultdict(list)
        for name, data in changes:
            kind, _, index = name.partition("[")
            changed[int(index[:-1])].append((kind, data))
        clears = self.clear_bits.pop(u, 0)
        release = self.env.clock_reset.release_cycle
        if u == release and hints != self.previous_hints:
            hit("top.ddt.reset", "first_cycle_hint")
        self.previous_hints = list(hints)

        for c, new in enumerate(nexts):
            state = predictor.clusters[c]
            settings = predictor.settings[c]
            flag = any(m.monitor.emergency_flags[MONITORS_PER_CLUSTER * c:MONITORS_PER_CLUSTER * (c + 1)])
            droop_state = m.response.clusters[c].state
            if new.in_force:
                self.open_events.append((u - 2, c, settings.skip, settings.throttle))
                self.event_clusters.add(c)
                hit("top.ddt.event", "hold_entry" if state.state == IDLE else "rehold")
                if flag:
                    hit("top.ddt.merge", "event_with_droop")
                if droop_state == HOLD:
                    hit("top.ddt.merge", "event_in_droop_hold")
                elif droop_state == RELEASE:
                    hit("top.ddt.merge", "event_in_droop_release")
                if clears >> c & 1:
                    hit("top.ddt.merge", "clear_with_event")
                if state.count == COUNT_MAX:
                    hit("top.ddt.event", "count_saturated")
            if new.raised and not state.event:
                hit("top.ddt.event", "raised")
            if state.state == HOLD and new.state == RELEASE:
                hit("top.ddt.event", "expiry")
            if new.stepped:
                hit("top.ddt.event", "release_end" if new.state == IDLE else "release_step")
            if flag and state.state == HOLD:
                hit("top.ddt.merge", "droop_in_hold")
            elif flag and state.state == RELEASE:
                hit("top.ddt.merge", "droop_in_release")
            if new.blocked:
                hit("top.ddt.merge", "step_with_emergency")
                hit("top.ddt.emergency", "step_blocked")
            if new.held_by_emergency:
                hit("top.ddt.emergency", "disable_held" if not settings.enable else "write_held")
            for kind, data in changed.get(c, []):
                if state.state == RELEASE:
                    hit("top.ddt.merge", "write_in_release")
                elif state.state == HOLD:
                    hit("top.ddt.register", "write_in_hold")
                if kind == "DDT_CTRL":
                    if data & 1:
                        hit("top.ddt.register", "enable")
                    elif state.state == HOLD:
                        hit("top.ddt.register", "disable_in_hold")
                    elif state.state == RELEASE:
                        hit("top.ddt.register", "disable_in_release")
        self.was_active = predictor.active

        self.history[u] = {
            "skip": skip, "throttle": throttle,
            "states": [cluster.state for cluster in predictor.clusters],
            "droop_states": [cluster.state for cluster in m.response.clusters],
            "levels": [(cluster.pre_skip, cluster.pre_throttle) for cluster in predictor.clusters],
            "next_levels": [(new.pre_skip, new.pre_throttle) for new in nexts],
            "now": list(m.emergency_now),
            "in_force": [new.in_force for new in nexts],
            "counts": [cluster.count for cluster in predictor.clusters],
        }

    # ---- results ------------------------------------------------------------

    def finish(self) -> None:
        LOG.info("predictor model events %s, %d setting reads checked, %d events timed",
                 self.model.predictor.counts, self.register_reads, len(self.event_latencies))
        super().finish()


# =============================================================================
# Set-up helpers
# =============================================================================


async def bring_up(dut, config: TopConfig | None = None, stimulus=None, hint_stimulus=None):
    env = TopEnv(dut, config)
    bench = DdtBench(env, stimulus, hint_stimulus)
    cycle0 = await env.start()
    return env, bench, cycle0


async def write(env: TopEnv, target, data: int, error: bool = False) -> int:
    offset = target if isinstance(target, int) else model.BY_NAME[target].offset
    done = await env.apb.write(offset, data)
    assert done.error == error, f"write 0x{offset:04X} = 0x{data & MASK32:08X}: PSLVERR {int(done.error)}, expected {int(error)}"
    return done.cycle


async def read(env: TopEnv, target) -> int:
    offset = target if isinstance(target, int) else model.BY_NAME[target].offset
    done = await env.apb.read(offset)
    assert not done.error, f"read 0x{offset:04X} ended with PSLVERR"
    return done.rdata


async def set_predictor(env: TopEnv, cluster: int, enable: int = 1, window: int = 4, rise: int = 24, level: int = 32,
                        skip: int = 0, throttle: int = 4, hold: int = 32, dwell: int = 8) -> None:
    await write(env, f"DDT_DETECT[{cluster}]", detect_word(window, rise, level))
    await write(env, f"DDT_RESPONSE[{cluster}]", response_word(skip, throttle))
    await write(env, f"DDT_TIMING[{cluster}]", timing_word(hold, dwell))
    await write(env, f"DDT_CTRL[{cluster}]", enable)


async def wait_quiet(env: TopEnv, bench: DdtBench, limit: int = 20_000) -> None:
    """Wait until the model has every droop and predictor state idle and every level at zero."""
    for _ in range(limit):
        await FallingEdge(env.dut.clk_i)
        m = bench.model
        if all(c.state == IDLE for c in m.response.clusters) and not m.predictor.active \
                and not any(m.predictor.pre_skip) and not any(m.predictor.pre_throttle) \
                and not bench.open_droops and not bench.open_events:
            await bench.settle()
            return
    raise AssertionError("clusters did not return to idle")


def plan(settings: dict, high: list[int], cycles: int, low: list[int] = None, emergency: set[int] | None = None) -> list:
    """Predictor states of one cluster, settled on low hints, with high hints driven from the drive cycle on.

    Returns (state, timer, pre_skip) per offset k, the cycle drive + k.
    emergency holds the offsets with EM set.
    """
    predictor = PredictorModel()
    predictor.set_register("DDT_CTRL[0]", 1)
    predictor.set_register("DDT_DETECT[0]", detect_word(settings["window"], settings["rise"], settings["level"]))
    predictor.set_register("DDT_RESPONSE[0]", response_word(settings["skip"], settings["throttle"]))
    predictor.set_register("DDT_TIMING[0]", timing_word(settings["hold"], settings["dwell"]))
    rest = [0] * (CORES - CORES_PER_CLUSTER)
    for _ in range(12):
        predictor.step((low or LOW) + rest, [False] * CLUSTERS)
    rows = []
    for k in range(cycles):
        cluster = predictor.clusters[0]
        rows.append((cluster.state, cluster.timer, cluster.pre_skip))
        now = [k in (emergency or set())] + [False] * (CLUSTERS - 1)
        predictor.step(high + rest, now)
    return rows


def cluster_hints(cluster: int, values: list[int]) -> dict[int, int]:
    return {CORES_PER_CLUSTER * cluster + i: value for i, value in enumerate(values)}


async def apb_at(env: TopEnv, setup: int, address: int, data: int = 0, write_access: bool = True):
    """One APB access driven by hand with its setup cycle at the given cycle; returns the completion."""
    dut = env.dut
    await env.apb.idle()
    if env.cycle >= setup:
        raise AssertionError(f"setup cycle {setup} already passed (cycle {env.cycle})")
    await env.clock_reset.to_cycle(setup)
    mark = len(env.apb.history)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = int(write_access)
    dut.paddr_i.value = address
    dut.pwdata_i.value = data
    dut.pstrb_i.value = 0xF if write_access else 0
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    while len(env.apb.history) == mark:
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ps")
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    return env.apb.history[mark]


# =============================================================================
# Random hint storm
# =============================================================================


class HintStorm:
    """Steps, drops, ramps and noise on the hints of every cluster."""

    def __init__(self, generator: random.Random) -> None:
        self.random = generator
        self.running = False
        self.change_probability = 0.05
        self.ramps: dict[int, tuple[int, int]] = {}

    def __call__(self, cycle: int, hints: list[int]) -> bool:
        if not self.running:
            return False
        changed = False
        for cluster in range(CLUSTERS):
            first = CORES_PER_CLUSTER * cluster
            if cluster in self.ramps:
                target, rate = self.ramps[cluster]
                for core in range(first, first + CORES_PER_CLUSTER):
                    hints[core] = min(target, hints[core] + rate) if hints[core] < target else max(target, hints[core] - rate)
                if all(hints[core] == target for core in range(first, first + CORES_PER_CLUSTER)):
                    del self.ramps[cluster]
                changed = True
                continue
            if self.random.random() >= self.change_probability:
                continue
            kind = self.random.random()
            cores = range(first, first + CORES_PER_CLUSTER)
            if kind < 0.35:
                low = self.random.choice((0, 0, 2, 6))
                for core in cores:
                    hints[core] = self.random.randint(max(low, 8), 15)
            elif kind < 0.6:
                for core in cores:
                    hints[core] = self.random.randint(0, 3)
            elif kind < 0.75:
                self.ramps[cluster] = (self.random.randint(0, 15), self.random.randint(1, 4))
            elif kind < 0.9:
                for core in self.random.sample(list(cores), self.random.randint(1, 3)):
                    hints[core] = self.random.randrange(16)
            else:
                value = self.random.randrange(16)
                for core in cores:
                    hints[core] = value
            changed = True
        return changed


def random_settings(generator: random.Random) -> dict:
    return {
        "window": generator.randint(1, 8),
        "rise": generator.choice((1, 4, 8, 16, 24, 40, 60, 100, 120)),
        "level": generator.choice((0, 8, 20, 32, 48, 64, 90, 120, 121)),
        "skip": generator.randint(0, 15),
        "throttle": generator.randint(0, 7),
        "hold": generator.choice((0, 1, 2, 5, 12, 32, 60)),
        "dwell": generator.choice((0, 1, 2, 3, 8, 15)),
        "enable": int(generator.random() < 0.9),
    }


async def program_predictor(env: TopEnv, generator: random.Random) -> None:
    for cluster in range(CLUSTERS):
        await set_predictor(env, cluster, **random_settings(generator))


async def predictor_apb(env: TopEnv, generator: random.Random, stop: list[bool]) -> None:
    """Predictor writes, refused writes, clears and reads while the storm runs."""
    while not stop[0]:
        await env.cycles(generator.randint(1, 25))
        cluster = generator.randrange(CLUSTERS)
        choice = generator.random()
        settings = random_settings(generator)
        if choice < 0.3:
            name = generator.choice((f"DDT_EVENTS[{cluster}]", "DDT_STATUS", f"DDT_LEVEL[{cluster}]",
                                     f"DDT_DETECT[{cluster}]", f"DDT_RESPONSE[{cluster}]", f"DDT_TIMING[{cluster}]",
                                     f"DDT_CTRL[{cluster}]", f"DRP_SKIP[{cluster}]"))
            await read(env, name)
        elif choice < 0.4:
            await write(env, "DDT_CLEAR", generator.randrange(1, 256))
        elif choice < 0.5:
            await write(env, f"DDT_CTRL[{cluster}]", generator.choice((0, 1, 1, 1)))
        elif choice < 0.65:
            await write(env, f"DDT_RESPONSE[{cluster}]", response_word(settings["skip"], settings["throttle"]))
        elif choice < 0.75:
            await write(env, f"DDT_TIMING[{cluster}]", timing_word(settings["hold"], settings["dwell"]))
        elif choice < 0.9:
            await write(env, f"DDT_DETECT[{cluster}]",
                        detect_word(settings["window"], settings["rise"], settings["level"]))
        else:
            window, rise = generator.choice(((0, 10), (9, 10), (4, 0), (4, 121), (15, 127), (0, 0)))
            await write(env, f"DDT_DETECT[{cluster}]", detect_word(window, rise, generator.randrange(128)), error=True)


def write_latency_line(bench: DdtBench, label: str) -> None:
    worst = max(bench.event_latencies) if bench.event_latencies else None
    line = (f"ddt: worst latency {worst} cycles over {len(bench.event_latencies)} events ({label})"
            if worst is not None else f"ddt: no event measured ({label})")
    print(line)
    LOG.info(line)
    path = os.environ.get("PMC_DDT_LATENCY_FILE")
    if path:
        with open(path, "a") as handle:
            handle.write(line + "\n")


@cocotb.test()
async def ddt_storm(dut):
    """Hint storms on every cluster mixed with droop storms; measures the predictor latency."""
    seed = int(os.environ.get("PMC_SEED", "1"))
    generator = random.Random(seed * 7717 + 5)
    storm = Storm(random.Random(seed * 104729 + 11))
    hints = HintStorm(random.Random(seed * 3301 + 7))
    env, bench, _ = await bring_up(dut, stimulus=storm, hint_stimulus=hints)
    env.watchdog.kick(400_000)

    for phase in range(5):
        await program_storm(env, storm, generator)
        await program_predictor(env, generator)
        storm.burst_probability = (0.01, 0.04, 0.1, 0.02, 0.06)[phase]
        hints.change_probability = (0.03, 0.08, 0.15, 0.05, 0.1)[phase]
        storm.running = hints.running = True
        stop = [False]
        tasks = [cocotb.start_soon(storm_apb(env, storm, generator, stop)),
                 cocotb.start_soon(predictor_apb(env, generator, stop))]
        await env.cycles(2500)
        stop[0] = True
        for task in tasks:
            await task
        storm.running = hints.running = False
        await env.cycles(40)
        await set_thresholds(env, [(0, 0)] * CLUSTERS)
        await set_droop(env, level=4, hold=2, release=15, dwell=2, escalate=1)
        for cluster in range(CLUSTERS):
            await write(env, f"DDT_TIMING[{cluster}]", timing_word(2, 1))
        await wait_quiet(env, bench)
        env.watchdog.kick()

    await bench.settle()
    write_latency_line(bench, "make test")
    env.finish()
    bench.finish()
    worst = max(bench.event_latencies)
    assert len(bench.event_latencies) >= MIN_EVENTS, f"only {len(bench.event_latencies)} events timed"
    assert worst <= TARGET_LATENCY, f"predictor latency {worst} cycles, above {TARGET_LATENCY}"
    counts = bench.model.predictor.counts
    for name in ("hold_entry", "expiry", "step", "end", "blocked"):
        assert counts[name] > 0, f"storm never exercised {name}: {counts}"
    assert bench.event_clusters == set(range(CLUSTERS)), f"events timed only on clusters {sorted(bench.event_clusters)}"


# =============================================================================
# Merge cases
# =============================================================================


STEP_SETTINGS = {"window": 2, "rise": 24, "level": 32, "skip": 6, "throttle": 5, "hold": 6, "dwell": 4}
LOW = [1] * CORES_PER_CLUSTER
HIGH = [12] * CORES_PER_CLUSTER


async def droop_pulse(bench: DdtBench, cycle: int, cluster: int, length: int = 1, code: int = 20) -> None:
    """A crossing code on monitor 0 of the cluster in the input flop from cycle+1 for length cycles."""
    monitor = MONITORS_PER_CLUSTER * cluster
    bench.schedule(cycle, {monitor: code})
    bench.schedule(cycle + length, {monitor: 255})


async def hint_step(env: TopEnv, bench: DdtBench, cluster: int, high=HIGH, low=LOW, drive: int | None = None) -> int:
    """Hints of the cluster go low to high in the drive cycle; returns the drive cycle."""
    if drive is None:
        drive = await edge(env) + 1
    bench.schedule_hints(drive, cluster_hints(cluster, high))
    return drive


async def settle_low(env: TopEnv, bench: DdtBench, clusters) -> None:
    cycle = await edge(env)
    for cluster in clusters:
        bench.schedule_hints(cycle + 1, cluster_hints(cluster, LOW))
    await env.cycles(14)


def in_force_cycle(drive: int) -> int:
    """Cycle in which a hint step driven in the drive cycle is an event in force."""
    return drive + 3


@cocotb.test()
async def merge_same_cycle(dut):
    """Event and droop in one cycle, droops in pre-throttle hold and release, events in droop hold and release."""
    env, bench, _ = await bring_up(dut)
    s = STEP_SETTINGS
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    await set_droop(env, level=4, hold=8, release=1, dwell=3, escalate=2)
    for cluster in range(CLUSTERS):
        await set_predictor(env, cluster, **s)
    await settle_low(env, bench, range(CLUSTERS))
    rows = plan(s, HIGH, 40)
    hold_offset = next(k for k, row in enumerate(rows) if row[0] == HOLD)
    release_offset = next(k for k, row in enumerate(rows) if row[0] == RELEASE)
    assert hold_offset == 4, f"plan: hold from offset {hold_offset}"

    # cluster 0: event in force and droop flag in the same cycle; E is high two cycles after the drive
    drive = await edge(env) + 4
    bench.schedule_hints(drive, cluster_hints(0, HIGH))
    await droop_pulse(bench, in_force_cycle(drive) - 2, 0)
    # cluster 1: droop during the pre-throttle hold
    bench.schedule_hints(drive, cluster_hints(1, HIGH))
    await droop_pulse(bench, drive + hold_offset + 1, 1)
    # cluster 2: droop during the pre-throttle release
    bench.schedule_hints(drive, cluster_hints(2, HIGH))
    await droop_pulse(bench, drive + release_offset, 2)
    # cluster 3: event during droop hold; cluster 4: event during droop release
    await droop_pulse(bench, drive - 3, 3)
    bench.schedule_hints(drive + 2, cluster_hints(3, HIGH))
    await droop_pulse(bench, drive - 3, 4)
    bench.schedule_hints(drive + 12, cluster_hints(4, HIGH))
    await env.cycles(60)
    await bench.settle()

    history = bench.history
    e = in_force_cycle(drive)
    checks = [
        (history[e]["in_force"][0] and history[e]["droop_states"][0] == IDLE, "cluster 0: no event in force at the planned cycle"),
        (any(history[u]["states"][1] == HOLD and history[u]["droop_states"][1] == HOLD for u in range(e, e + 20)),
         "cluster 1: droop never met the pre-throttle hold"),
        (any(history[u]["states"][2] == RELEASE and history[u]["droop_states"][2] != IDLE for u in range(e, e + 30)),
         "cluster 2: droop never met the pre-throttle release"),
        (any(history[u]["in_force"][3] and history[u]["droop_states"][3] == HOLD for u in range(e - 6, e + 10)),
         "cluster 3: event never met the droop hold"),
        (any(history[u]["in_force"][4] and history[u]["droop_states"][4] == RELEASE for u in range(e, e + 20)),
         "cluster 4: event never met the droop release"),
    ]
    for ok, text in checks:
        if not ok:
            bench.fail(text)
    # the larger of each pair is on the outputs
    for u in range(e + 1, e + 4):
        skip = skip_of(history[u]["skip"], 0)
        if skip < max(s["skip"], 4):
            bench.fail(f"cycle {u}: cluster 0 skip {skip} below max(SKIP, LEVEL)")
    await settle_low(env, bench, range(CLUSTERS))
    await wait_quiet(env, bench)
    env.finish()
    bench.finish()


@cocotb.test()
async def step_down_meets_emergency(dut):
    """Predictor and droop step-downs due in a cycle with EM: neither level nor output falls."""
    env, bench, _ = await bring_up(dut)
    s = dict(STEP_SETTINGS, hold=3, dwell=3)
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    await set_droop(env, level=3, hold=4, release=1, dwell=3, escalate=1)
    for cluster in range(4):
        await set_predictor(env, cluster, **s)
    await settle_low(env, bench, range(4))
    rows = plan(s, HIGH, 60)
    steps = [k for k in range(1, len(rows)) if rows[k - 1][0] == RELEASE and rows[k][2] < rows[k - 1][2]]
    assert steps, "plan has no step-down"

    drive = await edge(env) + 4
    blocked_before = bench.model.predictor.counts["blocked"]
    for cluster, step in enumerate(steps[:4]):
        bench.schedule_hints(drive, cluster_hints(cluster, HIGH))
        # the step of offset step-1 is taken at its end; a crossing in the input flop in that cycle blocks it
        await droop_pulse(bench, drive + step - 2, cluster, length=1 + cluster)
    await env.cycles(80)
    await bench.settle()
    if bench.model.predictor.counts["blocked"] - blocked_before < 4:
        bench.fail(f"only {bench.model.predictor.counts['blocked'] - blocked_before} blocked predictor steps")
    for u in range(drive, drive + 70):
        for cluster in range(4):
            if bench.history[u]["now"][cluster] and skip_of(bench.history[u + 1]["skip"], cluster) < \
                    skip_of(bench.history[u]["skip"], cluster):
                bench.fail(f"cycle {u + 1}: cluster {cluster} skip fell after a cycle with EM")
    await settle_low(env, bench, range(4))
    await wait_quiet(env, bench)
    env.finish()
    bench.finish()


@cocotb.test()
async def write_during_release(dut):
    """Response, timing, detect and enable writes during release and hold, with and without EM."""
    env, bench, _ = await bring_up(dut)
    s = dict(STEP_SETTINGS, skip=9, throttle=6, hold=10, dwell=12)
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    await set_droop(env, level=2, hold=4, release=1, dwell=3, escalate=1)
    for cluster in range(CLUSTERS):
        await set_predictor(env, cluster, **s)
    await settle_low(env, bench, range(CLUSTERS))

    drive = await edge(env) + 2
    for cluster in range(CLUSTERS):
        bench.schedule_hints(drive, cluster_hints(cluster, HIGH))
    await env.clock_reset.to_cycle(drive + 16)
    # in release: a lower SKIP, a new DWELL, a disable, a raised THROTTLE, a new DETECT
    await write(env, "DDT_RESPONSE[0]", response_word(3, 6))
    await write(env, "DDT_TIMING[1]", timing_word(10, 2))
    await write(env, "DDT_CTRL[2]", 0)
    await write(env, "DDT_RESPONSE[3]", response_word(12, 7))
    await write(env, "DDT_DETECT[4]", detect_word(8, 1, 0))
    # hold of clusters 5 to 7 restarted by a new step, then writes while in hold
    await settle_low(env, bench, (5, 6, 7))
    drive = await edge(env) + 2
    for cluster in (5, 6, 7):
        bench.schedule_hints(drive, cluster_hints(cluster, HIGH))
    await env.clock_reset.to_cycle(drive + 6)
    await write(env, "DDT_CTRL[5]", 0)
    await write(env, "DDT_RESPONSE[6]", response_word(1, 1))
    await write(env, "DDT_TIMING[7]", timing_word(1, 1))
    await env.cycles(20)

    # the same writes with a monitor of the cluster at emergency: no level falls
    await settle_low(env, bench, range(CLUSTERS))
    await wait_quiet(env, bench)
    await write(env, "DDT_CTRL[2]", 1)
    await write(env, "DDT_CTRL[5]", 1)
    drive = await edge(env) + 2
    for cluster in (0, 2, 6):
        bench.schedule_hints(drive, cluster_hints(cluster, HIGH))
    await env.clock_reset.to_cycle(drive + 14)
    first = await edge(env)
    for cluster in (0, 2, 6):
        await droop_pulse(bench, first, cluster, length=30)
    await env.cycles(3)
    await write(env, "DDT_RESPONSE[0]", response_word(1, 1))
    await write(env, "DDT_CTRL[2]", 0)
    await write(env, "DDT_RESPONSE[6]", response_word(0, 0))
    for cluster in (0, 2, 6):
        await read(env, f"DDT_LEVEL[{cluster}]")
    await read(env, "DDT_STATUS")
    await env.cycles(40)
    await bench.settle()
    for u in range(first + 2, first + 30):
        for cluster in (0, 2, 6):
            if skip_of(bench.history[u + 1]["skip"], cluster) < skip_of(bench.history[u]["skip"], cluster):
                bench.fail(f"cycle {u + 1}: cluster {cluster} skip fell while its monitor is at emergency")
    await settle_low(env, bench, range(CLUSTERS))
    await wait_quiet(env, bench)
    env.finish()
    bench.finish()


@cocotb.test()
async def clear_meets_event(dut):
    """DDT_CLEAR completing in the cycle of an event in force leaves the count at 1, also from the maximum."""
    env, bench, _ = await bring_up(dut)
    s = dict(STEP_SETTINGS, window=1, hold=2, dwell=1)
    await set_predictor(env, 3, **s)
    await settle_low(env, bench, [3])
    for round_number in range(2):
        if round_number == 1:
            await preload_count(env, bench, 3, COUNT_MAX - 1)
        drive = env.cycle + 12
        bench.schedule_hints(drive, cluster_hints(3, HIGH))
        # WINDOW 1 gives one event in force, at drive + 3, the completion cycle of the clear
        done = await apb_at(env, in_force_cycle(drive) - 1, model.BY_NAME["DDT_CLEAR"].offset, 1 << 3)
        assert done.cycle == in_force_cycle(drive) and not done.error, f"clear completed in {done.cycle}"
        await env.cycles(6)
        await bench.settle()
        if not bench.history[done.cycle]["in_force"][3]:
            bench.fail(f"no event in force in the clear cycle {done.cycle}")
        count = await read(env, "DDT_EVENTS[3]")
        if count != 1:
            bench.fail(f"round {round_number}: DDT_EVENTS[3] {count} after a clear meeting an event, expected 1")
        await settle_low(env, bench, [3])
        await wait_quiet(env, bench)
    env.finish()
    bench.finish()


# =============================================================================
# Emergency cases
# =============================================================================


@cocotb.test()
async def emergency_at_pre_skip_step(dut):
    """Pre-skip stepping down from 7 with DWELL 2, droop idle at LEVEL 4, a monitor at emergency from cycle t."""
    env, bench, _ = await bring_up(dut)
    s = dict(STEP_SETTINGS, skip=7, throttle=0, hold=4, dwell=2)
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    await set_droop(env, level=4, hold=6, release=1, dwell=2, escalate=1)
    await set_predictor(env, 5, **s)
    rows = plan(s, HIGH, 40)
    first_step = next(k for k in range(1, len(rows)) if rows[k - 1][0] == RELEASE and rows[k][2] < rows[k - 1][2])
    # t runs over the cycles around the first step, while the merged skip is still 7
    for lead in (4, 3, 2, 1):
        await settle_low(env, bench, [5])
        drive = await edge(env) + 2
        bench.schedule_hints(drive, cluster_hints(5, HIGH))
        # code in the input flop from cycle t, N high from t and E from t+1
        t = drive + first_step - lead
        await droop_pulse(bench, t - 1, 5, length=25)
        await env.clock_reset.to_cycle(t + 40)
        await bench.settle()
        seen = [skip_of(bench.history[u]["skip"], 5) for u in range(t, t + 26)]
        LOG.info("t %d (lead %d): merged skip from t %s", t, lead, seen)
        if seen[0] != 7:
            bench.fail(f"lead {lead}: merged skip {seen[0]} at t, the case needs 7")
        if min(seen[:26]) < 7:
            bench.fail(f"lead {lead}: merged skip fell to {min(seen)} while the monitor is at emergency: {seen}")
        else:
            hit("top.ddt.emergency", "skip_held_at_seven")
        await wait_quiet(env, bench)
    env.finish()
    bench.finish()


@cocotb.test()
async def disable_in_emergency(dut):
    """A disable, then a lower SKIP, written while a monitor is at emergency with the output at 8 and LEVEL 4."""
    env, bench, _ = await bring_up(dut)
    s = dict(STEP_SETTINGS, skip=8, throttle=3, hold=40, dwell=4)
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    # no droop throttle, so the held pre-throttle shows on throttle_o
    await set_droop(env, level=4, hold=6, release=1, dwell=3, escalate=1, emergency_throttle=0)
    for action in ("disable", "lower"):
        await set_predictor(env, 6, **s)
        await settle_low(env, bench, [6])
        drive = await edge(env) + 2
        bench.schedule_hints(drive, cluster_hints(6, HIGH))
        await env.clock_reset.to_cycle(drive + 8)
        start = await edge(env)
        await droop_pulse(bench, start, 6, length=40)
        await env.cycles(6)
        if action == "disable":
            written = await write(env, "DDT_CTRL[6]", 0)
        else:
            written = await write(env, "DDT_RESPONSE[6]", response_word(2, 1))
        for name in ("DDT_LEVEL[6]", "DDT_STATUS", "DRP_SKIP[6]", "DDT_LEVEL[6]"):
            await read(env, name)
        await env.cycles(50)
        await bench.settle()
        seen = [skip_of(bench.history[u]["skip"], 6) for u in range(start + 2, start + 41)]
        LOG.info("%s in cycle %d: skip %s", action, written, seen)
        if skip_of(bench.history[written]["skip"], 6) != 8:
            bench.fail(f"{action}: skip {skip_of(bench.history[written]['skip'], 6)} at the write, the case needs 8")
        if min(seen) < 8:
            bench.fail(f"{action}: skip fell to {min(seen)} while the monitor is at emergency: {seen}")
        throttles = [min(throttles_of(bench.history[u]["throttle"], 6)) for u in range(written + 1, start + 41)]
        if min(throttles) < 3:
            bench.fail(f"{action}: throttle fell to {min(throttles)} while the monitor is at emergency")
        await settle_low(env, bench, [6])
        await wait_quiet(env, bench)
    env.finish()
    bench.finish()


# =============================================================================
# Registers
# =============================================================================


@cocotb.test()
async def register_rules(dut):
    """Read-back, refused DETECT writes, writes under lock, DDT_CLEAR under lock at a saturated count."""
    env, bench, _ = await bring_up(dut)
    # reset values
    for cluster in range(CLUSTERS):
        for kind in SETTINGS + ("DDT_EVENTS", "DDT_LEVEL"):
            await read(env, f"{kind}[{cluster}]")
    await read(env, "DDT_STATUS")
    # legal limits and refused words
    for window, rise, level in ((1, 1, 0), (8, 120, 127), (4, 24, 121)):
        await write(env, "DDT_DETECT[2]", detect_word(window, rise, level))
        await read(env, "DDT_DETECT[2]")
    for window, rise in ((0, 24), (9, 24), (4, 0), (4, 121), (15, 127)):
        await write(env, "DDT_DETECT[2]", detect_word(window, rise, 10) | 0xFF80_0000, error=True)
        await read(env, "DDT_DETECT[2]")
    for cluster in range(CLUSTERS):
        await write(env, f"DDT_RESPONSE[{cluster}]", MASK32)
        await write(env, f"DDT_TIMING[{cluster}]", MASK32)
        await write(env, f"DDT_CTRL[{cluster}]", MASK32)
        for kind in SETTINGS:
            await read(env, f"{kind}[{cluster}]")
    for name in ("DDT_STATUS", "DDT_EVENTS[0]", "DDT_LEVEL[7]"):
        await write(env, name, 0x55, error=True)
    await read(env, "DDT_CLEAR")

    # events on cluster 1, then lock
    s = dict(STEP_SETTINGS, window=3, hold=2, dwell=1)
    await set_predictor(env, 1, **s)
    await settle_low(env, bench, [1])
    await hint_step(env, bench, 1)
    await env.cycles(20)
    counted = await read(env, "DDT_EVENTS[1]")
    if counted == 0:
        bench.fail("no event counted before the lock")
    await write(env, "CTRL", regmap.PMC_CTRL_LOCK)
    for kind, data in (("DDT_CTRL", 0), ("DDT_DETECT", detect_word(2, 2, 2)), ("DDT_RESPONSE", 0x11),
                       ("DDT_TIMING", 0x10001)):
        await write(env, f"{kind}[1]", data, error=True)
        await read(env, f"{kind}[1]")
    await write(env, "DDT_CLEAR", 1 << 1)
    if await read(env, "DDT_EVENTS[1]") != 0:
        bench.fail("DDT_CLEAR under lock left a count")

    # saturated count, then an event at the maximum, then the clear under lock
    await preload_count(env, bench, 1, COUNT_MAX)
    await settle_low(env, bench, [1])
    await hint_step(env, bench, 1)
    await env.cycles(20)
    if await read(env, "DDT_EVENTS[1]") != COUNT_MAX:
        bench.fail("the saturated count moved")
    await write(env, "DDT_CLEAR", 0xFF)
    if await read(env, "DDT_EVENTS[1]") != 0:
        bench.fail("DDT_CLEAR under lock did not clear the saturated count")
    await settle_low(env, bench, [1])
    await wait_quiet(env, bench)
    env.finish()
    bench.finish()


def count_handle(dut, cluster: int):
    """The event count flop of one cluster of pmc_ddt, found by name in the simulated hierarchy.

    PMC_DDT_COUNT_FLOP names the path below pmc_top, with {c} for the
    cluster, when the search finds none.
    """
    override = os.environ.get("PMC_DDT_COUNT_FLOP")
    if override:
        handle = dut
        for part in override.format(c=cluster).replace("[", ".[").split("."):
            handle = handle[int(part[1:-1])] if part.startswith("[") else getattr(handle, part)
        return override, handle
    found, seen = [], []
    queue = [(child._name, child) for child in dut if isinstance(child, HierarchyObject) and "ddt" in child._name]
    while queue:
        path, unit = queue.pop(0)
        if isinstance(unit, HierarchyArrayObject):
            queue += [(f"{path}[{index}]", unit[index]) for index in range(len(unit))
                      if index == cluster or len(unit) != CLUSTERS]
            continue
        for child in unit:
            name = f"{path}.{child._name}"
            if isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                queue.append((name, child))
                continue
            seen.append(name)
            # the count is the only 32-bit flop of a cluster named after events or counts
            if child._name.endswith("_q") and ("count" in child._name or "event" in child._name) \
                    and len(child) == 32:
                found.append((name, child))
    LOG.info("event count candidates %s among %d predictor signals", [path for path, _ in found], len(seen))
    if len(found) != 1:
        raise AssertionError(f"event count flop of cluster {cluster} not found uniquely "
                             f"({[path for path, _ in found]}, signals {seen[:80]}); set PMC_DDT_COUNT_FLOP")
    return found[0]


async def preload_count(env: TopEnv, bench: DdtBench, cluster: int, value: int) -> None:
    """Deposit a count on the counter flop, in the model too, and read it back over APB."""
    path, handle = count_handle(env.dut, cluster)
    await env.apb.idle()
    await FallingEdge(env.dut.clk_i)
    handle.value = value
    deposit_cycle = env.cycle
    await RisingEdge(env.dut.clk_i)
    # the model takes the count at the edge that ends the deposit cycle
    while bench.next_cycle is None or bench.next_cycle <= deposit_cycle:
        await FallingEdge(env.dut.clk_i)
    bench.model.predictor.clusters[cluster].count = value
    seen = await read(env, f"DDT_EVENTS[{cluster}]")
    if seen != value:
        raise AssertionError(f"0x{value:08X} deposited on {path}, DDT_EVENTS[{cluster}] reads 0x{seen:08X}")
    LOG.info("DDT_EVENTS[%d] preloaded to 0x%08X through %s", cluster, value, path)


@cocotb.test()
async def flat_hints_quiet(dut):
    """Prediction enabled at the most sensitive settings, every hint flat: no event on any cluster."""
    env, bench, _ = await bring_up(dut)
    generator = random.Random(int(os.environ.get("PMC_SEED", "1")) + 404)
    for round_number in range(3):
        values = [generator.randrange(16) for _ in range(CLUSTERS)]
        if round_number == 0:
            values = [15, 0, 1, 7, 8, 14, 15, 4]
        cycle = await edge(env)
        for cluster, value in enumerate(values):
            bench.schedule_hints(cycle + 1, cluster_hints(cluster, [value] * CORES_PER_CLUSTER))
        await env.cycles(16)
        for cluster in range(CLUSTERS):
            await set_predictor(env, cluster, window=generator.randint(1, 8), rise=1, level=0, skip=15, throttle=7,
                                hold=5, dwell=1)
        await write(env, "DDT_CLEAR", 0xFF)
        await env.cycles(400)
        await bench.settle()
        for cluster in range(CLUSTERS):
            count = await read(env, f"DDT_EVENTS[{cluster}]")
            if count:
                bench.fail(f"round {round_number}: cluster {cluster} with flat hints {values[cluster]} counted {count} events")
        if bench.model.predictor.counts["event"]:
            bench.fail("the model saw an event with flat hints")
        status = await read(env, "DDT_STATUS")
        if status:
            bench.fail(f"DDT_STATUS 0x{status:04X} with flat hints")
        for cluster in range(CLUSTERS):
            await write(env, f"DDT_CTRL[{cluster}]", 0)
    if not bench.failures:
        hit("top.ddt.event", "flat_quiet")
    env.finish()
    bench.finish()


# =============================================================================
# Reset
# =============================================================================


@cocotb.test()
async def reset_in_mid_storm(dut):
    """Reset of the controller during hint and droop storms, then the predictor runs again."""
    seed = int(os.environ.get("PMC_SEED", "1"))
    generator = random.Random(seed + 91)
    storm = Storm(random.Random(seed + 92))
    hints = HintStorm(random.Random(seed + 93))
    env, bench, _ = await bring_up(dut, stimulus=storm, hint_stimulus=hints)
    active_resets = 0
    for round_number in range(4):
        await program_storm(env, storm, generator)
        await program_predictor(env, generator)
        for cluster in range(CLUSTERS):
            await write(env, f"DDT_CTRL[{cluster}]", 1)
        storm.burst_probability = 0.05
        hints.change_probability = 0.1
        storm.running = hints.running = True
        await env.cycles(generator.randint(60, 300))
        active_resets += bench.model.predictor.active
        LOG.info("reset %d with predictor states %s", round_number, [c.state for c in bench.model.predictor.clusters])
        await env.clock_reset.assert_reset()
        await env.cycles(generator.randint(1, 6))
        await env.clock_reset.release_reset()
        storm.running = False
        await env.cycles(50)
    hints.running = False
    await set_predictor(env, 0, skip=5, throttle=3, hold=3, dwell=1)
    await settle_low(env, bench, range(CLUSTERS))
    await hint_step(env, bench, 0)
    await env.cycles(20)
    await settle_low(env, bench, range(CLUSTERS))
    await wait_quiet(env, bench)
    env.finish()
    bench.finish()
    assert active_resets, "no reset met an active predictor"


@cocotb.test()
async def first_cycle_after_reset(dut):
    """An APB access set up in cycle 0 and a hint step driven in cycle 0 after reset."""
    env = TopEnv(dut)
    bench = DdtBench(env)
    dut = env.dut
    await env.clock_reset.edges(env.config.reset_cycles)
    for round_number in range(2):
        if round_number:
            await env.clock_reset.assert_reset()
            await env.cycles(4)
        # high hints through reset are ignored, the input flops hold zero
        env.hints.set_all(15 if round_number else 0)
        cycle0 = await env.clock_reset.release_reset()

        # round 0 writes DDT_CTRL[0] = 1 and steps the hints up, round 1 reads DDT_DETECT[0] and steps them down
        env.hints.set_all(0 if round_number else 12)
        name = "DDT_DETECT[0]" if round_number else "DDT_CTRL[0]"
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(not round_number)
        dut.paddr_i.value = model.BY_NAME[name].offset
        dut.pwdata_i.value = 1
        dut.pstrb_i.value = 0xF
        await RisingEdge(dut.clk_i)
        dut.penable_i.value = 1
        for _ in range(apb_timing.TABLE_WAIT_MAX + 2):
            await FallingEdge(dut.clk_i)
            if int(dut.pready_o.value) == 1:
                break
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ps")
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        await env.cycles(12)
        await bench.settle()

        done = env.apb.history[-1]
        completion = apb_timing.completion(cycle0, done.address, done.write, error=False)
        LOG.info("round %d: %s access completed in cycle %d after reset", round_number, name, done.cycle - cycle0)
        if not completion.allows(done.cycle) or done.error:
            bench.fail(f"round {round_number}: access set up in cycle 0 completed in cycle {done.cycle - cycle0}, "
                       f"error {done.error}, expected cycle {completion.shifted(-cycle0)} without error")
        if round_number == 0:
            # hints in the input flop in cycle 1, ENABLE from cycle 2, event in force in cycle 3
            before = throttles_of(bench.history[cycle0 + 3]["throttle"], 0)
            after = throttles_of(bench.history[cycle0 + 4]["throttle"], 0)
            if max(before) or min(after) < 4:
                bench.fail(f"cluster 0 throttles {before} in cycle 3 and {after} in cycle 4, "
                           f"expected 0 and the reset pre-throttle 4")
            await write(env, "DDT_CTRL[0]", 0)
        env.hints.set_all(0)
        await wait_quiet(env, bench)
    env.finish()
    bench.finish()


# =============================================================================
# Residency
# =============================================================================


@cocotb.test()
async def residency_pre_throttle(dut):
    """Residency 8 counts the cycles with any cluster in hold or release, read through SNAPSHOT."""
    env, bench, _ = await bring_up(dut)
    await write(env, "CTRL", regmap.PMC_CTRL_ENABLE)
    await write(env, "SNAPSHOT", 1)
    for name in (f"ACC_RESIDENCY_LO[{RESIDENCY}]", f"ACC_RESIDENCY_HI[{RESIDENCY}]"):
        await read(env, name)
    for cluster, hold in ((0, 20), (4, 50)):
        await set_predictor(env, cluster, window=2, rise=24, level=32, skip=3, throttle=2, hold=hold, dwell=5)
    await settle_low(env, bench, (0, 4))
    drive = await edge(env) + 1
    bench.schedule_hints(drive, cluster_hints(0, HIGH))
    bench.schedule_hints(drive + 30, cluster_hints(4, HIGH))
    await env.cycles(40)
    first = await write(env, "SNAPSHOT", 1)
    low_a = await read(env, f"ACC_RESIDENCY_LO[{RESIDENCY}]")
    await wait_quiet(env, bench)
    second = await write(env, "SNAPSHOT", 1)
    low_b = await read(env, f"ACC_RESIDENCY_LO[{RESIDENCY}]")
    high_b = await read(env, f"ACC_RESIDENCY_HI[{RESIDENCY}]")
    await bench.settle()
    active = sum(1 for u in range(drive, second) if any(bench.history[u]["states"]))
    LOG.info("residency 8: %d at cycle %d, %d at cycle %d, %d active cycles", low_a, first, low_b, second, active)
    if low_a == 0 or high_b != 0 or low_b != active:
        bench.fail(f"residency 8 reads {low_a} then {low_b}, model counts {active} active cycles")
    # counting stops with CTRL.ENABLE low
    await write(env, "CTRL", 0)
    await settle_low(env, bench, [0])
    await hint_step(env, bench, 0)
    await wait_quiet(env, bench)
    await write(env, "SNAPSHOT", 1)
    if await read(env, f"ACC_RESIDENCY_LO[{RESIDENCY}]") != low_b:
        bench.fail("residency 8 moved with CTRL.ENABLE low")
    env.finish()
    bench.finish()
