# =============================================================================
# top_ldo_loop_tests.py : per-core LDO plant closed through pmc_top
# =============================================================================

from __future__ import annotations

import logging
import math
import os
import sys
from collections import defaultdict
from pathlib import Path

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402
from env import RegulatorConfig, TopConfig, TopEnv, as_int  # noqa: E402
from env import ldo_plant as plant_ldo  # noqa: E402
from env.ldo_plant import LEGS, LdoPlant, comparator_code, count_step, settle, step_undershoot_bound, vid_volts  # noqa: E402
from env.margin import (CORES_PER_CLUSTER, GUARD_STEPS, LOWER_TARGET, UPPER_TARGET,  # noqa: E402
                        MarginModel, MarginSettings, RailPlant, core_spread_steps, let_through)
from pmc_model import ldo as ldo_model  # noqa: E402
from pmc_model import vtr  # noqa: E402
from pmc_model.charge import charged_code  # noqa: E402
from pmc_model.droop import CLUSTERS  # noqa: E402
from top_droop_tests import read, write  # noqa: E402
from pmc_model.estimator import CoreSample, cluster_dynamic, domain_result, reciprocal  # noqa: E402
from top_vtr_tests import (COEFFICIENT, DELTA, ENTRY, INTERVAL, TABLES, VtrBench, enable_trim,  # noqa: E402
                           expected_power, feed_records, figure_line, prepare, read_power, read_trims, run_windows)

LOG = logging.getLogger("cocotb.top_ldo_loop")
LOG.setLevel(logging.INFO)

CORES = 64
MASK32 = 0xFFFF_FFFF

# ---- LDO registers -------------------------------------------------------------------
# offsets of the register specification, checked against the header where it has them

LDO_OFFSETS = {
    "LOWERED":   (0xD40, 4),
    "RAISED":    (0xD60, 4),
    "BACKOFFS":  (0xD80, 4),
    "TRANSFERS": (0xDA0, 4),
    "DROPOUT":   (0xDC0, 4),
    "BOOSTS":    (0xDE0, 4),
    "CORE":      (0xE00, 4),
    "CTRL":      (0xF00, 4),
    "LIMIT":     (0xF20, 4),
    "TARGET":    (0xF40, 4),
    "LOOP":      (0xF60, 4),
    "FAULT":     (0xF80, 4),
    "CLEAR":     (0xFA0, 0),
    "BOOST":     (0xFC0, 4),
}

LDO_COUNTS = ("LOWERED", "RAISED", "BACKOFFS", "TRANSFERS", "DROPOUT", "BOOSTS")

MODE_BYPASS, MODE_REGULATE, MODE_RAMP = 0, 1, 2
MODE_NAMES = {0: "bypass", 1: "regulate", 2: "ramp"}

# reset loop settings, the ones the bench regulator is tuned for
COARSE   = plant_ldo.COARSE
RAMP     = plant_ldo.RAMP
FLOOR    = plant_ldo.FLOOR
LDO_HOLDOFF = 4

# ldo_status_t as the design package lays it out, from the least significant bit
CORE_STATUS_W   = 4 + 8 + 2 + 1
STATUS_COUNTS_W = len(LDO_COUNTS) * CLUSTERS * 32
STATUS_W        = CORES * CORE_STATUS_W + STATUS_COUNTS_W + 1

WINDOW = 1
IDLE_LIMIT = 7


def ldo_offset(name: str, index: int = 0) -> int:
    base, stride = LDO_OFFSETS[name]
    offset = base + stride * index
    header = getattr(regmap, f"PMC_LDO_{name}", None)
    if header is not None:
        value = header(index) if callable(header) else header
        if value != offset:
            raise AssertionError(f"pmc_regs.h gives LDO_{name}[{index}] at 0x{value:03X}, the specification "
                                 f"at 0x{offset:03X}")
    return offset


def loop_word(coarse: int = COARSE, ramp: int = RAMP, floor: int = FLOOR, holdoff: int = LDO_HOLDOFF) -> int:
    return coarse | ramp << 8 | floor << 16 | holdoff << 24


def decode_core(word: int) -> dict[str, int]:
    return {"u": word & 0xF, "count": (word >> 8) & 0xFF, "mode": (word >> 16) & 0x3, "fault": (word >> 24) & 1}


async def ldo_write(env: TopEnv, name: str, index: int, data: int) -> int:
    return await write(env, ldo_offset(name, index), data)


async def ldo_read(env: TopEnv, name: str, index: int = 0) -> int:
    return await read(env, ldo_offset(name, index))


# =============================================================================
# Probes of pmc_ldo's ports and pmc_vtr's transfer input
# =============================================================================


def find_unit(dut, word: str, ports: tuple[str, ...], variable: str):
    override = os.environ.get(variable)
    if override:
        handle = dut
        for part in override.split("."):
            handle = getattr(handle, part)
        return handle
    found = [child for child in dut
             if isinstance(child, HierarchyObject) and not isinstance(child, HierarchyArrayObject)
             and word in child._name and all(hasattr(child, port) for port in ports)]
    if len(found) != 1:
        raise AssertionError(f"{word} unit not found uniquely below pmc_top ({[c._name for c in found]}); "
                             f"set {variable}")
    return found[0]


class LdoSample:
    """pmc_ldo's outputs and the sequencer's R_low in one cycle, at its falling edge."""

    __slots__ = ("valid", "legs", "vref", "legs_port", "vref_port", "u", "count", "mode", "fault", "counts",
                 "transfer_ok", "bypass", "vtr_transfer_ok", "vid_low", "fault_event")

    def __init__(self, dut, unit, vtr_unit, vid_low: list[int]) -> None:
        words = {name: as_int(getattr(unit, name)) for name in ("legs_o", "vref_o", "status_o", "transfer_ok_o",
                                                                 "bypass_o")}
        ports = {"legs": as_int(dut.ldo_legs_o), "vref": as_int(dut.ldo_vref_o)}
        self.vtr_transfer_ok = as_int(vtr_unit.transfer_ok_i)
        self.valid = all(value >= 0 for value in (*words.values(), *ports.values(), self.vtr_transfer_ok))
        legs, vref, status = (max(words[n], 0) for n in ("legs_o", "vref_o", "status_o"))
        self.legs = [(legs >> (8 * k)) & 0xFF for k in range(CORES)]
        self.vref = [(vref >> (8 * k)) & 0xFF for k in range(CORES)]
        self.legs_port = [(max(ports["legs"], 0) >> (8 * k)) & 0xFF for k in range(CORES)]
        self.vref_port = [(max(ports["vref"], 0) >> (8 * k)) & 0xFF for k in range(CORES)]
        self.fault_event = status & 1
        self.counts = {}
        for index, name in enumerate(reversed(LDO_COUNTS)):
            base = 1 + index * CLUSTERS * 32
            self.counts[name] = [(status >> (base + 32 * c)) & MASK32 for c in range(CLUSTERS)]
        first = 1 + STATUS_COUNTS_W
        fields = [(status >> (first + CORE_STATUS_W * k)) & ((1 << CORE_STATUS_W) - 1) for k in range(CORES)]
        self.fault = [f & 1 for f in fields]
        self.mode = [(f >> 1) & 3 for f in fields]
        self.count = [(f >> 3) & 0xFF for f in fields]
        self.u = [(f >> 11) & 0xF for f in fields]
        self.transfer_ok = max(words["transfer_ok_o"], 0)
        self.bypass = max(words["bypass_o"], 0)
        self.vtr_transfer_ok = max(self.vtr_transfer_ok, 0)
        self.vid_low = vid_low


class Recorder:
    """Per-core figures over a span of cycles, taken from the plant as the stimulus steps it."""

    def __init__(self, cores, trace: bool = False) -> None:
        self.cores = list(cores)
        self.cycles = 0
        self.first: int | None = None
        self.in_band = {k: 0 for k in self.cores}
        self.lowest = {k: math.inf for k in self.cores}
        self.highest = {k: -math.inf for k in self.cores}
        self.below_reference = {k: -math.inf for k in self.cores}
        self.lowest_rail = {k // CORES_PER_CLUSTER: math.inf for k in self.cores}
        self.rows: list[tuple] | None = [] if trace else None

    def add(self, t, codes, supplies, lowest, rail_v, legs, vrefs, slots) -> None:
        if self.first is None:
            self.first = t
        self.cycles += 1
        for k in self.cores:
            self.in_band[k] += int(codes[k] == plant_ldo.IN_BAND)
            self.lowest[k] = min(self.lowest[k], lowest[k])
            self.highest[k] = max(self.highest[k], supplies[k])
            self.below_reference[k] = max(self.below_reference[k], vid_volts(vrefs[k]) - lowest[k])
            if self.rows is not None:
                self.rows.append((t, k, supplies[k], lowest[k], legs[k], vrefs[k], codes[k], slots[k],
                                  rail_v[k // CORES_PER_CLUSTER]))
        for c in self.lowest_rail:
            self.lowest_rail[c] = min(self.lowest_rail[c], rail_v[c])


class TransferDecisionModel(vtr.TrimDecisionModel):
    """pmc_vtr's decisions with the transfer rule, on the transfer_ok_i of the cycle.

    The rule sits after TrimRaise and before the memory step, so it can only
    turn a TrimKeep or a memory step at a window end into a transfer.
    """

    def __init__(self) -> None:
        self.transfer_ok = [False] * CLUSTERS
        super().__init__()

    def evaluate(self, strobe, cluster_min, warning, emergency, droop_busy, seq):
        result = super().evaluate(strobe, cluster_min, warning, emergency, droop_busy, seq)
        for c, decision in enumerate(result):
            state, settings = self.clusters[c], self.settings[c]
            if not decision.window_end or decision.command not in (vtr.KEEP, vtr.LOWER):
                continue
            if decision.command == vtr.LOWER and decision.reason != "memory_step":
                continue
            if (self.transfer_ok[c] and decision.minimum >= state.lower and seq[c].trim < settings.limit
                    and state.holdoff == 0):
                result[c] = vtr.Decision(vtr.LOWER, "transfer", window_end=True, minimum=decision.minimum,
                                         restart=True, count="lowered")
        self.pending = result
        return result


# =============================================================================
# Bench: trimming checks, the rail and LDO plants, and the LDO port rules
# =============================================================================


class LdoBench(VtrBench):
    """Every core fed through its LDO plant, each core's monitors on its own supply.

    In every cycle the plant takes ldo_legs_o and ldo_vref_o, steps every
    core supply on its cluster rail (the regulator's VID less the rail
    plant's droop and any injected droop), drives ldo_cmp_i for the edge
    that ends the cycle and drives the monitor codes from each core's
    supply. The checker adds to the trimming bench the rules of pmc_ldo that
    its ports show: counts against the comparator codes driven two edges
    before, the emergency to 255, bypass at 255, the floor, the ramp, the
    reference against R_low and u, and the transfer flag against u.
    """

    def __init__(self, env: TopEnv, margin: MarginModel, rails: RailPlant, plant: LdoPlant) -> None:
        self.ldo = plant
        self.rails = rails
        self.rail_droop_mv = [0.0] * CLUSTERS
        self.injected = None
        self.enabled = [False] * CLUSTERS
        self.limits = [0] * CLUSTERS
        self.masks = [0xFF] * CLUSTERS
        self.driven: dict[int, list[int]] = {}
        self.recorder: Recorder | None = None
        self.ldo_samples: dict[int, LdoSample] = {}
        self.ldo_previous: tuple[int, LdoSample] | None = None
        self.ldo_checks = 0
        self.ldo_mismatches = 0
        self.ldo_events: dict[str, int] = defaultdict(int)
        self.charge_cluster: int | None = None
        self.charges: dict[int, list[int]] = {}
        self.started = False
        super().__init__(env, margin, None)
        self.trim = TransferDecisionModel()
        self.ldo_unit = find_unit(env.dut, "ldo", ("legs_o", "vref_o", "status_o", "transfer_ok_o"), "PMC_LDO_UNIT")
        width = len(self.ldo_unit.status_o)
        if width != STATUS_W:
            raise AssertionError(f"status_o of pmc_ldo is {width} bits, ldo_status_t of the package gives {STATUS_W}")

    # ---- stimulus -----------------------------------------------------------

    def _drive_codes(self, t: int, codes: list[int]) -> bool:
        env = self.env
        dut = env.dut
        legs_word, vref_word = as_int(dut.ldo_legs_o), as_int(dut.ldo_vref_o)
        legs = [(legs_word >> (8 * k)) & 0xFF for k in range(CORES)] if legs_word >= 0 else [LEGS] * CORES
        vrefs = [(vref_word >> (8 * k)) & 0xFF for k in range(CORES)] if vref_word >= 0 else [0] * CORES
        if legs_word < 0 and self.started:
            self.fail(f"cycle {t}: ldo_legs_o unknown")
        rails = env.regulator.rails
        dividers = [env.clock_generator.applied[c] for c in range(CLUSTERS)]
        if self.temperature_hook is not None:
            self.temperature_hook(t, self.margin)

        skip = max(as_int(dut.skip_ratio_o), 0)
        throttle = max(as_int(dut.throttle_o), 0)
        wanted = self.hint_history[0]
        slots = [let_through(wanted[k], (throttle >> (3 * k)) & 7, (skip >> (4 * (k // CORES_PER_CLUSTER))) & 0xF)
                 for k in range(CORES)]
        rail_v = [vid_volts(rails[c].vid) - self.rail_droop_mv[c] / 1000.0
                  - (self.injected(t, c) if self.injected is not None else 0.0) for c in range(CLUSTERS)]
        if not self.started:
            self.ldo.start(rail_v, slots, dividers)
            self.started = True
        cmp_codes = self.ldo.step(rail_v, legs, vrefs, slots, dividers)
        comparators = getattr(env, "ldo", None)
        if comparators is not None:
            comparators.codes = list(cmp_codes)
            comparators.apply()
        else:
            dut.ldo_cmp_i.value = self.ldo.packed_codes()
        for c in range(CLUSTERS):
            self.rail_droop_mv[c] = self.rails.step(c, self.ldo.cluster_amps[c])
        if env.hints is not None:
            self.hint_history.append(list(env.hints.hints))

        self.margin.drive_cores(t, codes, [self.ldo.supply_vid(k) for k in range(CORES)], dividers)
        for monitor, code in self.forced.items():
            codes[monitor] = code
        self.driven[t] = list(cmp_codes)
        self.driven.pop(t - 64, None)
        if self.recorder is not None:
            self.recorder.add(t, cmp_codes, self.ldo.supply_v, self.ldo.lowest_v, rail_v, legs, vrefs, slots)
        return True

    # ---- port side ----------------------------------------------------------

    def _collect_apb(self) -> None:
        super()._collect_apb()
        t = self.env.cycle
        sample = self.vtr_samples.get(t)
        vid_low = sample.vid_low if sample is not None else [0] * CLUSTERS
        self.ldo_samples[t] = LdoSample(self.env.dut, self.ldo_unit, self.probe.unit, vid_low)

    # ---- model side ---------------------------------------------------------

    def reset_hook(self, u: int) -> None:
        super().reset_hook(u)
        self.ldo_samples.pop(u, None)
        self.ldo_previous = None

    def cycle_hook(self, u: int, skip: int, throttle: int, hints: list[int]) -> None:
        sample = self.ldo_samples.pop(u, None)
        if sample is None:
            self.fail(f"cycle {u}: no sample of pmc_ldo")
        else:
            self.trim.transfer_ok = [bool(sample.vtr_transfer_ok >> c & 1) for c in range(CLUSTERS)]
            self._check_ldo(u, sample)
            if self.charge_cluster is not None:
                self._record_charges(u, sample)
        super().cycle_hook(u, skip, throttle, hints)

    def _record_charges(self, u: int, now: LdoSample) -> None:
        """Charge that the cores of one cluster form in cycle u, with the boost at reset."""
        codes = self.driven.get(u - 1)
        if codes is None:
            self.fail(f"cycle {u}: no comparator code for the charge")
            return
        c = self.charge_cluster
        charges = []
        for k in range(CORES_PER_CLUSTER * c, CORES_PER_CLUSTER * (c + 1)):
            view = ldo_model.ChargeView(mode=now.mode[k], count=now.count[k], floor=FLOOR, cmp=codes[k],
                                        thermo=codes[k] in ldo_model.THERMOMETER, vref=now.vref[k],
                                        rail=now.vid_low[c], rlow=now.vid_low[c], boost=False, hold=0, held=False,
                                        dropout=ldo_model.in_dropout(now.mode[k], now.count[k], codes[k]))
            charges.append(charged_code(view))
        self.charges[u] = charges

    def _ldo_fail(self, text: str) -> None:
        self.ldo_mismatches += 1
        if self.ldo_mismatches <= 30:
            self.fail(text)

    def _check_ldo(self, u: int, now: LdoSample) -> None:
        """Rules of pmc_ldo seen at its ports, from cycle u-1 to cycle u."""
        emergency_now = self.model.monitor.emergency_now_flags
        core_x = [bool(emergency_now[2 * k] or emergency_now[2 * k + 1]) for k in range(CORES)]
        if not now.valid:
            self._ldo_fail(f"cycle {u}: pmc_ldo outputs or pmc_vtr transfer_ok_i unknown")
        if now.legs_port != now.legs or now.vref_port != now.vref:
            self._ldo_fail(f"cycle {u}: ldo_legs_o or ldo_vref_o differ from pmc_ldo's legs_o and vref_o")
        if now.vtr_transfer_ok != now.transfer_ok:
            self._ldo_fail(f"cycle {u}: pmc_vtr transfer_ok_i {now.vtr_transfer_ok:02X}, pmc_ldo transfer_ok_o "
                           f"{now.transfer_ok:02X}")
        for k in range(CORES):
            c = k // CORES_PER_CLUSTER
            self.ldo_checks += 1
            if now.legs[k] != now.count[k]:
                self._ldo_fail(f"cycle {u}: core {k} legs_o {now.legs[k]}, status count {now.count[k]}")
            if now.mode[k] == MODE_BYPASS and now.count[k] != LEGS:
                self._ldo_fail(f"cycle {u}: core {k} in bypass with count {now.count[k]}")
            if now.mode[k] == MODE_REGULATE and (now.u[k] < 1 or now.count[k] < FLOOR):
                self._ldo_fail(f"cycle {u}: core {k} regulates with u {now.u[k]} and count {now.count[k]}")
            if now.mode[k] not in MODE_NAMES:
                self._ldo_fail(f"cycle {u}: core {k} mode {now.mode[k]}")
            if now.u[k] > self.limits[c]:
                self._ldo_fail(f"cycle {u}: core {k} u {now.u[k]} above LIMIT {self.limits[c]}")
            if not self.enabled[c] and (now.u[k] or now.count[k] != LEGS):
                self._ldo_fail(f"cycle {u}: core {k} of a disabled cluster has u {now.u[k]} count {now.count[k]}")
            if now.mode[k] == MODE_REGULATE and now.count[k] == LEGS and self.driven.get(u - 1, [3] * CORES)[k] in (0, 1):
                self.ldo_events["dropout_cycles"] += 1
        for c in range(CLUSTERS):
            cores = range(CORES_PER_CLUSTER * c, CORES_PER_CLUSTER * (c + 1))
            if bool(now.bypass >> c & 1) != all(now.mode[k] == MODE_BYPASS for k in cores):
                self._ldo_fail(f"cycle {u}: cluster {c} bypass_o {now.bypass >> c & 1}, modes "
                               f"{[now.mode[k] for k in cores]}")
            if now.transfer_ok >> c & 1:
                self.ldo_events["transfer_ok_cycles"] += 1
                if not self.enabled[c] or any(now.u[k] < 1 for k in cores):
                    self._ldo_fail(f"cycle {u}: cluster {c} transfer_ok_o with u {[now.u[k] for k in cores]}")

        if self.ldo_previous is not None and self.ldo_previous[0] == u - 1:
            before = self.ldo_previous[1]
            x_before = self.ldo_previous[2]
            flop = self.driven.get(u - 2)
            for k in range(CORES):
                c = k // CORES_PER_CLUSTER
                count, mode = now.count[k], now.mode[k]
                expected_vref = max(0, before.vid_low[c] - now.u[k])
                if now.vref[k] != expected_vref:
                    self._ldo_fail(f"cycle {u}: core {k} vref {now.vref[k]}, expected max(0, R_low {before.vid_low[c]} "
                                   f"- u {now.u[k]}) = {expected_vref}")
                if before.vid_low[c] > 0 and now.vid_low[c] < before.vid_low[c] and before.u[k] >= 1:
                    self.ldo_events["rail_falls_seen"] += 1
                if x_before[k]:
                    self.ldo_events["emergency_to_255"] += 1
                    if count != LEGS or mode != MODE_BYPASS:
                        self._ldo_fail(f"cycle {u}: core {k} emergency in cycle {u - 1}, count {count} mode "
                                       f"{MODE_NAMES.get(mode, mode)}")
                    continue
                if before.mode[k] == MODE_REGULATE and mode == MODE_REGULATE and flop is not None:
                    expected = min(LEGS, max(FLOOR, before.count[k] + count_step(flop[k], COARSE)))
                    self.ldo_events["regulate_steps"] += 1
                    if count != expected:
                        self._ldo_fail(f"cycle {u}: core {k} count {before.count[k]} to {count} on code "
                                       f"{flop[k]:04b} (driven in cycle {u - 2}), expected {expected}")
                elif before.mode[k] in (MODE_REGULATE, MODE_RAMP) and mode != MODE_REGULATE:
                    self.ldo_events["ramp_steps"] += 1
                    expected = min(LEGS, before.count[k] + RAMP)
                    wanted_mode = MODE_BYPASS if expected == LEGS else MODE_RAMP
                    if count != expected or mode != wanted_mode:
                        self._ldo_fail(f"cycle {u}: core {k} leaves regulation from count {before.count[k]} to "
                                       f"{count} in mode {MODE_NAMES.get(mode, mode)}, expected {expected} in "
                                       f"{MODE_NAMES[wanted_mode]}")
                elif before.mode[k] == MODE_BYPASS and mode not in (MODE_BYPASS, MODE_REGULATE):
                    self._ldo_fail(f"cycle {u}: core {k} from bypass to {MODE_NAMES.get(mode, mode)}")
                elif before.mode[k] == MODE_BYPASS and mode == MODE_REGULATE and count != LEGS:
                    self._ldo_fail(f"cycle {u}: core {k} enters regulation at count {count}")
                elif before.mode[k] == MODE_RAMP and mode == MODE_REGULATE:
                    self._ldo_fail(f"cycle {u}: core {k} from ramp back to regulation")
        self.ldo_previous = (u, now, core_x)

    def finish(self) -> None:
        LOG.info("LDO checks: %d core cycles, %d mismatches, events %s", self.ldo_checks, self.ldo_mismatches,
                 dict(self.ldo_events))
        super().finish()


# =============================================================================
# Set-up helpers
# =============================================================================


def reference_points() -> tuple[list[float], list[int]]:
    return ([vid_volts(TABLES[c][ENTRY].vid) for c in range(CLUSTERS)],
            [TABLES[c][ENTRY].divider for c in range(CLUSTERS)])


# Cores of a cluster are ranked 3/4 of a step apart, so that the deepest core at
# idle stays within the seven steps that an idle core can regulate above FLOOR.
RANK_STEP = 0.75


async def bring_up(dut, guard: int = GUARD_STEPS) -> tuple[TopEnv, LdoBench]:
    config = TopConfig(regulator=RegulatorConfig(cycles_per_step=1, settle_cycles=4), watchdog_cycles=400_000)
    env = TopEnv(dut, config)
    settings = MarginSettings(guard=guard, core_spread=core_spread_steps(RANK_STEP))
    margin = MarginModel(TABLES, settings, config.seed)
    volts, dividers = reference_points()
    bench = LdoBench(env, margin, RailPlant(), LdoPlant(volts, dividers))
    await env.start()
    return env, bench


async def enable_ldo(env: TopEnv, bench: LdoBench, clusters, limit: int, lower: int = LOWER_TARGET,
                     upper: int = UPPER_TARGET, mask: int = 0xFF, loop: int | None = None) -> int:
    for c in clusters:
        await ldo_write(env, "LIMIT", c, limit)
        await ldo_write(env, "TARGET", c, lower | upper << 8)
        await ldo_write(env, "LOOP", c, loop_word() if loop is None else loop)
        bench.limits[c] = limit
        bench.masks[c] = mask
    cycle = env.cycle
    for c in clusters:
        bench.enabled[c] = True
        await ldo_write(env, "CTRL", c, 1 | mask << 8)
    return cycle


async def read_cores(env: TopEnv, cluster: int) -> list[dict[str, int]]:
    return [decode_core(await ldo_read(env, "CORE", k))
            for k in range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))]


async def read_counts(env: TopEnv, cluster: int) -> dict[str, int]:
    return {name: await ldo_read(env, name, cluster) for name in LDO_COUNTS}


def set_hints(bench: LdoBench, env: TopEnv, cores, hint: int) -> int:
    cycle = env.cycle + 2
    bench.schedule_hints(cycle, {core: hint for core in cores})
    return cycle


def regulated_offset_steps(cluster: int, trim: int, slots: float) -> float:
    """Where a core settles about its reference, in VID steps, as the plant and the fast loop give it.

    The count walks down from 255 and stops at the first code in the band,
    so the supply rests near the top of the band.
    """
    volts, dividers = reference_points()
    core = plant_ldo.CoreRegulator(volts[cluster], dividers[cluster])
    rail = vid_volts(TABLES[cluster][ENTRY].vid)
    reference = vid_volts(TABLES[cluster][ENTRY].vid - trim)
    _, supplies = settle(core, rail, reference, slots, dividers[cluster], cycles=1500)
    return (min(supplies[-256:]) - reference) / plant_ldo.VID_STEP_V


def bypass_drop_steps(cluster: int, slots: float) -> float:
    volts, dividers = reference_points()
    core = plant_ldo.CoreRegulator(volts[cluster], dividers[cluster])
    rail = vid_volts(TABLES[cluster][ENTRY].vid)
    supply = core.static_supply(rail, LEGS, core.load_siemens(slots, dividers[cluster]))
    return (rail - supply) / plant_ldo.VID_STEP_V


def predicted_depths(bench: LdoBench, cluster: int, deepest: int, slots: float = 0.0, headroom=None) -> list[int]:
    """Total trim t + u of each core of the cluster at rest.

    headroom(depth) gives the u at which a core at that depth regulates,
    depth itself when the rail stays at the table VID. A core with u = 0 is
    in bypass and sits the bypass drop below the rail.
    """
    headroom = headroom or (lambda depth: depth)

    def below(depth: int) -> float:
        trim = headroom(depth)
        if trim < 1:
            return depth + bypass_drop_steps(cluster, slots)
        return depth - regulated_offset_steps(cluster, trim, slots)

    return [bench.margin.predicted_core_depth(k, ENTRY, deepest, below)
            for k in range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))]


async def finish(env: TopEnv, bench: LdoBench, problems: list[str] | None = None) -> None:
    await bench.settle()
    env.finish()
    for problem in problems or []:
        bench.fail(problem)
    bench.finish()


# =============================================================================
# 1. Band under steady load and an idle-to-full step
# =============================================================================

BAND_CLUSTER = 0
# four steps less guard than the trimming tests, so the cores of cluster 0 rest from u = 3 to 7
IDLE_GUARD = 16
STEP_SLOTS = 15
STEP_WATCH = 600


async def converge_idle(env: TopEnv, bench: LdoBench, cluster: int, mask: int = 0xFF,
                        label: str = "idle", prepared: bool = False) -> tuple[list[dict[str, int]], list[str]]:
    """Trimming at VTR_LIMIT 0 and LDO control at LIMIT 7 on an idle cluster, until every u rests."""
    if not prepared:
        await prepare(env, bench, [cluster])
    await enable_trim(env, [cluster], limit=0, window=WINDOW)
    await enable_ldo(env, bench, [cluster], IDLE_LIMIT, mask=mask)
    depths = predicted_depths(bench, cluster, IDLE_LIMIT)
    await run_windows(env, IDLE_LIMIT + 4, WINDOW)
    states = await read_cores(env, cluster)
    await bench.settle()
    problems = []
    for j, state in enumerate(states):
        k = CORES_PER_CLUSTER * cluster + j
        enabled = bool(mask >> j & 1)
        expected = depths[j] if enabled else 0
        figure_line(f"ldo convergence: {label} cluster {cluster} core {k} u {state['u']} predicted {expected} "
                    f"mode {MODE_NAMES.get(state['mode'], state['mode'])} count {state['count']}")
        if abs(state["u"] - expected) > (1 if enabled else 0):
            problems.append(f"core {k} rests at u {state['u']}, the margin model predicts {expected}")
        sample = bench.ldo_previous[1] if bench.ldo_previous else None
        if sample is not None and sample.u[k] != state["u"]:
            problems.append(f"LDO_CORE[{k}].U reads {state['u']}, pmc_ldo holds {sample.u[k]}")
    return states, problems


@cocotb.test()
async def band_and_load_step(dut):
    """Regulating cores hold the near band at idle, and one of them takes an idle-to-full step.

    Cluster 0 runs with trimming enabled at VTR_LIMIT 0, so the rail stays at
    the table VID and only the cores move. The LDO limit is 7, the deepest
    trim at which an idle core still regulates above the floor. After the
    cores have converged every regulating core must stay inside the near
    band for 2,048 cycles with no dropout. Then the regulating core with the
    largest u steps from idle to full issue. Its undershoot below the
    reference must stay inside the bound that the plant and COARSE give for
    its idle count and the lowest rail of the step, and within the bound's
    recovery time the core must be back in the band or at 255 legs.
    """
    cluster = BAND_CLUSTER
    env, bench = await bring_up(dut, IDLE_GUARD)
    states, problems = await converge_idle(env, bench, cluster)
    cores = range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))
    regulating = [k for k in cores if states[k % CORES_PER_CLUSTER]["mode"] == MODE_REGULATE]

    # steady band, with the targets opened so that no u moves
    await ldo_write(env, "TARGET", cluster, 0 | 255 << 8)
    await run_windows(env, 2, WINDOW)
    dropout_before = await ldo_read(env, "DROPOUT", cluster)
    bench.recorder = Recorder(regulating)
    await env.cycles(2048)
    record, bench.recorder = bench.recorder, None
    dropout_after = await ldo_read(env, "DROPOUT", cluster)
    for k in regulating:
        figure_line(f"ldo band: cluster {cluster} core {k} u {states[k % CORES_PER_CLUSTER]['u']} in band "
                    f"{record.in_band[k]} of {record.cycles} cycles, supply {record.lowest[k]:.4f} to "
                    f"{record.highest[k]:.4f} V, deepest {1e3 * record.below_reference[k]:+.2f} mV below the reference")
        if record.in_band[k] != record.cycles:
            problems.append(f"core {k} left the near band in {record.cycles - record.in_band[k]} cycles of steady load")
    figure_line(f"ldo band: cluster {cluster} LDO_DROPOUT {dropout_before} to {dropout_after}")
    if not regulating:
        problems.append("no core regulates at idle")
    if dropout_after != dropout_before:
        problems.append(f"LDO_DROPOUT rose from {dropout_before} to {dropout_after} under steady load")
    if not regulating:
        await finish(env, bench, problems)
        return

    # idle-to-full step of the deepest regulating core
    core = max(regulating, key=lambda k: (states[k % CORES_PER_CLUSTER]["u"], k))
    await bench.settle()
    sample = bench.ldo_previous[1]
    idle_count, vref, trim = sample.count[core], sample.vref[core], sample.u[core]
    backoffs_before = await ldo_read(env, "BACKOFFS", cluster)
    bench.recorder = Recorder([core], trace=True)
    set_hints(bench, env, [core], 15)
    await env.cycles(STEP_WATCH)
    record, bench.recorder = bench.recorder, None
    backoffs_after = await ldo_read(env, "BACKOFFS", cluster)
    set_hints(bench, env, [core], 0)
    await env.cycles(8)

    rows = record.rows
    step = next((row[0] for row in rows if row[7] > 0), None)
    if step is None:
        problems.append(f"core {core} never took the load step")
        await finish(env, bench, problems)
        return
    after = [row for row in rows if row[0] >= step]
    reference = vid_volts(vref)
    undershoot = max(reference - row[3] for row in after)
    # the deepest point lies in the cycles before the count moves, on the lowest rail of those cycles
    moved = next((row[0] for row in after if row[4] != idle_count), after[-1][0])
    rail_low = min(row[8] for row in after if row[0] <= moved + 1)
    volts, dividers = reference_points()
    regulator = plant_ldo.CoreRegulator(volts[cluster], dividers[cluster])
    bound, recovery = step_undershoot_bound(regulator, rail_low, reference, idle_count, STEP_SLOTS, dividers[cluster])
    back = next((row[0] - step for row in after[1:] if row[6] == plant_ldo.IN_BAND or row[4] == LEGS), None)
    emergency = any(row[4] == LEGS for row in after)
    figure_line(f"ldo step: cluster {cluster} core {core} u {trim} idle count {idle_count} undershoot "
                f"{1e3 * undershoot:.1f} mV of bound {1e3 * bound:.1f} mV (rail low {rail_low:.4f} V, COARSE "
                f"{COARSE}), back in band or bypass after {back} cycles of bound {recovery}, "
                f"{'bypass by emergency' if emergency else 'in regulation'}, LDO_BACKOFFS "
                f"{backoffs_before} to {backoffs_after}")
    if undershoot > bound + 1e-6:
        problems.append(f"undershoot {1e3 * undershoot:.1f} mV above the bound {1e3 * bound:.1f} mV")
    if back is None or back > recovery:
        problems.append(f"core {core} not back in the band or bypass within {recovery} cycles ({back})")
    await finish(env, bench, problems)


# =============================================================================
# 2. Rail droop within the headroom
# =============================================================================

DROOP_CLUSTER = 0
BYPASSED_CORE = 1
DROOP_CYCLES = 200
DROOP_LEAD = 200


@cocotb.test()
async def rail_droop_within_headroom(dut):
    """A rail droop smaller than the headroom falls less on a regulating core than on a bypassed one.

    Cluster 0 converges at idle as in the band test, with core 1 masked off,
    so it stays in bypass. The targets are then opened to 0 and 255, so no u
    moves during the droop. A raised-cosine droop of 200 cycles is added to
    the rail, its depth 5 mV less than the smallest headroom (5 mV per step
    of u) of the regulating cores, at most 15 mV. Each core's deepest droop
    is the fall of its supply below its level before the droop, and every
    regulating core's must be lower than the bypassed core's.
    """
    cluster = DROOP_CLUSTER
    env, bench = await bring_up(dut, IDLE_GUARD)
    mask = 0xFF & ~(1 << BYPASSED_CORE)
    states, problems = await converge_idle(env, bench, cluster, mask=mask, label="droop")
    cores = range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))
    regulating = [k for k in cores if states[k % CORES_PER_CLUSTER]["mode"] == MODE_REGULATE
                  and states[k % CORES_PER_CLUSTER]["u"] >= 2]
    bypassed = CORES_PER_CLUSTER * cluster + BYPASSED_CORE
    if not regulating:
        problems.append("no core regulates with u of 2 or more")
        await finish(env, bench, problems)
        return
    headroom = min(states[k % CORES_PER_CLUSTER]["u"] for k in regulating) * plant_ldo.VID_STEP_V
    depth = min(0.015, headroom - 0.005)
    await ldo_write(env, "TARGET", cluster, 0 | 255 << 8)
    await run_windows(env, 2, WINDOW)
    await bench.settle()

    watched = regulating + [bypassed]
    bench.recorder = Recorder(watched)
    await env.cycles(DROOP_LEAD)
    before, bench.recorder = bench.recorder, None
    start = env.cycle + 1

    def droop(t: int, c: int) -> float:
        if c != cluster or t < start or t >= start + DROOP_CYCLES:
            return 0.0
        return depth * 0.5 * (1.0 - math.cos(2.0 * math.pi * (t - start) / DROOP_CYCLES))

    bench.injected = droop
    bench.recorder = Recorder(watched)
    await env.cycles(DROOP_CYCLES + DROOP_LEAD)
    during, bench.recorder = bench.recorder, None
    bench.injected = None
    falls = {k: before.lowest[k] - during.lowest[k] for k in watched}
    for k in regulating:
        figure_line(f"ldo droop: cluster {cluster} {1e3 * depth:.1f} mV rail droop over {DROOP_CYCLES} cycles, "
                    f"regulating core {k} u {states[k % CORES_PER_CLUSTER]['u']} falls {1e3 * falls[k]:.2f} mV, "
                    f"bypassed core {bypassed} falls {1e3 * falls[bypassed]:.2f} mV")
        if not falls[k] < falls[bypassed]:
            problems.append(f"regulating core {k} fell {1e3 * falls[k]:.2f} mV, the bypassed core "
                            f"{1e3 * falls[bypassed]:.2f} mV")
    if states[BYPASSED_CORE]["mode"] != MODE_BYPASS or states[BYPASSED_CORE]["u"]:
        problems.append(f"masked core {bypassed} is not in bypass: {states[BYPASSED_CORE]}")
    await finish(env, bench, problems)


# =============================================================================
# 3. Convergence with the shared part moved to the rail
# =============================================================================

CONVERGE_CLUSTER = 0
LDO_LIMIT = 15
VTR_LIMIT = 31


@cocotb.test()
async def converge_and_transfer(dut):
    """Every core rests at its own depth, the weakest in bypass and the shared part in the rail.

    Cluster 0 runs with trimming enabled at VTR_LIMIT 31 and the reset
    targets of VTR_TARGET (0 and 255), so the rail moves only by transfers,
    and with LDO control at LIMIT 15 and the band of 110 to 118. From reset
    every core lowers itself and, whenever all eight regulate, a transfer
    lowers the rail and every u by one step. The weakest core (spread 0)
    ends in bypass with t at its own depth, and every other core regulates
    at its depth less t. The depths come from the margin model and must
    hold within one step. The counts must agree with each other and with
    the reads: LDO_TRANSFERS and VTR_LOWERED equal t, VTR_RAISED is zero,
    and with no back-off LDO_LOWERED - LDO_RAISED equals the sum of the u
    plus eight per transfer.
    """
    cluster = CONVERGE_CLUSTER
    env, bench = await bring_up(dut)
    await prepare(env, bench, [cluster])
    await enable_trim(env, [cluster], limit=VTR_LIMIT, lower=0, upper=255, window=WINDOW)
    await enable_ldo(env, bench, [cluster], LDO_LIMIT)
    # the weakest core decides each rise in bypass, because a transfer follows every window it regulates in
    weakest_depth = predicted_depths(bench, cluster, LDO_LIMIT, headroom=lambda depth: 0)[0]
    depths = predicted_depths(bench, cluster, LDO_LIMIT + weakest_depth,
                              headroom=lambda depth: depth - weakest_depth)
    windows = 2 * (max(depths) + weakest_depth) + 6
    await run_windows(env, windows, WINDOW)
    trims = await read_trims(env, bench, [cluster])
    trim = trims[cluster]
    states = await read_cores(env, cluster)
    counts = await read_counts(env, cluster)
    vtr_counts = {name: await read(env, f"VTR_{name}[{cluster}]") for name in ("LOWERED", "RAISED", "BACKOFFS")}
    await bench.settle()

    problems = []
    figure_line(f"ldo transfer: cluster {cluster} t {trim} predicted {weakest_depth}, LDO counts {counts}, "
                f"VTR counts {vtr_counts}")
    if abs(trim - weakest_depth) > 1 or trim < 1:
        problems.append(f"t rests at {trim}, the weakest core's depth is {weakest_depth}")
    for j, state in enumerate(states):
        k = CORES_PER_CLUSTER * cluster + j
        expected = max(0, depths[j] - trim)
        figure_line(f"ldo transfer: cluster {cluster} core {k} u {state['u']} predicted {expected} (depth "
                    f"{depths[j]}) mode {MODE_NAMES.get(state['mode'], state['mode'])} count {state['count']}")
        if j == 0:
            if state["u"] or state["mode"] != MODE_BYPASS or state["count"] != LEGS:
                problems.append(f"weakest core {k} is not in bypass: {state}")
        elif abs(state["u"] - expected) > 1:
            problems.append(f"core {k} rests at u {state['u']}, predicted {expected}")
        elif state["mode"] != (MODE_REGULATE if state["u"] else MODE_BYPASS):
            problems.append(f"core {k} with u {state['u']} is in mode {MODE_NAMES.get(state['mode'])}")
    if counts["TRANSFERS"] != trim or vtr_counts["LOWERED"] != trim:
        problems.append(f"LDO_TRANSFERS {counts['TRANSFERS']} and VTR_LOWERED {vtr_counts['LOWERED']}, t {trim}")
    if vtr_counts["RAISED"] or vtr_counts["BACKOFFS"] or counts["BACKOFFS"]:
        problems.append(f"raises or back-offs during a quiet convergence: {vtr_counts}, {counts}")
    net = counts["LOWERED"] - counts["RAISED"]
    if net != sum(state["u"] for state in states) + CORES_PER_CLUSTER * counts["TRANSFERS"]:
        problems.append(f"LDO_LOWERED - LDO_RAISED = {net}, sum of u {sum(s['u'] for s in states)} plus eight "
                        f"per transfer ({counts['TRANSFERS']})")
    if not bench.ldo_events.get("rail_falls_seen"):
        problems.append("no fall of R_low under a regulating core was seen")
    await finish(env, bench, problems)


# =============================================================================
# 4. Estimated power with LDO control off and on
# =============================================================================

POWER_CLUSTER = 0


def ldo_power(cores: list[CoreSample]) -> int:
    """PWE_POWER of the cluster at the table point, with every core's energy of the records and no leakage."""
    row = TABLES[POWER_CLUSTER][ENTRY]
    energies = [COEFFICIENT * DELTA * 16] * CORES_PER_CLUSTER
    scaled = cluster_dynamic(energies, cores, row.vsq, row.vinv)
    return domain_result(sum(energies), row.vsq, INTERVAL, reciprocal(INTERVAL), 0, scaled).power


@cocotb.test()
async def power_ldo_off_and_on(dut):
    """Estimated power of cluster 0 at entry 20 and one activity, all cores bypassed and then regulating.

    The cores send the same records in every interval. With LDO control off
    PWE_POWER must equal the model's estimate at the rail's V squared. After
    the cores have converged at idle, with the targets then held open, it
    must equal the model's estimate with each regulating core charged at the
    mean of its per-cycle charged supply. The charge of every cycle follows
    the rule of the model from the mode, count and reference of pmc_ldo and
    the comparator code in its flop, and must not move while the power is
    measured. Both figures and their ratio are reported.
    """
    cluster = POWER_CLUSTER
    env, bench = await bring_up(dut, IDLE_GUARD)
    await prepare(env, bench, [cluster])
    for core in range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1)):
        for event in range(16):
            await write(env, regmap.PMC_COEF(core, event), COEFFICIENT)
    await write(env, "COEF_COMMIT", 1 << cluster)
    stop = [False]
    feeder = cocotb.start_soon(feed_records(env, cluster, stop))
    await env.cycles(8 * INTERVAL)
    problems = []
    row = TABLES[cluster][ENTRY]

    async def measure(label: str, expected: int) -> int:
        seen = []
        for _ in range(3):
            await env.cycles(INTERVAL)
            seen.append(await read_power(env, cluster))
        if any(value != expected for value in seen):
            problems.append(f"LDO {label}: PWE_POWER[{cluster}] {seen}, expected {expected}")
        return seen[-1]

    off = await measure("off", expected_power(row.vsq))
    states, converge_problems = await converge_idle(env, bench, cluster, label="power", prepared=True)
    problems += converge_problems
    await ldo_write(env, "TARGET", cluster, 0 | 255 << 8)
    await run_windows(env, 2, WINDOW)
    # the charges of the measured intervals, from two intervals before the first read
    await env.cycles(INTERVAL)
    bench.charges = {}
    bench.charge_cluster = cluster
    await env.cycles(2 * INTERVAL)
    states = await read_cores(env, cluster)
    charges = sorted(bench.charges.items())
    held = [sorted({row[j] for _, row in charges}) for j in range(CORES_PER_CLUSTER)]
    cores = [CoreSample(state["mode"] == MODE_REGULATE, held[j][-1] if held[j] else 0)
             for j, state in enumerate(states)]
    expected = ldo_power(cores)
    on = await measure("on", expected)
    bench.charge_cluster = None
    charges = sorted(bench.charges.items())
    after = await read_cores(env, cluster)
    if after != states:
        problems.append(f"a core moved while the power was measured: {states} to {after}")
    if len(charges) < 5 * INTERVAL:
        problems.append(f"charges of {len(charges)} cycles recorded, fewer than five intervals")
    moved = {j: sorted({row[j] for _, row in charges}) for j in range(CORES_PER_CLUSTER)}
    moved = {j: codes for j, codes in moved.items() if len(codes) != 1}
    if moved:
        problems.append(f"charges moved while the power was measured, so no single expected power: {moved}")
    stop[0] = True
    await feeder
    figure_line(f"ldo power: cluster {cluster} entry {ENTRY} VID {row.vid} LDO off {off / 2 ** 40:.4f} W "
                f"(model {expected_power(row.vsq) / 2 ** 40:.4f} W), on with u {[s['u'] for s in states]} "
                f"charges {[core.vid for core in cores]} "
                f"{on / 2 ** 40:.4f} W (model {expected / 2 ** 40:.4f} W), ratio {on / off if off else math.nan:.4f}")
    if not any(core.regulating for core in cores):
        problems.append("no core regulated while the power was measured")
    await finish(env, bench, problems)
