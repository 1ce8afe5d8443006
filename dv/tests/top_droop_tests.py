# =============================================================================
# top_droop_tests.py : droop path tests on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import os
import random
import sys
from collections import defaultdict
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import pmc_model as model  # noqa: E402
import regmap  # noqa: E402
from pmc_model import apb_timing  # noqa: E402
from env import RegulatorConfig, TopConfig, TopEnv, as_int  # noqa: E402
from env.coverage import hit  # noqa: E402
from pmc_model.droop import (CLUSTERS, CORES, CORES_PER_CLUSTER, HOLD, IDLE, MONITORS,  # noqa: E402
                              MONITORS_PER_CLUSTER, RELEASE, DroopPathModel)

LOG = logging.getLogger("cocotb.top_droop")
LOG.setLevel(logging.INFO)

# cycles the checker runs behind the ports, so every APB effect is known first
LAG = 4
LATENCY_WINDOW = 16
TARGET_LATENCY = 3
DROOP_BIT = 1 << model.INT["DROOP"]
DIV_ERROR_LSB = regmap.PMC_SEQ_ERR_DIV_LSB
NOMINAL_CODE = 230

# PMC_DDT_MODE runs every test with the predictor present but inert: "tied"
# enables it on every cluster with every hint at zero, "disabled" leaves it
# off with random hints. Either way the outputs must equal the released model's.
DDT_MODE = os.environ.get("PMC_DDT_MODE", "")
DDT_MODES = ("", "tied", "disabled")


# model cases of the release recorded as bins of top.droop.throttle
THROTTLE_BINS = {
    "throttle_step":      "step",
    "throttle_blocked":   "step_blocked",
    "warning_in_release": "warning_in_release",
    "idle_from_throttle": "idle_from_throttle",
    "throttle_held":      "held",
}


def skip_of(vector: int, cluster: int) -> int:
    return (vector >> (4 * cluster)) & 0xF


def throttle_of(vector: int, core: int) -> int:
    return (vector >> (3 * core)) & 0x7


def cluster_throttles(vector: int, cluster: int) -> list[int]:
    first = CORES_PER_CLUSTER * cluster
    return [throttle_of(vector, core) for core in range(first, first + CORES_PER_CLUSTER)]


# =============================================================================
# Checker: the model one step per cycle, behind the ports
# =============================================================================


class DroopBench:
    """Drives the monitor codes, samples the outputs and compares them with the model.

    Monitor codes change only through the stimulus hook, the schedule, or test
    code running just after a rising edge, so the bench records exactly the
    codes that each edge captures.
    """

    def __init__(self, env: TopEnv, stimulus=None, mode: str = DDT_MODE) -> None:
        if mode not in DDT_MODES:
            raise ValueError(f"PMC_DDT_MODE {mode!r} is none of {DDT_MODES}")
        self.env = env
        self.dut = env.dut
        self.model = DroopPathModel()
        self.stimulus = stimulus
        self.mode = mode
        self.samples: dict[int, tuple] = {}
        self.scheduled: dict[int, dict[int, int]] = defaultdict(dict)
        self.scheduled_hints: dict[int, dict[int, int]] = defaultdict(dict)
        self.hint_stimulus = None
        self.ddt_clears: dict[int, int] = defaultdict(int)
        # released model beside the merged one, compared in the two inert modes
        self.released = DroopPathModel(released=True) if mode else None
        self.released_mismatches = 0
        if mode and env.hints is None:
            raise AssertionError(f"PMC_DDT_MODE {mode} needs the issue_hint_i port")
        if mode == "disabled":
            hint_random = random.Random(env.config.seed * 6007 + 17)
            self.hint_stimulus = lambda cycle, hints: [hints.__setitem__(k, hint_random.randrange(16))
                                                       for k in range(CORES)]
        if mode == "tied":
            env.clock_reset.on_reset(self._enable_predictor)
        self.register_changes: dict[int, list] = defaultdict(list)
        self.offset_writes: dict[int, list] = defaultdict(list)
        self.min_clears: set[int] = set()
        self.error_clears: dict[int, int] = defaultdict(int)
        self.interrupt_clears: dict[int, int] = defaultdict(int)
        self.reads: dict[int, list] = defaultdict(list)
        self.apb_seen = 0
        self.next_cycle: int | None = None
        self.last_sampled = -1
        self.failures: list[str] = []
        self.mismatches = 0
        self.checked = 0
        self.reads_checked = 0
        self.expected_skip: dict[int, int] = {}
        self.observed_skip: dict[int, int] = {}
        self.observed_throttle: dict[int, int] = {}
        # outputs and compare of the previous cycle, for the hold under N
        self.previous_outputs: tuple[int, int, list[bool]] | None = None
        self.hold_checks = 0
        self.state_history: dict[int, list[int]] = {}
        # target 1
        self.open_droops: list[list] = []
        self.latencies: list[int] = []
        self.previous_crossing = [False] * MONITORS
        # interrupt and divider timeout tracking
        self.droop_bit = 0
        self._reset_side()
        self.task = cocotb.start_soon(self._run())

    def _reset_side(self) -> None:
        self.div_timeout = regmap.PMC_SEQ_TIMEOUT_RESET
        self.div_request: list[tuple[int, int] | None] = [None] * CLUSTERS
        self.div_failed = [False] * CLUSTERS
        self.droop_bit = 0

    def fail(self, text: str) -> None:
        self.mismatches += 1
        if len(self.failures) < 40:
            self.failures.append(text)
            LOG.error(text)

    def schedule(self, cycle: int, codes: dict[int, int]) -> None:
        """Codes driven in the given cycle, so they reach the input flops in the next one."""
        if cycle <= self.last_sampled:
            raise ValueError(f"codes scheduled for cycle {cycle}, which is already sampled")
        self.scheduled[cycle].update(codes)

    def schedule_hints(self, cycle: int, hints: dict[int, int]) -> None:
        """Hints driven in the given cycle, so they reach the input flops in the next one."""
        if cycle <= self.last_sampled:
            raise ValueError(f"hints scheduled for cycle {cycle}, which is already sampled")
        self.scheduled_hints[cycle].update(hints)

    def _enable_predictor(self, asserted: bool) -> None:
        if not asserted:
            cocotb.start_soon(self._write_enables())

    async def _write_enables(self) -> None:
        for cluster in range(CLUSTERS):
            done = await self.env.apb.write(model.BY_NAME[f"DDT_CTRL[{cluster}]"].offset, 1)
            if done.error:
                self.fail(f"cycle {done.cycle}: DDT_CTRL[{cluster}] write ended with PSLVERR")

    # ---- port side ----------------------------------------------------------

    async def _run(self) -> None:
        dut = self.dut
        clock_reset = self.env.clock_reset
        while True:
            await FallingEdge(dut.clk_i)
            t = self.env.cycle
            self.last_sampled = t
            codes = self.env.monitors.codes
            changed = False
            if self.stimulus is not None:
                changed = bool(self.stimulus(t, codes))
            if t in self.scheduled:
                for monitor, code in self.scheduled.pop(t).items():
                    codes[monitor] = code
                changed = True
            if changed:
                self.env.monitors.apply()
            hints = self._drive_hints(t)
            release = clock_reset.release_cycle
            in_reset = as_int(dut.rst_ni) != 1 or release is None or t < release
            self.samples[t] = (in_reset, as_int(dut.skip_ratio_o), as_int(dut.throttle_o), list(codes),
                               as_int(dut.div_req_o), as_int(dut.div_ack_i), hints)
            self._collect_apb()
            if self.next_cycle is None:
                self.next_cycle = t
            while self.next_cycle <= t - LAG:
                self._process(self.next_cycle)
                self.next_cycle += 1

    def _drive_hints(self, t: int) -> list[int]:
        """Apply this cycle's hint changes and return the hints the next edge captures."""
        driver = self.env.hints
        if driver is None:
            if self.scheduled_hints.pop(t, None) or self.hint_stimulus is not None:
                raise AssertionError("hints driven on a build without the issue_hint_i port")
            return [0] * CORES
        changed = False
        if self.hint_stimulus is not None:
            changed = bool(self.hint_stimulus(t, driver.hints))
        if t in self.scheduled_hints:
            for core, hint in self.scheduled_hints.pop(t).items():
                driver.hints[core] = hint
            changed = True
        if changed:
            driver.apply()
        return [hint & 0xF for hint in driver.hints]

    def _collect_apb(self) -> None:
        history = self.env.apb.history
        while self.apb_seen < len(history):
            done = history[self.apb_seen]
            self.apb_seen += 1
            reg = model.BY_OFFSET.get(done.address & ~0x3) if done.address >= 0 else None
            if reg is None or done.error:
                continue
            if done.write:
                if reg.table == "monitor":
                    # the unit takes the request in the first access cycle and answers one cycle later
                    self.offset_writes[done.cycle - 1].append(((done.address - regmap.PMC_MON_OFFSET(0)) >> 2, done.wdata))
                elif reg.name == "CPM_MIN_CLEAR":
                    if done.wdata & 1:
                        self.min_clears.add(done.cycle)
                elif reg.name == "SEQ_ERROR":
                    self.error_clears[done.cycle] |= done.wdata
                elif reg.name == "INT_STATUS":
                    self.interrupt_clears[done.cycle] |= done.wdata
                elif reg.name == "DDT_CLEAR":
                    self.ddt_clears[done.cycle] |= done.wdata & 0xFF
                elif reg.access == model.RW:
                    self.register_changes[done.cycle + 1].append((reg.name, done.wdata))
            elif reg.table is None:
                self.reads[done.sample].append((reg.name, done.rdata))

    # ---- model side ---------------------------------------------------------

    def _process(self, u: int) -> None:
        in_reset, skip, throttle, codes, div_req, div_ack, hints = self.samples.pop(u)
        m = self.model
        changes = self.register_changes.pop(u, [])
        offsets = self.offset_writes.pop(u, [])
        reads = self.reads.pop(u, [])
        self.checked += 1
        self.observed_skip[u] = skip
        self.observed_throttle[u] = throttle

        if in_reset:
            m.reset()
            if self.released is not None:
                self.released.reset()
            self.ddt_clears.pop(u, None)
            self._reset_side()
            self.open_droops.clear()
            self.previous_crossing = [False] * MONITORS
            self.expected_skip[u] = 0
            self.state_history[u] = [IDLE] * CLUSTERS
            self.previous_outputs = None
            # Before the first clock edge a flop keeps its random initial value when rst_ni
            # starts low, because the simulator sees no falling edge, so that cycle is not checked.
            if u > 0 and (skip != 0 or throttle != 0):
                self.fail(f"cycle {u}: in reset skip_ratio_o 0x{skip & 0xFFFFFFFF:08X} throttle_o 0x{throttle:X}, expected 0")
            self.reset_hook(u)
            return

        # configuration seen by the units in this cycle
        for name, data in changes:
            if name == "SEQ_DIV_TIMEOUT":
                self.div_timeout = data & 0xFF_FFFF
            else:
                m.set_register(name, data)
                if self.released is not None and not name.startswith("DDT_"):
                    self.released.set_register(name, data)
        for monitor, data in offsets:
            m.write_offset(monitor, data)
            if self.released is not None:
                self.released.write_offset(monitor, data)
        if self.released is not None:
            self._compare_released(u)

        # outputs
        expected_skip = m.skip_ratio
        expected_throttle = m.throttle
        self.expected_skip[u] = expected_skip
        self.state_history[u] = [cluster.state for cluster in m.response.clusters]
        if skip != expected_skip:
            clusters = [c for c in range(CLUSTERS) if skip < 0 or skip_of(skip, c) != skip_of(expected_skip, c)]
            self.fail(f"cycle {u}: skip_ratio_o 0x{skip & 0xFFFFFFFF:08X}, expected 0x{expected_skip:08X} "
                      f"(clusters {clusters}, states {self.state_history[u]})")
        if throttle != expected_throttle:
            cores = [k for k in range(CORES) if throttle < 0 or (throttle >> 3 * k) & 7 != (expected_throttle >> 3 * k) & 7]
            self.fail(f"cycle {u}: throttle_o differs at cores {cores[:8]}, "
                      f"seen {[(throttle >> 3 * k) & 7 for k in cores[:4]]} expected {[(expected_throttle >> 3 * k) & 7 for k in cores[:4]]}")

        # register reads whose setup cycle is this one
        for name, rdata in reads:
            if name == "INT_STATUS":
                expected = self.droop_bit
                mask = DROOP_BIT
            else:
                expected = m.read(name)
                mask = 0xFFFF_FFFF
            if expected is None:
                continue
            self.reads_checked += 1
            if rdata < 0 or (rdata & mask) != (expected & mask):
                self.fail(f"cycle {u}: read {name} 0x{rdata & 0xFFFFFFFF:08X}, expected 0x{expected & mask:08X} (mask 0x{mask:X})")

        # target 1, measured on the outputs against the reference compare
        level_now = m.response.settings.level
        still_open = []
        for droop in self.open_droops:
            onset, cluster, level = droop
            if u == onset + 1:
                level = droop[2] = level_now
            if level is not None and skip >= 0 and skip_of(skip, cluster) >= level:
                self.latencies.append(u - onset)
            elif u - onset >= LATENCY_WINDOW:
                self.latencies.append(LATENCY_WINDOW)
                self.fail(f"cycle {u}: droop of cluster {cluster} in cycle {onset} has no skip ratio >= {level}")
            else:
                still_open.append(droop)
        self.open_droops = still_open
        onsets = set()
        for monitor in range(MONITORS):
            crossing = m.crossing(monitor)
            if crossing and not self.previous_crossing[monitor]:
                onsets.add(monitor // MONITORS_PER_CLUSTER)
            self.previous_crossing[monitor] = crossing
        for cluster in sorted(onsets):
            self.open_droops.append([u, cluster, None])

        self._check_hold(u, skip, throttle)
        self.cycle_hook(u, skip, throttle, hints)

        # divider timeout bit as pmc_seq keeps it, then the edge
        failed_now = list(self.div_failed)
        event = m.droop_event
        if self.released is not None:
            self.released.step(codes, failed_now, u in self.min_clears)
        m.step(codes, failed_now, u in self.min_clears, hints, self.ddt_clears.pop(u, 0))
        for seen in m.response.events:
            for name in seen:
                hit("top.droop.throttle", THROTTLE_BINS[name])
        self.min_clears.discard(u)
        self._advance_divider(u, div_req, div_ack)
        clear = self.interrupt_clears.pop(u, 0)
        self.droop_bit = ((self.droop_bit & ~clear) | (DROOP_BIT if event else 0)) & DROOP_BIT

    def _advance_divider(self, u: int, div_req: int, div_ack: int) -> None:
        clear = self.error_clears.pop(u, 0) >> DIV_ERROR_LSB
        for cluster in range(CLUSTERS):
            fire = False
            request = self.div_request[cluster]
            if request is not None:
                start, limit = request
                if div_ack >= 0 and div_ack >> cluster & 1 and start < u:
                    self.div_request[cluster] = None
                elif u == start + limit:
                    fire = True
                    self.div_request[cluster] = None
            if div_req >= 0 and div_req >> cluster & 1:
                self.div_request[cluster] = (u, max(1, self.div_timeout))
            self.div_failed[cluster] = (self.div_failed[cluster] and not clear >> cluster & 1) or fire

    def _check_hold(self, u: int, skip: int, throttle: int) -> None:
        """No skip ratio or throttle of a cluster falls after a cycle with its compare set."""
        previous = self.previous_outputs
        self.previous_outputs = (skip, throttle, list(self.model.emergency_now))
        if previous is None or skip < 0 or throttle < 0 or previous[0] < 0 or previous[1] < 0:
            return
        last_skip, last_throttle, now = previous
        for cluster in range(CLUSTERS):
            if not now[cluster]:
                continue
            self.hold_checks += 1
            before, after = cluster_throttles(last_throttle, cluster), cluster_throttles(throttle, cluster)
            if skip_of(skip, cluster) < skip_of(last_skip, cluster) or any(a < b for a, b in zip(after, before)):
                self.fail(f"cycle {u}: cluster {cluster} fell after a cycle with its compare set: skip "
                          f"{skip_of(last_skip, cluster)} to {skip_of(skip, cluster)}, throttles {before} to {after}")

    def reset_hook(self, u: int) -> None:
        """Extra checks of a derived bench in a reset cycle."""

    def cycle_hook(self, u: int, skip: int, throttle: int, hints: list[int]) -> None:
        """Extra checks of a derived bench, with the model still in cycle u."""

    def _compare_released(self, u: int) -> None:
        """The merged model with the predictor inert against the released model."""
        m, released = self.model, self.released
        if m.skip_ratio != released.skip_ratio or m.throttle != released.throttle:
            self.released_mismatches += 1
            if self.released_mismatches <= 10:
                self.fail(f"cycle {u}: model with the predictor {self.mode} gives skip 0x{m.skip_ratio:08X}, "
                          f"the released model 0x{released.skip_ratio:08X} (throttles equal: "
                          f"{m.throttle == released.throttle}, levels "
                          f"{[c.level for c in m.response.clusters]} and {[c.level for c in released.response.clusters]})")

    # ---- results ------------------------------------------------------------

    async def settle(self) -> None:
        """Wait until every sampled cycle has been checked."""
        for _ in range(LAG + 2):
            await FallingEdge(self.dut.clk_i)

    def stop(self) -> None:
        self.task.cancel()

    def finish(self) -> None:
        self.stop()
        counts = self.model.response.counts
        LOG.info("checked %d cycles, %d register reads and %d cluster cycles after a compare; model events %s",
                 self.checked, self.reads_checked, self.hold_checks, counts)
        if self.mode:
            LOG.info("predictor %s: %d cycles differ from the released model", self.mode, self.released_mismatches)
        assert self.checked > 0, "the checker saw no cycle"
        assert not self.failures, f"{self.mismatches} mismatches:\n" + "\n".join(self.failures)


# =============================================================================
# Set-up helpers
# =============================================================================


async def bring_up(dut, config: TopConfig | None = None, stimulus=None) -> tuple[TopEnv, DroopBench, int]:
    env = TopEnv(dut, config)
    bench = DroopBench(env, stimulus)
    cycle0 = await env.start()
    return env, bench, cycle0


async def edge(env: TopEnv) -> int:
    """Return just after the next rising edge with the number of the cycle it starts."""
    await RisingEdge(env.dut.clk_i)
    await Timer(1, unit="ps")
    return env.cycle


async def write(env: TopEnv, target, data: int) -> int:
    offset = target if isinstance(target, int) else model.BY_NAME[target].offset
    done = await env.apb.write(offset, data)
    assert not done.error, f"write 0x{offset:04X} ended with PSLVERR"
    return done.cycle


async def read(env: TopEnv, target) -> int:
    offset = target if isinstance(target, int) else model.BY_NAME[target].offset
    done = await env.apb.read(offset)
    assert not done.error, f"read 0x{offset:04X} ended with PSLVERR"
    return done.rdata


async def set_thresholds(env: TopEnv, thresholds: list[tuple[int, int]]) -> None:
    for cluster, (warning, emergency) in enumerate(thresholds):
        await write(env, f"CPM_THRESHOLD[{cluster}]", (emergency << 8) | warning)


async def set_droop(env: TopEnv, level=8, hold=64, release=1, dwell=16, escalate=2,
                    emergency_throttle=4, warning_throttle=2, fallback=4, throttle_step=1) -> None:
    await write(env, "DRP_LEVEL", level)
    await write(env, "DRP_HOLD", hold)
    await write(env, "DRP_RELEASE", release)
    await write(env, "DRP_DWELL", dwell)
    await write(env, "DRP_ESCALATE", escalate)
    await write(env, "DRP_THROTTLE", (warning_throttle << 4) | emergency_throttle)
    await write(env, "DRP_FALLBACK", fallback)
    await write(env, "DRP_THROTTLE_STEP", throttle_step)


async def wait_idle(env: TopEnv, bench: DroopBench, limit: int = 20_000) -> None:
    """Wait until the model has every cluster idle."""
    for _ in range(limit):
        await FallingEdge(env.dut.clk_i)
        if all(c.state == IDLE for c in bench.model.response.clusters) and not bench.open_droops:
            await bench.settle()
            return
    raise AssertionError("clusters did not return to idle")


def write_target_line(bench: DroopBench, label: str) -> None:
    worst = max(bench.latencies) if bench.latencies else None
    line = (f"target1: worst latency {worst} cycles over {len(bench.latencies)} droops ({label})"
            if worst is not None else f"target1: no droop measured ({label})")
    print(line)
    LOG.info(line)
    path = os.environ.get("PMC_TARGET1_FILE")
    if path:
        with open(path, "a") as handle:
            handle.write(line + "\n")


# =============================================================================
# Random droop storm
# =============================================================================


class Storm:
    """Random droops in any monitors and clusters, with codes placed around each raw threshold."""

    def __init__(self, generator: random.Random) -> None:
        self.random = generator
        self.base = [NOMINAL_CODE] * MONITORS
        self.emergency = [0] * CLUSTERS
        self.warning = [0] * CLUSTERS
        self.offset = [0] * MONITORS
        self.active: dict[int, int] = {}
        self.running = False
        self.burst_probability = 0.02
        self.everywhere_probability = 0.002

    def raw_threshold(self, monitor: int) -> int:
        return self.emergency[monitor // MONITORS_PER_CLUSTER] - self.offset[monitor]

    def pick_code(self, monitor: int) -> int:
        raw = self.raw_threshold(monitor)
        kind = self.random.random()
        if kind < 0.25:
            code = raw                                # exactly at the threshold
        elif kind < 0.35:
            code = raw + 1                            # one above, no crossing
        elif kind < 0.45:
            code = self.random.randrange(0, 256)
        else:
            code = raw - self.random.randrange(1, 40)
        return min(255, max(0, code))

    def __call__(self, cycle: int, codes: list[int]) -> bool:
        changed = False
        for monitor in [m for m, end in self.active.items() if end <= cycle]:
            del self.active[monitor]
            codes[monitor] = self.base[monitor]
            changed = True
        if not self.running:
            return changed
        burst = []
        if self.random.random() < self.everywhere_probability:
            burst = list(range(MONITORS))
        elif self.random.random() < self.burst_probability:
            for cluster in self.random.sample(range(CLUSTERS), self.random.choice((1, 1, 2, 3, 8))):
                first = MONITORS_PER_CLUSTER * cluster
                burst += self.random.sample(range(first, first + MONITORS_PER_CLUSTER), self.random.randint(1, 16))
        for monitor in burst:
            codes[monitor] = self.pick_code(monitor)
            self.active[monitor] = cycle + self.random.choice((1, 1, 2, 3, 5, 8, 13))
            changed = True
        return changed


async def program_storm(env: TopEnv, storm: Storm, generator: random.Random, quiet_codes: bool = True) -> None:
    """Random thresholds, offsets and droop settings; nominal codes stay clear of the thresholds."""
    for cluster in range(CLUSTERS):
        storm.emergency[cluster] = generator.randrange(40, 150)
        storm.warning[cluster] = min(255, storm.emergency[cluster] + generator.choice((-10, 0, 15, 30, 45)))
    await set_thresholds(env, list(zip(storm.warning, storm.emergency)))
    for monitor in range(MONITORS):
        offset = generator.choice((0, generator.randint(-20, 20), generator.randint(-20, 20), generator.choice((-128, 127))))
        storm.offset[monitor] = offset
        await write(env, regmap.PMC_MON_OFFSET(monitor), offset & 0xFF)
        # nominal code above the warning threshold, with saturation kept in mind
        cluster = monitor // MONITORS_PER_CLUSTER
        low = max(storm.warning[cluster], storm.emergency[cluster]) - offset + 8
        storm.base[monitor] = min(255, max(low, generator.randrange(200, 256)))
    await set_droop(env,
                    level=generator.randint(1, 15),
                    hold=generator.choice((0, 1, 2, 5, 12, 30)),
                    release=generator.choice((1, 1, 2, 3, 15, 0)),
                    dwell=generator.choice((0, 1, 2, 4, 9)),
                    escalate=generator.choice((0, 1, 2, 5, 15)),
                    emergency_throttle=generator.randint(0, 7),
                    warning_throttle=generator.randint(0, 7),
                    fallback=generator.randint(0, 15),
                    throttle_step=generator.choice((0, 1, 1, 1, 2, 3, 7)))


async def storm_apb(env: TopEnv, storm: Storm, generator: random.Random, stop: list[bool]) -> None:
    """Configuration writes and status reads while the storm runs."""
    droop_names = ("DRP_LEVEL", "DRP_HOLD", "DRP_RELEASE", "DRP_DWELL", "DRP_ESCALATE", "DRP_THROTTLE", "DRP_FALLBACK",
                   "DRP_THROTTLE_STEP")
    while not stop[0]:
        await env.cycles(generator.randint(1, 30))
        choice = generator.random()
        if choice < 0.35:
            name = generator.choice(("DRP_STATUS", "INT_STATUS", f"DRP_SKIP[{generator.randrange(CLUSTERS)}]",
                                     f"CPM_CLUSTER_MIN[{generator.randrange(CLUSTERS)}]",
                                     f"CPM_CORE_MIN[{generator.randrange(CORES)}]"))
            await read(env, name)
        elif choice < 0.45:
            await write(env, "CPM_MIN_CLEAR", 1)
        elif choice < 0.52:
            await write(env, "INT_STATUS", DROOP_BIT)
        elif choice < 0.70:
            name = generator.choice(droop_names)
            limit = {"DRP_HOLD": 40, "DRP_DWELL": 12, "DRP_THROTTLE": 0x7F, "DRP_THROTTLE_STEP": 7}.get(name, 15)
            await write(env, name, generator.randint(0, limit))
        elif choice < 0.85:
            cluster = generator.randrange(CLUSTERS)
            storm.emergency[cluster] = generator.randrange(40, 150)
            await write(env, f"CPM_THRESHOLD[{cluster}]", (storm.emergency[cluster] << 8) | storm.warning[cluster])
        else:
            monitor = generator.randrange(MONITORS)
            offset = generator.randint(-20, 20)
            storm.offset[monitor] = offset
            await write(env, regmap.PMC_MON_OFFSET(monitor), offset & 0xFF)


@cocotb.test()
async def droop_storm(dut):
    """Random droop storms with random settings; measures target 1."""
    seed = int(os.environ.get("PMC_SEED", "1"))
    generator = random.Random(seed * 7919 + 1)
    storm = Storm(random.Random(seed * 104729 + 3))
    env, bench, _ = await bring_up(dut, stimulus=storm)
    env.watchdog.kick(400_000)

    for phase in range(6):
        await program_storm(env, storm, generator)
        storm.burst_probability = (0.01, 0.03, 0.08, 0.02, 0.05, 0.15)[phase]
        storm.running = True
        stop = [False]
        apb = cocotb.start_soon(storm_apb(env, storm, generator, stop))
        await env.cycles(2500)
        stop[0] = True
        await apb
        storm.running = False
        await env.cycles(40)
        # thresholds of zero and short settings let every cluster go idle
        await set_thresholds(env, [(0, 0)] * CLUSTERS)
        await set_droop(env, level=4, hold=2, release=15, dwell=2, escalate=1)
        await wait_idle(env, bench)
        env.watchdog.kick()

    await bench.settle()
    write_target_line(bench, "make test")
    env.finish()
    bench.finish()
    worst = max(bench.latencies)
    assert len(bench.latencies) > 100, f"only {len(bench.latencies)} droops measured"
    assert worst <= TARGET_LATENCY, f"target 1 missed: worst droop latency {worst} cycles"
    counts = bench.model.response.counts
    for name in ("escalation", "step", "expiry", "rehold", "throttle_step", "warning_in_release", "idle_from_throttle",
                 "throttle_held"):
        assert counts[name] > 0, f"storm never exercised {name}: {counts}"


# =============================================================================
# Directed cases
# =============================================================================


@cocotb.test()
async def code_at_threshold(dut):
    """A code exactly at the threshold crosses it, one above does not, with offsets and saturation."""
    env, bench, _ = await bring_up(dut)
    await set_thresholds(env, [(150, 100)] * CLUSTERS)
    await set_droop(env, level=6, hold=4, release=6, dwell=2, escalate=1)
    offsets = {0: 0, 17: 10, 34: -10, 51: 127, 68: -128}
    for monitor, offset in offsets.items():
        await write(env, regmap.PMC_MON_OFFSET(monitor), offset & 0xFF)
    await env.cycles(4)

    cases = [
        (0, 100, True), (0, 101, False),           # no offset
        (17, 90, True), (17, 91, False),           # positive offset
        (34, 110, True), (34, 111, False),         # negative offset
        (51, 0, False),                            # 0 + 127 stays above 100
        (68, 228, True), (68, 229, False),         # negative offset at the top of the range
    ]
    for monitor, code, crosses in cases:
        cluster = monitor // MONITORS_PER_CLUSTER
        drive = await edge(env)
        bench.schedule(drive, {monitor: code})
        bench.schedule(drive + 1, {monitor: 255})
        await env.cycles(6)
        await bench.settle()
        seen = skip_of(bench.observed_skip[drive + 3], cluster)
        if crosses and seen < 6:
            bench.fail(f"monitor {monitor} code {code} at its threshold: skip {seen} two edges after the input flop, expected >= 6")
        if not crosses and any(skip_of(bench.observed_skip[drive + k], cluster) for k in range(1, 6)):
            bench.fail(f"monitor {monitor} code {code} above its threshold raised the skip ratio")
        await wait_idle(env, bench)

    # an emergency threshold of 255 puts cluster 7 in emergency whatever the code
    await write(env, "CPM_THRESHOLD[7]", 0xFFFF)
    await env.cycles(10)
    await bench.settle()
    if skip_of(bench.observed_skip[env.cycle - LAG - 2], 7) < 6:
        bench.fail("cluster 7 with emergency threshold 255 is not in emergency")
    await set_thresholds(env, [(0, 0)] * CLUSTERS)
    await wait_idle(env, bench)
    env.finish()
    bench.finish()


@cocotb.test()
async def emergency_at_dwell_expiry(dut):
    """Emergencies in the cycle a dwell expires: a same-cycle code blocks the step, a flag escalates."""
    env, bench, _ = await bring_up(dut)
    hold, dwell, level, escalate, step = 6, 5, 5, 3, 2
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    await set_droop(env, level=level, hold=hold, release=step, dwell=dwell, escalate=escalate)

    for cluster, late in ((2, 0), (5, -1), (6, 1)):
        monitor = MONITORS_PER_CLUSTER * cluster + 3
        first = await edge(env)
        bench.schedule(first, {monitor: 50})
        bench.schedule(first + 1, {monitor: 255})
        # input flop low in cycle first+1, flag in first+2, hold from first+3, release from first+3+hold
        expiry = first + 3 + hold + dwell - 1
        # late 0: input flop low in the expiry cycle, -1: flag high in it, 1: one cycle after it
        bench.schedule(expiry - 1 + late, {monitor: 60})
        bench.schedule(expiry + late, {monitor: 255})
        await env.cycles(expiry - first + 12)
        await bench.settle()
        states = [bench.state_history[c][cluster] for c in range(expiry - 1, expiry + 4)]
        skips = [skip_of(bench.observed_skip[c], cluster) for c in range(expiry - 1, expiry + 5)]
        LOG.info("cluster %d, case %d: states %s skips %s", cluster, late, states, skips)
        if states[0] != RELEASE:
            bench.fail(f"cluster {cluster}: model not in release before the dwell expiry ({states})")
        if late in (0, -1) and min(skips) < level:
            bench.fail(f"cluster {cluster}: skip fell below {level} around an emergency at dwell expiry: {skips}")
        if max(skips) != min(15, level + escalate):
            bench.fail(f"cluster {cluster}: escalated skip {max(skips)}, expected {min(15, level + escalate)}")
        await wait_idle(env, bench)
    env.finish()
    bench.finish()


@cocotb.test()
async def escalation_saturates(dut):
    """Repeated droops in release escalate the peak and saturate at 15."""
    env, bench, _ = await bring_up(dut)
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    await set_droop(env, level=9, hold=2, release=1, dwell=3, escalate=4)
    monitor = MONITORS_PER_CLUSTER * 4 + 9
    seen_max = 0
    for _ in range(6):
        # one droop, then another once the cluster is in release
        drive = await edge(env)
        bench.schedule(drive, {monitor: 0})
        bench.schedule(drive + 1, {monitor: 255})
        for _ in range(200):
            await FallingEdge(dut.clk_i)
            if bench.model.response.clusters[4].state == RELEASE:
                break
        await env.cycles(1)
        await bench.settle()
        seen_max = max(seen_max, max(skip_of(v, 4) for v in bench.observed_skip.values()))
    await env.cycles(10)
    await bench.settle()
    seen_max = max(seen_max, max(skip_of(v, 4) for v in bench.observed_skip.values()))
    if seen_max != 15:
        bench.fail(f"escalation reached skip {seen_max}, expected saturation at 15")
    if bench.model.response.counts["escalation"] < 3:
        bench.fail(f"only {bench.model.response.counts['escalation']} escalations")
    await wait_idle(env, bench)
    env.finish()
    bench.finish()


@cocotb.test()
async def all_clusters_at_once(dut):
    """All 128 monitors droop in one cycle; every skip ratio rises two edges later, one interrupt."""
    env, bench, _ = await bring_up(dut)
    await set_thresholds(env, [(120, 80)] * CLUSTERS)
    await set_droop(env, level=7, hold=20, release=1, dwell=4, escalate=2)
    await write(env, "INT_ENABLE", DROOP_BIT)
    drive = await edge(env)
    bench.schedule(drive, {m: 80 - (m % 5) for m in range(MONITORS)})
    bench.schedule(drive + 2, {m: 255 for m in range(MONITORS)})
    await env.cycles(8)
    await bench.settle()
    for k in range(0, 5):
        LOG.info("cycle %d: skip 0x%08X", drive + k, bench.observed_skip[drive + k] & 0xFFFFFFFF)
    if bench.observed_skip[drive + 2] != 0:
        bench.fail("skip ratio rose before the second edge after the input flop")
    if bench.observed_skip[drive + 3] != 0x7777_7777:
        bench.fail(f"skip ratios 0x{bench.observed_skip[drive + 3] & 0xFFFFFFFF:08X} two edges after the input flop, expected 0x77777777")
    status = await read(env, "INT_STATUS")
    if not status & DROOP_BIT:
        bench.fail("INT_STATUS.DROOP not set")
    if as_int(dut.irq_o) != 1:
        bench.fail("irq_o low with DROOP enabled and set")
    await wait_idle(env, bench)
    env.finish()
    bench.finish()


# =============================================================================
# Droops against the sequencer
# =============================================================================


async def commit_pstate_table(env: TopEnv, domain: int, base_vid: int, base_divider: int) -> None:
    for entry in range(regmap.NUM_PSTATES):
        vid = min(base_vid + 2 * entry, 150)
        divider = base_divider + 4 * entry
        power = 0x0200 + 0x40 * entry
        await write(env, regmap.PMC_PSTATE_W0(domain, entry), (power << 16) | (divider << 8) | vid)
        await write(env, regmap.PMC_PSTATE_W1(domain, entry), (0x4000 << 16) | 0x4000)
    await write(env, "PST_COMMIT", 1 << domain)
    for _ in range(4000):
        if not (await read(env, "PST_COMMIT")) & (1 << domain):
            break
        await env.cycles(20)
    else:
        raise AssertionError(f"P-state commit of domain {domain} never answered")
    done = await read(env, "PST_DONE")
    assert done & (1 << domain), f"P-state commit of domain {domain} not done (PST_DONE 0x{done:X})"


async def wait_for(env: TopEnv, condition, limit: int, what: str) -> int:
    for _ in range(limit):
        await RisingEdge(env.dut.clk_i)
        if condition():
            return env.cycle
    raise AssertionError(f"{what} did not happen within {limit} cycles")


async def cluster_storm(env: TopEnv, bench: DroopBench, cluster: int, cycles: int, generator: random.Random) -> None:
    """Droops in one cluster for the given cycles, driven just after rising edges."""
    first = MONITORS_PER_CLUSTER * cluster
    for _ in range(cycles):
        cycle = await edge(env)
        if generator.random() < 0.15:
            monitor = first + generator.randrange(MONITORS_PER_CLUSTER)
            bench.schedule(cycle, {monitor: generator.randrange(0, 110)})
            bench.schedule(cycle + generator.randint(1, 6), {monitor: 255})


@cocotb.test()
async def droop_during_transitions(dut):
    """Droops while a divider change and then a voltage ramp of the cluster are in flight."""
    config = TopConfig(regulator=RegulatorConfig(cycles_per_step=12, settle_cycles=8), divider_delay=150)
    env, bench, _ = await bring_up(dut, config)
    generator = random.Random(31)
    cluster = 3
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    await set_droop(env, level=6, hold=10, release=2, dwell=6, escalate=3)
    await write(env, "SEQ_DIV_TIMEOUT", 5000)
    await write(env, "SEQ_ACK_TIMEOUT", 5000)
    # entry 0 at VID 30, so the rail ramps down from the regulator's 60
    await commit_pstate_table(env, cluster, 30, 8)
    await write(env, "CTRL", regmap.PMC_CTRL_ENABLE)

    # frequency change in flight
    clock_generator = env.clock_generator
    await wait_for(env, lambda: clock_generator.pending[cluster] is not None, 20_000, "a divider request")
    divider_start = env.cycle
    storm = cocotb.start_soon(cluster_storm(env, bench, cluster, 120, generator))
    await storm
    if clock_generator.pending[cluster] is None and not any(d == cluster for _, d, _ in clock_generator.acks):
        bench.fail("divider request vanished without an acknowledge")
    await wait_for(env, lambda: any(d == cluster for _, d, _ in clock_generator.acks), 2000, "the divider acknowledge")
    LOG.info("divider request in flight from cycle %d, acknowledged in cycle %d",
             divider_start, [c for c, d, _ in clock_generator.acks if d == cluster][0])

    # voltage ramp in flight
    regulator = env.regulator
    await wait_for(env, lambda: regulator.rails[cluster].target is not None, 20_000, "a rail request")
    ramp_start = env.cycle
    storm = cocotb.start_soon(cluster_storm(env, bench, cluster, 200, generator))
    await storm
    if regulator.rails[cluster].target is None:
        bench.fail("the rail ramp ended before the droops, so they did not meet it")
    await wait_for(env, lambda: any(r == cluster for _, r, _ in regulator.acks), 20_000, "the rail acknowledge")
    LOG.info("rail request in flight from cycle %d, acknowledged", ramp_start)

    # both handshakes completed and no error was raised
    await wait_idle(env, bench)
    error = await read(env, "SEQ_ERROR")
    if error:
        bench.fail(f"SEQ_ERROR 0x{error:08X} after droops during the transition")
    state = await read(env, regmap.PMC_SEQ_STATE(cluster))
    if not state & regmap.PMC_SEQ_STATE_KNOWN:
        bench.fail(f"SEQ_STATE[{cluster}] 0x{state:08X}: operating point not known after the transition")
    env.finish()
    bench.finish()


@cocotb.test()
async def divider_failure_fallback(dut):
    """A divider timeout holds the cluster at the fallback ratio until software clears it."""
    config = TopConfig(divider_delay=4)
    env, bench, _ = await bring_up(dut, config)
    cluster = 5
    fallback = 6
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    await set_droop(env, level=3, hold=8, release=1, dwell=3, escalate=1, fallback=fallback)
    await write(env, "SEQ_DIV_TIMEOUT", 60)
    env.clock_generator.withhold.add(cluster)
    await commit_pstate_table(env, cluster, 40, 8)
    await write(env, "CTRL", regmap.PMC_CTRL_ENABLE)

    request = await wait_for(env, lambda: env.clock_generator.pending[cluster] is not None, 20_000, "a divider request")
    await env.cycles(80)
    await bench.settle()
    if skip_of(bench.observed_skip[env.cycle - LAG - 2], cluster) != fallback:
        bench.fail(f"cluster {cluster} skip {skip_of(bench.observed_skip[env.cycle - LAG - 2], cluster)} "
                   f"after the divider timeout, expected the fallback {fallback}")
    error = await read(env, "SEQ_ERROR")
    if not error >> (DIV_ERROR_LSB + cluster) & 1:
        bench.fail(f"SEQ_ERROR 0x{error:08X} lacks the divider timeout of domain {cluster}")
    LOG.info("divider request seen in cycle %d", request)

    requests = [c for c, d, _ in env.clock_generator.requests if d == cluster]
    rise = next((c for c in sorted(bench.observed_skip) if skip_of(bench.observed_skip[c], cluster) == fallback), None)
    LOG.info("divider request in cycle %s, fallback skip from cycle %s, timeout 60", requests[:2], rise)

    # a droop below the fallback level, then the clear while a monitor still crosses
    monitor = MONITORS_PER_CLUSTER * cluster
    bench.schedule(await edge(env), {monitor: 20})
    await env.cycles(30)
    env.clock_generator.withhold.discard(cluster)
    await write(env, "SEQ_ERROR", 1 << (DIV_ERROR_LSB + cluster))
    await env.cycles(10)
    bench.schedule(await edge(env), {monitor: 255})
    await wait_idle(env, bench)
    await bench.settle()
    if bench.model.response.counts["fallback"] == 0:
        bench.fail("the model never saw the fallback raise the skip ratio")
    env.finish()
    bench.finish()


# =============================================================================
# Reset
# =============================================================================


@cocotb.test()
async def reset_in_mid_droop(dut):
    """Reset during hold and release with codes still low, then droops resume."""
    seed = int(os.environ.get("PMC_SEED", "1"))
    generator = random.Random(seed + 55)
    storm = Storm(random.Random(seed + 56))
    env, bench, _ = await bring_up(dut, stimulus=storm)
    for round_number in range(4):
        await program_storm(env, storm, generator)
        storm.burst_probability = 0.1
        storm.running = True
        await env.cycles(generator.randint(30, 300))
        busy = [c.state for c in bench.model.response.clusters]
        LOG.info("reset %d with cluster states %s", round_number, busy)
        await env.clock_reset.assert_reset()
        await env.cycles(generator.randint(1, 6))
        await env.clock_reset.release_reset()
        storm.running = False
        # thresholds are back at zero, so only code 0 crosses until they are written again
        await env.cycles(50)
    await wait_idle(env, bench)
    env.finish()
    bench.finish()


@cocotb.test()
async def droop_first_cycle_after_reset(dut):
    """Codes of zero through reset and in cycle 0 cross the reset thresholds of zero."""
    env = TopEnv(dut)
    bench = DroopBench(env)
    for round_number in range(2):
        monitors = [3, 40, 77, 127] if round_number == 0 else list(range(0, MONITORS, 9))
        if round_number == 0:
            await env.clock_reset.edges(env.config.reset_cycles)
        else:
            await env.clock_reset.assert_reset()
            await env.cycles(4)
        # low codes during reset are ignored, the input flops hold 255
        for monitor in monitors:
            env.monitors.codes[monitor] = 0
        env.monitors.apply()
        cycle0 = await env.clock_reset.release_reset()
        await env.cycles(6)
        await bench.settle()
        clusters = sorted({m // MONITORS_PER_CLUSTER for m in monitors})
        seen = [bench.observed_skip[cycle0 + k] for k in range(5)]
        LOG.info("after reset %d: skip ratios from cycle 0: %s", round_number, [f"0x{v & 0xFFFFFFFF:08X}" for v in seen])
        # code in the input flop in cycle 0 is 255, the captured 0 shows in cycle 1, skip in cycle 3
        if seen[0] or seen[1] or seen[2]:
            bench.fail(f"skip ratio before cycle 3 after reset: {seen[:3]}")
        for cluster in clusters:
            if skip_of(seen[3], cluster) != 8:
                bench.fail(f"cluster {cluster}: skip {skip_of(seen[3], cluster)} in cycle 3, expected the reset level 8")
        bench.schedule(await edge(env), {m: 255 for m in range(MONITORS)})
        await wait_idle(env, bench)
    env.finish()
    bench.finish()


# =============================================================================
# Throttle release
# =============================================================================


def step_cycle(first: int, hold: int, dwell: int, step: int) -> int:
    """Cycle of release step number step (from 1) after a code at emergency driven in cycle first alone."""
    # input flop in first + 1, flag in first + 2, hold from first + 3
    return first + 3 + max(hold, 1) + step * max(dwell, 1) - 1


def output_runs(bench: DroopBench, cluster: int, core: int, start: int, end: int) -> list[tuple[int, int]]:
    """(skip ratio of the cluster, throttle of the core) of every run of equal outputs."""
    runs: list[tuple[int, int]] = []
    for cycle in range(start, end + 1):
        pair = (skip_of(bench.observed_skip[cycle], cluster), throttle_of(bench.observed_throttle[cycle], core))
        if not runs or runs[-1] != pair:
            runs.append(pair)
    return runs


def eased_throttles(emergency_throttle: int, throttle_step: int) -> list[int]:
    """Throttles of a release that eases by throttle_step, from the emergency throttle to 0."""
    values = [emergency_throttle]
    while values[-1] and throttle_step:
        values.append(max(0, values[-1] - throttle_step))
    return values


async def droop_once(env: TopEnv, bench: DroopBench, monitor: int, code: int = 40) -> int:
    """A code at emergency driven in one cycle, whose number is returned."""
    first = await edge(env)
    bench.schedule(first, {monitor: code})
    bench.schedule(first + 1, {monitor: 255})
    return first


async def wait_release(env: TopEnv, bench: DroopBench, first: int) -> None:
    """Wait until the checker has passed the droop of cycle first and every cluster is idle again."""
    await env.clock_reset.to_cycle(first + LAG + 4)
    await wait_idle(env, bench)


@cocotb.test()
async def throttle_release_steps(dut):
    """Whole releases with the throttle eased per step, from the reset values to a level of zero."""
    env, bench, _ = await bring_up(dut)
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    cases = [
        (0, {}),
        (2, dict(level=5, hold=5, dwell=3, emergency_throttle=7, throttle_step=2)),
        (3, dict(level=9, hold=1, release=2, dwell=2, emergency_throttle=7, throttle_step=3)),
        (5, dict(level=6, hold=0, dwell=0, emergency_throttle=5, throttle_step=7)),
        # the throttle outlasts the level, and a level of zero
        (6, dict(level=2, hold=3, dwell=4, emergency_throttle=7, throttle_step=1)),
        (7, dict(level=0, hold=2, dwell=5, emergency_throttle=3, throttle_step=1)),
    ]
    for cluster, changes in cases:
        settings = {**dict(level=8, hold=64, release=1, dwell=16, emergency_throttle=4, throttle_step=1), **changes}
        await set_droop(env, **settings)
        counts = dict(bench.model.response.counts)
        first = await droop_once(env, bench, MONITORS_PER_CLUSTER * cluster + 5)

        # DRP_STATUS read while the last throttle steps run
        due = step_cycle(first, settings["hold"], settings["dwell"], settings["emergency_throttle"] - 1)
        await env.clock_reset.to_cycle(max(env.cycle, due))
        await read(env, "DRP_STATUS")
        await wait_release(env, bench, first)

        core = CORES_PER_CLUSTER * cluster + 3
        runs = output_runs(bench, cluster, core, first, max(bench.observed_throttle))
        throttles = [throttle for index, (_, throttle) in enumerate(runs) if index == 0 or throttle != runs[index - 1][1]]
        expected = [0] + eased_throttles(settings["emergency_throttle"], settings["throttle_step"])
        steps = bench.model.response.counts["throttle_step"] - counts["throttle_step"]
        want_steps = -(-settings["emergency_throttle"] // settings["throttle_step"])
        LOG.info("cluster %d, settings %s: outputs %s, %d throttle steps", cluster, changes, runs, steps)
        if throttles != expected:
            bench.fail(f"cluster {cluster}: throttles {throttles} through the release, expected {expected}")
        if steps != want_steps:
            bench.fail(f"cluster {cluster}: {steps} throttle steps in the model, expected {want_steps}")
        if runs[-1] != (0, 0):
            bench.fail(f"cluster {cluster}: outputs {runs[-1]} at the end of the release")
    if bench.model.response.counts["idle_from_throttle"] < 2:
        bench.fail(f"the throttle ended only {bench.model.response.counts['idle_from_throttle']} releases")
    env.finish()
    bench.finish()


@cocotb.test()
async def emergency_at_throttle_step(dut):
    """A code at emergency in the cycle of a throttle step blocks it, and the flag that follows escalates."""
    env, bench, _ = await bring_up(dut)
    hold, dwell, level, escalate, emergency_throttle = 6, 5, 6, 3, 5
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    await set_droop(env, level=level, hold=hold, release=1, dwell=dwell, escalate=escalate,
                    emergency_throttle=emergency_throttle, throttle_step=1)

    for cluster, step, late in ((1, 1, 0), (2, 2, 0), (3, 3, -1), (4, 2, 1), (6, 4, 0), (7, 3, 0)):
        monitor = MONITORS_PER_CLUSTER * cluster + 11
        counts = dict(bench.model.response.counts)
        first = await droop_once(env, bench, monitor, 50)
        due = step_cycle(first, hold, dwell, step)
        # late 0: input flop low in the step cycle, -1: flag high in it, 1: input flop low one cycle after it
        bench.schedule(due - 1 + late, {monitor: 60})
        bench.schedule(due + late, {monitor: 255})
        await env.cycles(due - first + 12)
        await bench.settle()

        core = CORES_PER_CLUSTER * cluster
        throttles = [throttle_of(bench.observed_throttle[c], core) for c in range(due - 1, due + 5)]
        states = [bench.state_history[c][cluster] for c in range(due - 1, due + 4)]
        before = emergency_throttle - (step - 1)
        LOG.info("cluster %d, step %d, case %d: states %s throttles %s", cluster, step, late, states, throttles)
        if states[1] != RELEASE or throttles[1] != before:
            bench.fail(f"cluster {cluster}: state {states[1]} and throttle {throttles[1]} in the step cycle, "
                       f"expected release and {before}")
        if late in (0, -1) and min(throttles[1:]) < before:
            bench.fail(f"cluster {cluster}: throttle fell below {before} around an emergency at the step: {throttles}")
        if late == 1 and throttles[2] != before - 1:
            bench.fail(f"cluster {cluster}: throttle {throttles[2]} after an unblocked step, expected {before - 1}")
        if max(throttles) != emergency_throttle or HOLD not in states:
            bench.fail(f"cluster {cluster}: no escalation back to the emergency throttle: {states} {throttles}")
        blocked = bench.model.response.counts["throttle_blocked"] - counts["throttle_blocked"]
        if blocked != (1 if late == 0 else 0):
            bench.fail(f"cluster {cluster}: {blocked} blocked throttle steps in the model, case {late}")
        await wait_release(env, bench, first)
    env.finish()
    bench.finish()


@cocotb.test()
async def warning_during_throttle_release(dut):
    """Warnings while the throttle steps down keep the warned cores at the warning throttle or above."""
    env, bench, _ = await bring_up(dut)
    await set_thresholds(env, [(150, 100)] * CLUSTERS)
    hold, dwell = 4, 6
    for cluster, emergency_throttle, warning_throttle in ((2, 5, 3), (4, 2, 6), (0, 7, 7)):
        await set_droop(env, level=6, hold=hold, release=1, dwell=dwell, emergency_throttle=emergency_throttle,
                        warning_throttle=warning_throttle, throttle_step=1)
        base = MONITORS_PER_CLUSTER * cluster
        first = await droop_once(env, bench, base, 50)

        # core 1 warned from the hold to past the last throttle step, core 2 around every other step,
        # core 3 for one cycle at the second step
        start, end = first + 4, step_cycle(first, hold, dwell, emergency_throttle + 1)
        bench.schedule(start, {base + 2: 120})
        bench.schedule(end, {base + 2: 255})
        for step in range(1, emergency_throttle + 2, 2):
            due = step_cycle(first, hold, dwell, step)
            bench.schedule(due - 3, {base + 5: 130})
            bench.schedule(due + 1, {base + 5: 255})
        due = step_cycle(first, hold, dwell, 2)
        bench.schedule(due - 1, {base + 7: 140})
        bench.schedule(due, {base + 7: 255})
        await wait_release(env, bench, end)

        # the flag of monitor 2 is high from start + 2 to end + 1, so the outputs from start + 3 to end + 2
        core = CORES_PER_CLUSTER * cluster + 1
        seen = [throttle_of(bench.observed_throttle[c], core) for c in range(start + 3, end + 3)]
        LOG.info("cluster %d, throttles %d and %d: warned core %s", cluster, emergency_throttle, warning_throttle, seen)
        if min(seen) < warning_throttle:
            bench.fail(f"cluster {cluster}: warned core {core} at {min(seen)}, below the warning throttle "
                       f"{warning_throttle}: {seen}")
        if warning_throttle > emergency_throttle and max(seen) != warning_throttle:
            bench.fail(f"cluster {cluster}: warned core {core} never at the warning throttle in hold: {seen}")
    if bench.model.response.counts["warning_in_release"] == 0:
        bench.fail("no warning met the throttle steps")
    env.finish()
    bench.finish()


@cocotb.test()
async def write_during_release(dut):
    """DRP_THROTTLE_STEP, DRP_DWELL and DRP_THROTTLE written at every phase of a dwell, and under the compare."""
    env, bench, _ = await bring_up(dut)
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    hold, dwell = 3, 6
    writes = [("DRP_THROTTLE_STEP", 3), ("DRP_THROTTLE_STEP", 0), ("DRP_DWELL", 2), ("DRP_DWELL", 11),
              ("DRP_THROTTLE_STEP", 2), ("DRP_THROTTLE", 0x22)]
    landed: dict[str, set[int]] = defaultdict(set)
    for round_number, (name, value) in enumerate(writes * (dwell + 1)):
        delay = round_number // len(writes)
        cluster = round_number % CLUSTERS
        await set_droop(env, level=5, hold=hold, dwell=dwell, emergency_throttle=6, throttle_step=1)
        first = await droop_once(env, bench, MONITORS_PER_CLUSTER * cluster + 1)
        # a second cluster three cycles behind, so the write meets it in another phase
        bench.schedule(first + 3, {MONITORS_PER_CLUSTER * ((cluster + 3) % CLUSTERS) + 9: 30})
        bench.schedule(first + 4, {MONITORS_PER_CLUSTER * ((cluster + 3) % CLUSTERS) + 9: 255})

        # the write is seen from the cycle after it completes, swept over the dwell of the second step
        due = step_cycle(first, hold, dwell, 2)
        await env.clock_reset.to_cycle(due - dwell + delay - 2)
        seen_from = await write(env, name, value) + 1
        landed[name].add(seen_from - due)
        await wait_release(env, bench, first)
    LOG.info("writes seen at these cycles from the second step: %s", {k: sorted(v) for k, v in landed.items()})

    # lower settings written while a monitor stays at emergency: the throttles hold until the compare clears
    await set_droop(env, level=5, hold=2, dwell=4, emergency_throttle=6, warning_throttle=0, throttle_step=1)
    monitor = MONITORS_PER_CLUSTER * 5 + 14
    first = await droop_once(env, bench, monitor)
    due = step_cycle(first, 2, 4, 2)
    await env.clock_reset.to_cycle(due - 5)
    bench.schedule(await edge(env), {monitor: 20})
    await env.cycles(3)
    held = bench.model.response.counts["throttle_held"]
    await write(env, "DRP_THROTTLE", 0x01)
    await write(env, "DRP_THROTTLE_STEP", 7)
    await env.cycles(5)
    bench.schedule(await edge(env), {monitor: 255})
    await wait_idle(env, bench)
    if bench.model.response.counts["throttle_held"] == held:
        bench.fail("the lower throttle written under the compare was never held in the model")
    if bench.model.response.counts["throttle_step"] == 0:
        bench.fail("no throttle step taken")
    env.finish()
    bench.finish()


async def access_in_cycle_zero(env: TopEnv, name: str, write_data: int | None):
    """An APB access set up in cycle 0 after the reset release; returns its completion."""
    dut = env.dut
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = int(write_data is not None)
    dut.paddr_i.value = model.BY_NAME[name].offset
    dut.pwdata_i.value = write_data or 0
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    for _ in range(apb_timing.TABLE_WAIT_MAX + 2):
        await FallingEdge(dut.clk_i)
        if as_int(dut.pready_o) == 1:
            break
    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ps")
    # the host drives no PWRITE of its own for a read, so every pin goes back to idle
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    dut.pwdata_i.value = 0
    dut.pstrb_i.value = 0
    await env.cycles(2)
    return env.apb.history[-1]


@cocotb.test()
async def reset_in_mid_release(dut):
    """Reset while the throttles step down, an access set up in cycle 0, then a release from the reset values."""
    env, bench, _ = await bring_up(dut)
    registers = model.RegisterModel()
    hold, dwell = 2, 6
    rounds = [(1, "DRP_THROTTLE_STEP", None), (2, "DRP_THROTTLE_STEP", 3), (0, "DRP_STATUS", None)]
    for round_number, (throttle_step, name, write_data) in enumerate(rounds):
        await set_thresholds(env, [(0, 100)] * CLUSTERS)
        await set_droop(env, level=7, hold=hold, dwell=dwell, emergency_throttle=6, throttle_step=throttle_step)
        first = await edge(env)
        for cluster in range(CLUSTERS):
            monitor = MONITORS_PER_CLUSTER * cluster + 3
            bench.schedule(first + 2 * cluster, {monitor: 30})
            bench.schedule(first + 2 * cluster + 1, {monitor: 255})
        await env.clock_reset.to_cycle(step_cycle(first, hold, dwell, 2 + round_number) + 1)
        await bench.settle()
        eased = [cluster.eased for cluster in bench.model.response.clusters]
        states = [cluster.state for cluster in bench.model.response.clusters]
        if not any(state == RELEASE and (0 < count < 6 or not throttle_step) for state, count in zip(states, eased)):
            bench.fail(f"round {round_number}: no cluster in mid-release before the reset: states {states}, "
                       f"eased {eased}")
        await env.clock_reset.assert_reset()
        await env.cycles(2 + round_number)
        # the bus is held so that no other access, such as the predictor enables, starts first
        async with env.apb.reserved():
            cycle0 = await env.clock_reset.release_reset()
            done = await access_in_cycle_zero(env, name, write_data)
        await bench.settle()

        completion = apb_timing.completion(cycle0, done.address, done.write, error=False)
        if not completion.allows(done.cycle) or done.error:
            bench.fail(f"round {round_number}: {name} access set up in cycle 0 completed in cycle "
                       f"{done.cycle - cycle0}, error {done.error}, expected cycle "
                       f"{completion.shifted(-cycle0)} without error")
        if write_data is None and name.startswith("DRP_THROTTLE_STEP"):
            registers.reset()
            expected = registers.read(done.address).data
            if done.rdata != expected:
                bench.fail(f"round {round_number}: {name} reads 0x{done.rdata:X} in cycle {done.cycle - cycle0}, "
                           f"expected 0x{expected:X}")
        if write_data is not None:
            await bench.settle()
            value = await read(env, name)
            if value != write_data:
                bench.fail(f"round {round_number}: {name} written in cycle 0 reads 0x{value:X}")
        LOG.info("round %d: reset with states %s and eased counts %s, %s completed in cycle %d",
                 round_number, states, eased, name, done.cycle - cycle0)

        # a droop after reset, at the reset threshold of zero
        first = await droop_once(env, bench, MONITORS_PER_CLUSTER * (round_number + 2), 0)
        await wait_release(env, bench, first)
    if bench.model.response.counts["throttle_step"] == 0:
        bench.fail("no throttle step taken")
    env.finish()
    bench.finish()


@cocotb.test()
async def throttle_step_zero_old_release(dut):
    """DRP_THROTTLE_STEP 0 keeps the emergency throttle until the last skip step, as releases 1.0 and 1.1 did."""
    env, bench, _ = await bring_up(dut)
    await set_thresholds(env, [(0, 100)] * CLUSTERS)
    outputs: dict[tuple[int, int], list[tuple[int, int]]] = {}
    cases = ((1, 8, 4), (5, 3, 7), (6, 0, 5), (4, 2, 0))
    for throttle_step in (0, 1):
        for cluster, level, emergency_throttle in cases:
            await set_droop(env, level=level, hold=4, release=1, dwell=5, emergency_throttle=emergency_throttle,
                            throttle_step=throttle_step)
            first = await droop_once(env, bench, MONITORS_PER_CLUSTER * cluster + 8)
            await wait_release(env, bench, first)
            runs = output_runs(bench, cluster, CORES_PER_CLUSTER * cluster + 4, first, max(bench.observed_throttle))
            outputs[(throttle_step, cluster)] = runs
            LOG.info("step %d, cluster %d: outputs %s", throttle_step, cluster, runs)
            if throttle_step:
                continue
            # the emergency throttle in hold and at every skip level, then both to zero together
            expected = [(0, 0)] + [(skip, emergency_throttle) for skip in range(level, 0, -1)] + [(0, 0)]
            if level == 0:
                expected = [(0, 0), (0, emergency_throttle), (0, 0)]
            expected = [pair for index, pair in enumerate(expected) if index == 0 or pair != expected[index - 1]]
            if runs != expected:
                bench.fail(f"cluster {cluster}: outputs {runs} with DRP_THROTTLE_STEP 0, expected the old release "
                           f"{expected}")
    for cluster, level, emergency_throttle in cases:
        same = outputs[(0, cluster)] == outputs[(1, cluster)]
        if same != (emergency_throttle == 0):
            bench.fail(f"cluster {cluster}: DRP_THROTTLE_STEP 0 and 1 give {'the same' if same else 'different'} "
                       f"outputs with an emergency throttle of {emergency_throttle}")
    env.finish()
    bench.finish()
