# =============================================================================
# top_ldo_tests.py : per-core LDO control tests on pmc_top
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
from cocotb.triggers import RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import pmc_model as model  # noqa: E402
import regmap  # noqa: E402
from env import TopConfig, TopEnv, as_int  # noqa: E402
from env.coverage import hit  # noqa: E402
from env.margin import CODES_PER_STEP, EMERGENCY_CODE, WARNING_CODE, MarginModel, MarginSettings  # noqa: E402
from env.regulator import RegulatorConfig  # noqa: E402
from pmc_model import apb_timing, ldo  # noqa: E402
from pmc_model.ldo import BYPASS, CORES, CORES_PER_CLUSTER, LEGS_MAX, RAMP, REGULATE  # noqa: E402
from pmc_model.sequencer import divider_raise_allowed  # noqa: E402
from top_droop_tests import read, write  # noqa: E402
from top_reg_tests import raw_apb  # noqa: E402
from top_vtr_tests import (CLUSTERS, INTERVAL, TABLES, VtrBench, commit_tables, enable_trim,  # noqa: E402
                           settle_entries, set_thresholds)

LOG = logging.getLogger("cocotb.top_ldo")
LOG.setLevel(logging.INFO)

MASK32 = 0xFFFF_FFFF

# ---- Settings ------------------------------------------------------------------

ENTRY          = 20
WINDOW_K       = 1
LDO_LIMIT      = 15
LDO_LOWER      = 100
LDO_UPPER      = 118
DEEP_LOWER     = 100
LOAD           = 0.5
INT_LDO_FAULT  = 18
SEQ_FIELDS     = 28
LATENCY_BOUND  = 2
STORM_CORES    = 4
STORM_CYCLES   = (1, 4)

# bench regulator: drop in VID steps of the full conductance at full load (20 mV)
FULL_DROP_STEPS = 4.0
SUPPLY_GAIN     = 0.5

# ldo_core_t from the most significant bit: regulating, vid, charge
CORE_FIELD_W = 1 + 8 + 8

# ldo_status_t from the least significant bit: the fault event, then eight clusters of each count
STATUS_COUNTS = ("boosts", "dropout", "transfers", "backoffs", "raised", "lowered")
STATUS_W      = 1 + len(STATUS_COUNTS) * CLUSTERS * 32 + CORES * (4 + 8 + 2 + 1)


def figure_line(text: str) -> None:
    print(text)
    LOG.info(text)
    path = os.environ.get("PMC_LDO_FIGURES_FILE")
    if path:
        with open(path, "a") as handle:
            handle.write(text + "\n")


def cluster_of(core: int) -> int:
    return core // CORES_PER_CLUSTER


def field_of(word: int, index: int, width: int) -> int:
    return (max(word, 0) >> (width * index)) & ((1 << width) - 1)


def status_count(status: int, name: str, cluster: int) -> int:
    return field_of(status >> 1, STATUS_COUNTS.index(name) * CLUSTERS + cluster, 32)


# =============================================================================
# Probe of pmc_ldo's ports and the sequencer's hold
# =============================================================================


class LdoProbe:
    """Handles of the LDO unit's ports, found by name below pmc_top; PMC_LDO_UNIT names it otherwise."""

    PORTS = ("core_min_i", "warning_i", "emergency_now_i", "window_i", "hold_i", "fault_clear_i",
             "clear_i", "transfer_ok_o", "bypass_o", "core_o", "status_o")

    def __init__(self, dut) -> None:
        self.unit = self._find(dut)
        self.handles = {name: getattr(self.unit, name) for name in self.PORTS}
        self.hold = dut.u_seq.ldo_hold_o
        if len(self.handles["status_o"]) != STATUS_W:
            raise AssertionError(f"status_o of the LDO unit has {len(self.handles['status_o'])} bits, "
                                 f"ldo_status_t has {STATUS_W}")

    @staticmethod
    def _find(dut):
        override = os.environ.get("PMC_LDO_UNIT")
        if override:
            handle = dut
            for part in override.split("."):
                handle = getattr(handle, part)
            return handle
        found = [child for child in dut
                 if isinstance(child, HierarchyObject) and not isinstance(child, HierarchyArrayObject)
                 and "ldo" in child._name and hasattr(child, "transfer_ok_o") and hasattr(child, "legs_o")]
        if len(found) != 1:
            raise AssertionError(f"LDO unit not found uniquely below pmc_top ({[c._name for c in found]}); "
                                 "set PMC_LDO_UNIT")
        return found[0]

    def sample(self) -> dict[str, int]:
        values = {name: as_int(handle) for name, handle in self.handles.items()}
        values["seq_hold"] = as_int(self.hold)
        return values


class LdoSample:
    """The LDO ports of one cycle, sampled at its falling edge."""

    __slots__ = ("legs", "vref", "unit", "div_req", "div_value", "status", "valid", "applied")

    def __init__(self, env: TopEnv, probe: LdoProbe) -> None:
        dut = env.dut
        legs = as_int(dut.ldo_legs_o)
        vref = as_int(dut.ldo_vref_o)
        self.valid = legs >= 0 and vref >= 0
        self.legs = [field_of(legs, k, 8) for k in range(CORES)]
        self.vref = [field_of(vref, k, 8) for k in range(CORES)]
        self.unit = probe.sample()
        self.valid = self.valid and all(value >= 0 for value in self.unit.values())
        self.div_req = as_int(dut.div_req_o)
        self.div_value = as_int(dut.div_value_o)
        self.status = as_int(dut.u_seq.domain_status_o)
        self.applied = list(env.clock_generator.applied)

    def bypass(self, cluster: int) -> bool:
        return bool(field_of(self.unit["bypass_o"], cluster, 1))

    def domain(self, cluster: int) -> dict[str, int]:
        word = field_of(self.status, cluster, SEQ_FIELDS)
        return {"applied": (word >> 23) & 0x1F, "goal": (word >> 18) & 0x1F, "known": (word >> 16) & 1,
                "vid_low": (word >> 8) & 0xFF}


# =============================================================================
# Checker: the trim bench plus pmc_ldo
# =============================================================================


class LdoBench(VtrBench):
    """Drives the comparators from a per-core supply and checks pmc_ldo every cycle.

    The LDO model takes the monitor model's core minima, warning flags and
    same-cycle emergencies, the trim model's windows, the rail range of the
    sequencer and its hold, and the comparator codes driven at the pins, and
    ldo_legs_o, ldo_vref_o, transfer_ok_o and bypass_o must equal it in every
    cycle. The trim model takes transfer_ok from the LDO model.
    """

    def __init__(self, env: TopEnv, margin: MarginModel) -> None:
        self.ldo = ldo.LdoModel()
        self.ldo_probe = LdoProbe(env.dut)
        self.loads = [LOAD] * CORES
        self.supply: list[float | None] = [None] * CORES
        self.forced_cmp: dict[int, int] = {}
        self.random_cmp: tuple[random.Random, float] | None = None
        self.cmp_driven: dict[int, list[int]] = {}
        self.ldo_samples: dict[int, LdoSample] = {}
        self.ldo_changes: dict[int, list] = defaultdict(list)
        self.ldo_clears: dict[int, int] = defaultdict(int)
        self.fault_clears: dict[int, int] = defaultdict(int)
        self.ldo_reads: dict[int, list] = defaultdict(list)
        self.int_clears: dict[int, int] = defaultdict(int)
        self.int_bit = False
        self.ldo_mismatches = 0
        self.ldo_checks = 0
        self.count_checks = 0
        self.ldo_hold_checks = [0, 0]
        self.previous_domains: list[dict] | None = None
        self.previous_settled = [False] * CLUSTERS
        self.previous_emergency = [False] * CORES
        self.open_emergencies: list[tuple[int, int, bool]] = []
        self.ldo_latencies: list[tuple[int, bool]] = []
        self.divider_raises: list[tuple[int, int, int, bool]] = []
        self.previous_bypass: list[bool] | None = None
        self.rail_falls: list[tuple[int, int, int, int]] = []
        self.vref_falls_with_rail = 0
        self.history: dict[str, list] = defaultdict(list)
        self.event_contexts: dict[str, int] = defaultdict(int)
        self.non_thermometer_driven = 0
        self.refusals: list[tuple[int, str, bool]] = []
        super().__init__(env, margin)
        if env.ldo is None:
            raise AssertionError("pmc_top has no ldo_cmp_i port")

    # ---- stimulus -----------------------------------------------------------

    def _drive_codes(self, t: int, codes: list[int]) -> bool:
        super()._drive_codes(t, codes)
        env = self.env
        dut = env.dut
        legs_word, vref_word = as_int(dut.ldo_legs_o), as_int(dut.ldo_vref_o)
        rails = env.regulator.rails
        driven = []
        for k in range(CORES):
            c = cluster_of(k)
            rail = float(rails[c].vid)
            # an unknown count, before the first reset edge, is taken as bypass
            legs = field_of(legs_word, k, 8) if legs_word >= 0 else LEGS_MAX
            vref = field_of(vref_word, k, 8)
            drop = FULL_DROP_STEPS * self.loads[k] * (LEGS_MAX / legs - 1) if legs else 4 * FULL_DROP_STEPS
            target = rail - drop
            supply = self.supply[k]
            supply = target if supply is None else supply + SUPPLY_GAIN * (target - supply)
            supply = min(supply, rail)
            self.supply[k] = supply
            # the core's monitors see its own supply
            below = rail - supply
            if below > 0:
                for monitor in (2 * k, 2 * k + 1):
                    codes[monitor] = max(0, min(255, round(codes[monitor] - CODES_PER_STEP * below)))
            if k in self.forced_cmp:
                code = self.forced_cmp[k]
            elif self.random_cmp is not None:
                generator, bad = self.random_cmp
                code = generator.choice(ldo.NON_THERMOMETER if generator.random() < bad else ldo.THERMOMETER)
            else:
                code = ldo.thermometer(supply, vref)
            driven.append(code)
            self.non_thermometer_driven += int(code not in ldo.THERMOMETER)
        for monitor, code in self.forced.items():
            codes[monitor] = code
        env.ldo.codes = driven
        env.ldo.apply()
        self.cmp_driven[t] = driven
        return True

    # ---- port side ----------------------------------------------------------

    def _collect_apb(self) -> None:
        t = self.env.cycle
        self.ldo_samples[t] = LdoSample(self.env, self.ldo_probe)
        for old in [cycle for cycle in self.ldo_samples if cycle < t - 16]:
            del self.ldo_samples[old]
        super()._collect_apb()

    def _vtr_access(self, done) -> None:
        reg = model.BY_OFFSET.get(done.address & ~0x3) if done.address >= 0 else None
        if reg is None:
            super()._vtr_access(done)
            return
        name = reg.name
        setup = self.ldo_samples.get(done.capture)
        if setup is not None:
            self.registers.ldo_bypass = [setup.bypass(c) for c in range(CLUSTERS)]
        if done.write:
            reason = self.registers.write_error(done.address, done.strobe, done.wdata)
        super()._vtr_access(done)
        if name == "INT_STATUS":
            if done.write and not done.error:
                self.int_clears[done.cycle] |= done.wdata
            elif not done.write:
                self.ldo_reads[done.sample].append((name, done.rdata, done.error, None))
            return
        if not name.startswith("LDO_"):
            return
        if not done.write:
            self.ldo_reads[done.sample].append((name, done.rdata, done.error,
                                                self.registers.read(done.address)))
            return
        expected = reason is not None
        if name.startswith("LDO_LIMIT["):
            self.refusals.append((done.cycle, reason or "accepted", done.error))
        if done.error != expected:
            self.fail(f"cycle {done.cycle}: write {name} = 0x{done.wdata & MASK32:08X} PSLVERR {int(done.error)}, "
                      f"expected {int(expected)} ({reason})")
        if done.error:
            return
        if name == "LDO_CLEAR":
            self.ldo_clears[done.cycle] |= done.wdata & 0xFF
        elif name.startswith("LDO_FAULT["):
            c = ldo.split_name(name)[1]
            self.fault_clears[done.cycle] |= (done.wdata & 0xFF) << (CORES_PER_CLUSTER * c)
        elif reg.access == model.RW:
            self.ldo_changes[done.cycle + 1].append((name, done.wdata))

    # ---- model side ---------------------------------------------------------

    def reset_hook(self, u: int) -> None:
        super().reset_hook(u)
        self.ldo.reset()
        self.cmp_driven.pop(u, None)
        self.ldo_changes.pop(u, None)
        self.ldo_clears.pop(u, None)
        self.fault_clears.pop(u, None)
        self.int_clears.pop(u, None)
        self.int_bit = False
        self.previous_domains = None
        self.previous_emergency = [False] * CORES
        self.previous_bypass = None
        self.open_emergencies.clear()
        for name, *_ in self.ldo_reads.pop(u, []):
            self.fail(f"cycle {u}: read {name} set up in reset")
        sample = self.ldo_samples.get(u)
        # the first cycle after the simulator starts has no reset edge yet
        if sample is not None and u > 0 and self.resets_seen(u):
            if not sample.valid or sample.legs != [LEGS_MAX] * CORES or sample.vref != [0] * CORES:
                self.fail(f"cycle {u}: in reset ldo_legs_o {sample.legs[:8]}..., ldo_vref_o {sample.vref[:8]}..., "
                          f"expected every count 255 and every reference 0")
            self.history["reset_cycles"].append(u)

    def resets_seen(self, u: int) -> bool:
        return u > self.env.config.reset_cycles // 2

    def cycle_hook(self, u: int, skip: int, throttle: int, hints: list[int]) -> None:
        trim_sample = self.vtr_samples.get(u)
        sample = self.ldo_samples.get(u)
        for name, data in self.ldo_changes.pop(u, []):
            self.ldo.set_register(name, data)
        self.trim.transfer_ok = self.ldo.transfer_ok()
        super().cycle_hook(u, skip, throttle, hints)
        if trim_sample is None or sample is None:
            self.fail(f"cycle {u}: no sample of the LDO ports")
            return
        if not sample.valid:
            self.fail(f"cycle {u}: LDO ports unknown")
            return

        monitor = self.model.monitor
        windows = [ldo.Window(*flags) for flags in self.trim.windows]
        emergency = [monitor.emergency_now_flags[2 * k] or monitor.emergency_now_flags[2 * k + 1]
                     for k in range(CORES)]
        hold = [bool(field_of(sample.unit["seq_hold"], c, 1)) for c in range(CLUSTERS)]
        inputs = ldo.LdoInputs(cmp=self.cmp_driven.pop(u, [ldo.CMP_RESET] * CORES),
                               core_min=list(monitor.core_live), warning=list(monitor.warning_flags),
                               emergency_now=emergency, windows=windows, vid_low=list(trim_sample.vid_low),
                               hold=hold, fault_clear=self.fault_clears.pop(u, 0), clear=self.ldo_clears.pop(u, 0),
                               hint=list(self.model.predictor.hints))

        self._check_outputs(u, sample)
        self._check_counts(u, sample)
        self._check_unit_ports(u, sample, inputs)
        self._check_ldo_hold(u, sample, trim_sample)
        self._check_divider_gate(u, sample)
        self._check_ldo_reads(u)
        self._track(u, inputs, sample)

        steps = self.ldo.evaluate(inputs)
        self._record_steps(u, inputs, steps, trim_sample)
        event = self.ldo.fault_event
        self.ldo.step(inputs)
        clear = self.int_clears.pop(u, 0)
        self.int_bit = (self.int_bit and not clear >> INT_LDO_FAULT & 1) or event

    def _mismatch(self, text: str) -> None:
        self.ldo_mismatches += 1
        if self.ldo_mismatches <= 30:
            self.fail(text)

    def _check_outputs(self, u: int, sample: LdoSample) -> None:
        legs, vrefs = self.ldo.legs(), self.ldo.vrefs()
        self.ldo_checks += 1
        for k in range(CORES):
            if sample.legs[k] != legs[k] or sample.vref[k] != vrefs[k]:
                state = self.ldo.cores[k]
                self._mismatch(f"cycle {u}: core {k} ldo_legs_o {sample.legs[k]} ldo_vref_o {sample.vref[k]}, "
                               f"expected {legs[k]} and {vrefs[k]} (mode {ldo.MODE_NAMES[state.mode]}, u "
                               f"{state.trim}, fault {int(state.fault)}, cmp {state.cmp:04b}, hold-off "
                               f"{state.holdoff})")

    def _check_counts(self, u: int, sample: LdoSample, skip=()) -> None:
        """The six counts of every cluster in status_o, the values that the count registers read."""
        status = sample.unit["status_o"]
        for c, cluster in enumerate(self.ldo.clusters):
            if c in skip:
                continue
            self.count_checks += 1
            wrong = {name: (status_count(status, name, c), getattr(cluster, name)) for name in ldo.COUNT_NAMES
                     if status_count(status, name, c) != getattr(cluster, name)}
            if wrong:
                self._mismatch(f"cycle {u}: cluster {c} counts " + ", ".join(
                    f"{name} {seen} expected {expected}" for name, (seen, expected) in wrong.items()))

    def _check_unit_ports(self, u: int, sample: LdoSample, inputs: ldo.LdoInputs) -> None:
        unit = sample.unit
        seen = {
            "core_min_i": [field_of(unit["core_min_i"], k, 8) for k in range(CORES)],
            "warning_i": unit["warning_i"],
            "emergency_now_i": unit["emergency_now_i"],
            "window_i": [ldo.Window.decode(field_of(unit["window_i"], c, 5)) for c in range(CLUSTERS)],
            "hold_i": unit["hold_i"],
            "fault_clear_i": unit["fault_clear_i"],
            "clear_i": unit["clear_i"],
            "transfer_ok_o": unit["transfer_ok_o"],
            "bypass_o": unit["bypass_o"],
            "core_o": [(field_of(unit["core_o"], k, CORE_FIELD_W) >> 16,
                        field_of(unit["core_o"], k, CORE_FIELD_W) >> 8 & 0xFF) for k in range(CORES)],
        }
        expected = {
            "core_min_i": inputs.core_min,
            "warning_i": sum(1 << index for index, flag in enumerate(inputs.warning) if flag),
            "emergency_now_i": sum(1 << k for k, flag in enumerate(inputs.emergency_now) if flag),
            "window_i": inputs.windows,
            "hold_i": sum(1 << c for c, flag in enumerate(inputs.hold) if flag),
            "fault_clear_i": inputs.fault_clear,
            "clear_i": inputs.clear,
            "transfer_ok_o": sum(1 << c for c, flag in enumerate(self.ldo.transfer_ok()) if flag),
            "bypass_o": sum(1 << c for c, flag in enumerate(self.ldo.bypass()) if flag),
            "core_o": [(int(state.mode == REGULATE), state.vref) for state in self.ldo.cores],
        }
        for name in seen:
            if seen[name] != expected[name]:
                self._mismatch(f"cycle {u}: pmc_ldo {name} {seen[name]}, the model gives {expected[name]}")

    def _check_ldo_hold(self, u: int, sample: LdoSample, trim_sample) -> None:
        """ldo_hold_o against the causes seen at the sequencer's ports in the cycle before."""
        domains = [sample.domain(c) for c in range(CLUSTERS)]
        previous = self.previous_domains
        settled = [trim_sample.seq[c].settled for c in range(CLUSTERS)]
        if previous is not None:
            for c in range(CLUSTERS):
                held = bool(field_of(sample.unit["seq_hold"], c, 1))
                before = previous[c]
                must = (not before["known"] or before["commit"] or before["timeout"]
                        or before["goal"] > before["applied"])
                if must and not held:
                    self._mismatch(f"cycle {u}: cluster {c} ldo_hold_o low after a cycle with {before}")
                self.ldo_hold_checks[0] += int(must)
                if self.previous_settled[c] and not must:
                    self.ldo_hold_checks[1] += 1
                    if held:
                        self._mismatch(f"cycle {u}: cluster {c} ldo_hold_o high after a settled cycle ({before})")
        self.previous_domains = [dict(domains[c], commit=trim_sample.commits[c],
                                      timeout=any(trim_sample.timeouts[c])) for c in range(CLUSTERS)]
        self.previous_settled = settled

    def _check_divider_gate(self, u: int, sample: LdoSample) -> None:
        """A divider raise of a cluster is decided only with every core of the cluster in bypass.

        The raise is decided in the cycle before div_req_o rises, so the model's
        bypass and the counts of that cycle are checked.
        """
        previous = self.ldo_samples.get(u - 1)
        bypass = self.previous_bypass
        self.previous_bypass = self.ldo.bypass()
        if previous is None or bypass is None:
            return
        for c in range(CLUSTERS):
            if not field_of(sample.div_req, c, 1):
                continue
            value = field_of(sample.div_value, c, 8)
            applied = previous.applied[c]
            new = not field_of(previous.div_req, c, 1) or field_of(previous.div_value, c, 8) != value
            if not new or value <= applied:
                continue
            legs = previous.legs[CORES_PER_CLUSTER * c:CORES_PER_CLUSTER * (c + 1)]
            self.divider_raises.append((u, c, value, bypass[c]))
            if not divider_raise_allowed(bypass[c]) or any(count != LEGS_MAX for count in legs):
                self._mismatch(f"cycle {u}: cluster {c} divider raise to {value} from {applied} decided with counts "
                               f"{legs} and bypass {int(bypass[c])} in cycle {u - 1}")

    def _check_ldo_reads(self, u: int) -> None:
        for name, rdata, error, predicted in self.ldo_reads.pop(u, []):
            if name == "INT_STATUS":
                if error or (rdata >> INT_LDO_FAULT & 1) != int(self.int_bit):
                    self._mismatch(f"cycle {u}: read INT_STATUS 0x{rdata & MASK32:08X}, LDO_FAULT bit expected "
                                   f"{int(self.int_bit)}")
                else:
                    self.reads_checked += 1
                continue
            expected = self.ldo.read(name)
            if expected is None:
                expected = predicted.data
            if error != predicted.error or rdata != expected:
                self._mismatch(f"cycle {u}: read {name} 0x{rdata & MASK32:08X} PSLVERR {int(error)}, expected "
                               f"0x{expected:08X} PSLVERR {int(predicted.error)}")
            else:
                self.reads_checked += 1

    # ---- records ------------------------------------------------------------

    def _track(self, u: int, inputs: ldo.LdoInputs, sample: LdoSample) -> None:
        # emergency latency from the monitor code at the pins, in edges
        still = []
        for onset, k, regulating in self.open_emergencies:
            if sample.legs[k] == LEGS_MAX:
                self.ldo_latencies.append((u - onset + 1, regulating))
                if u - onset + 1 > LATENCY_BOUND:
                    self._mismatch(f"cycle {u}: core {k} emergency in cycle {onset} reached 255 legs after "
                                   f"{u - onset + 1} edges")
            elif u - onset > 8:
                self.ldo_latencies.append((u - onset + 1, regulating))
                self._mismatch(f"cycle {u}: core {k} emergency in cycle {onset} has not reached 255 legs")
            else:
                still.append((onset, k, regulating))
        self.open_emergencies = still
        for k in range(CORES):
            if inputs.emergency_now[k] and not self.previous_emergency[k]:
                self.open_emergencies.append((u, k, self.ldo.cores[k].mode != BYPASS))
        self.previous_emergency = list(inputs.emergency_now)

    def _record_steps(self, u: int, inputs: ldo.LdoInputs, steps: list[ldo.CoreStep], trim_sample) -> None:
        for c in range(CLUSTERS):
            window = inputs.windows[c]
            if window.transfer:
                self.history["transfers"].append((u, c))
            falls = [steps[k].fall_seen for k in self.ldo.members(c)]
            if falls[0]:
                trims = [self.ldo.cores[k].trim for k in self.ldo.members(c)]
                self.rail_falls.append((u, c, falls[0], min(trims)))
        for k, (state, s) in enumerate(zip(self.ldo.cores, steps)):
            if s.fall_seen and state.trim >= s.fall_seen and state.mode == REGULATE:
                # a rise at a window end of the same cycle lowers the reference by its one step
                risen = s.rise and not s.zero and not s.fall
                if s.vref < state.vref - int(risen):
                    self.vref_falls_with_rail += 1
                self.history["rail_fall_kept"].append((u, k))
            if s.bad:
                self.history["bad"].append((u, k, ldo.MODE_NAMES[state.mode]))
            c = cluster_of(k)
            if (s.emergency or s.edge) and self.ldo.settings[c].enable:
                transfers = [cycle for cycle, cluster in self.history["transfers"][-4:] if cluster == c]
                if state.mode == RAMP:
                    self.event_contexts["ramp"] += 1
                if trim_sample.ramping[c]:
                    self.event_contexts["rail_move"] += 1
                if transfers and u - transfers[-1] <= 16:
                    self.event_contexts["transfer"] += 1

    # ---- results ------------------------------------------------------------

    def core_trims(self, cores) -> list[int]:
        return [self.ldo.cores[k].trim for k in cores]

    def finish(self) -> None:
        figure_line(f"ldo checks: {self.ldo_checks} cycles, {self.count_checks} cluster counts, "
                    f"{self.reads_checked} reads, hold checks "
                    f"{self.ldo_hold_checks[0]} high and {self.ldo_hold_checks[1]} low, {len(self.divider_raises)} "
                    f"divider raises, {self.ldo_mismatches} mismatches, model events {dict(self.ldo.events)}")
        if self.ldo_checks == 0:
            self.fail("the LDO checker saw no cycle")
        super().finish()


# =============================================================================
# Set-up helpers
# =============================================================================


async def ldo_bench(dut, seed: int | None = None, settings: MarginSettings | None = None,
                    regulator: RegulatorConfig | None = None) -> tuple[TopEnv, LdoBench]:
    config = TopConfig(regulator=regulator or RegulatorConfig(cycles_per_step=1, settle_cycles=4),
                       watchdog_cycles=400_000)
    if seed is not None:
        config.seed = seed
    env = TopEnv(dut, config)
    margin = MarginModel(TABLES, settings, config.seed)
    bench = LdoBench(env, margin)
    await env.start()
    return env, bench


async def prepare(env: TopEnv, bench: LdoBench, clusters, entry: int = ENTRY) -> int:
    await set_thresholds(env, [(WARNING_CODE, EMERGENCY_CODE)] * CLUSTERS)
    await write(env, "PWE_INTERVAL", INTERVAL)
    await commit_tables(env, bench, clusters)
    await write(env, "CTRL", regmap.PMC_CTRL_ENABLE)
    return await settle_entries(env, {c: entry for c in clusters})


async def enable_ldo(env: TopEnv, clusters, limit: int = LDO_LIMIT, lower: int = LDO_LOWER, upper: int = LDO_UPPER,
                     loop: int = ldo.LOOP_RESET, mask: int = 0xFF) -> None:
    for c in clusters:
        await write(env, f"LDO_LIMIT[{c}]", limit)
        await write(env, f"LDO_TARGET[{c}]", ldo.target_word(lower, upper))
        await write(env, f"LDO_LOOP[{c}]", loop)
    for c in clusters:
        await write(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(True, mask))


async def start(dut, clusters, seed: int, vtr_limit: int = 0, entry: int = ENTRY,
                regulator: RegulatorConfig | None = None, **ldo_settings):
    """Tables, settled entries, trimming at VTR_LIMIT with one-interval windows and LDO control enabled."""
    env, bench = await ldo_bench(dut, seed=seed, regulator=regulator)
    await prepare(env, bench, clusters, entry)
    await enable_trim(env, clusters, limit=vtr_limit, lower=0, upper=255, window=WINDOW_K, holdoff=0)
    await enable_ldo(env, clusters, **ldo_settings)
    return env, bench


async def wait_until(env: TopEnv, condition, limit: int, what: str, step: int = 16) -> int:
    start_cycle = env.cycle
    while env.cycle - start_cycle < limit:
        if condition():
            return env.cycle
        await env.cycles(step)
        env.watchdog.kick()
    raise AssertionError(f"{what} not reached within {limit} cycles")


async def wait_regulating(env: TopEnv, bench: LdoBench, cores, trim: int = 1, limit: int = 60_000) -> int:
    return await wait_until(env, lambda: all(bench.ldo.cores[k].mode == REGULATE and bench.ldo.cores[k].trim >= trim
                                             for k in cores), limit, f"cores {list(cores)[:8]} regulating at u {trim}")


async def run(env: TopEnv, cycles: int) -> None:
    for done in range(0, cycles, 256):
        await env.cycles(min(256, cycles - done))
        env.watchdog.kick()


async def read_status(env: TopEnv, clusters) -> None:
    """LDO_CORE of every core and the five counts of each cluster; the bench compares every read."""
    for c in clusters:
        for k in members(c):
            await read(env, f"LDO_CORE[{k}]")
        for name in ldo.COUNT_REGISTERS:
            await read(env, f"{name}[{c}]")
        await read(env, f"LDO_FAULT[{c}]")


async def finish(env: TopEnv, bench: LdoBench, problems: list[str] | None = None, clusters=()) -> None:
    await read_status(env, clusters)
    await bench.settle()
    env.finish()
    for problem in problems or []:
        bench.fail(problem)
    bench.finish()


def members(cluster: int) -> range:
    return range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))


# =============================================================================
# 1. Emergency to 255 legs
# =============================================================================


@cocotb.test()
async def emergency_latency(dut):
    """Emergency storms on every core of every cluster while the cores regulate.

    Every cluster regulates with L_ldo 15. Storms of emergency codes on
    random monitors of random cores, one to four cycles long, reach every
    core. From the edge that captures the code at mon_code_i the count of the
    core must read 255 after at most two edges, and every cycle of the run is
    checked against the model.
    """
    clusters = list(range(CLUSTERS))
    env, bench = await start(dut, clusters, seed=41, loop=ldo.loop_word(coarse=4, ramp=8, floor=32, holdoff=0))
    await wait_regulating(env, bench, range(CORES))
    generator = random.Random(4141)
    storms = 0
    hit_cores: set[int] = set()
    order: list[int] = []
    while len([1 for _, regulating in bench.ldo_latencies if regulating]) < 200 or len(hit_cores) < CORES:
        # one cluster per storm, so the windows of the others keep ending and their cores keep regulating
        if not order:
            order = generator.sample(range(CLUSTERS), CLUSTERS)
        c = order.pop()
        cores = generator.sample(list(members(c)), STORM_CORES)
        length = generator.randint(*STORM_CYCLES)
        for k in cores:
            bench.forced[2 * k + generator.randrange(2)] = EMERGENCY_CODE - 10
            hit_cores.add(k)
        await env.cycles(length)
        bench.forced.clear()
        storms += 1
        await env.cycles(generator.randint(100, 300))
        env.watchdog.kick()
        if storms > 2000:
            break
    await bench.settle()
    regulating = [latency for latency, flag in bench.ldo_latencies if flag]
    worst = max(regulating) if regulating else -1
    figure_line(f"ldo emergency latency: worst {worst} edges over {len(regulating)} emergencies on regulating "
                f"cores, {len(bench.ldo_latencies)} in total, {storms} storms on {len(hit_cores)} cores")
    problems = []
    if len(regulating) < 200:
        problems.append(f"only {len(regulating)} emergencies met a regulating core")
    if worst > LATENCY_BOUND:
        problems.append(f"worst emergency latency {worst} edges, bound {LATENCY_BOUND}")
    if regulating:
        hit("top.ldo.event", "emergency_regulating")
    await finish(env, bench, problems, clusters)


# =============================================================================
# 2. Non-thermometer codes and faults
# =============================================================================


@cocotb.test()
async def bad_codes_and_faults(dut):
    """Non-thermometer codes in bypass, regulation and ramp set the fault, which clears by W1C.

    A bad code on a core in bypass (cluster enabled, L_ldo 0 so nothing
    regulates), on a regulating core and on a ramping core each set its
    fault, take it out of regulation, set INT_STATUS bit 18 and read back in
    LDO_CORE and LDO_FAULT. A W1C write of LDO_FAULT and of INT_STATUS clears
    them, and a bad code still present when the clear comes wins.
    """
    c = 2
    env, bench = await start(dut, [c], seed=42, loop=ldo.loop_word(coarse=4, ramp=2, floor=32, holdoff=0))
    problems = []
    cores = list(members(c))
    await wait_regulating(env, bench, cores)
    await run(env, 400)

    async def bad(core: int, cycles: int = 1) -> None:
        bench.forced_cmp[core] = 0b0101
        await env.cycles(cycles)
        del bench.forced_cmp[core]
        await env.cycles(8)
        await bench.settle()

    # regulating core
    await bad(cores[0])
    if not bench.ldo.cores[cores[0]].fault:
        problems.append("a bad code on a regulating core set no fault")
    status = await read(env, f"LDO_CORE[{cores[0]}]")
    faults = await read(env, f"LDO_FAULT[{c}]")
    interrupt = await read(env, "INT_STATUS")
    if not status >> 24 & 1 or not faults & 1 or not interrupt >> INT_LDO_FAULT & 1:
        problems.append(f"after the fault LDO_CORE 0x{status:08X} LDO_FAULT 0x{faults:02X} INT_STATUS 0x{interrupt:08X}")

    # ramping core: take core 1 out by a hold-free route, a warning edge, and hit it while ramping
    warning_monitor = 2 * cores[1]
    bench.forced[warning_monitor] = WARNING_CODE - 2
    await env.cycles(3)
    bench.forced.clear()
    await env.cycles(2)
    bench.forced_cmp[cores[1]] = 0b1001
    await env.cycles(2)
    del bench.forced_cmp[cores[1]]
    await env.cycles(300)
    await bench.settle()
    ramp_hits = [entry for entry in bench.history["bad"] if entry[1] == cores[1] and entry[2] == "ramp"]
    if not ramp_hits:
        problems.append(f"no bad code met core {cores[1]} in ramp ({bench.history['bad'][-4:]})")

    # set wins over a clear in the same cycle
    bench.forced_cmp[cores[0]] = 0b0110
    done = await env.apb.write(model.BY_NAME[f"LDO_FAULT[{c}]"].offset, 0x01)
    del bench.forced_cmp[cores[0]]
    await env.cycles(4)
    await bench.settle()
    if done.error or not bench.ldo.cores[cores[0]].fault:
        problems.append("a clear in the cycles of a bad code cleared the fault")

    # W1C of every fault and of the interrupt
    await write(env, f"LDO_FAULT[{c}]", 0xFF)
    await write(env, "INT_STATUS", 1 << INT_LDO_FAULT)
    await env.cycles(4)
    faults = await read(env, f"LDO_FAULT[{c}]")
    interrupt = await read(env, "INT_STATUS")
    if faults or interrupt >> INT_LDO_FAULT & 1:
        problems.append(f"after the clears LDO_FAULT 0x{faults:02X} INT_STATUS 0x{interrupt:08X}")

    # bypass: a cluster enabled with L_ldo 0 never regulates, a bad code still sets the fault
    other = 5
    await write(env, f"LDO_CTRL[{other}]", ldo.ctrl_word(True))
    await env.cycles(4)
    await bad(members(other)[3], 3)
    bypass_hits = [entry for entry in bench.history["bad"] if entry[2] == "bypass"]
    if not bench.ldo.cores[members(other)[3]].fault or not bypass_hits:
        problems.append("a bad code in bypass set no fault")
    await read(env, f"LDO_CORE[{members(other)[3]}]")
    await read(env, "INT_STATUS")
    await write(env, f"LDO_FAULT[{other}]", 0xFF)
    await read(env, f"LDO_FAULT[{other}]")

    # a core left regulating meets a run of random codes
    bench.random_cmp = (random.Random(420), 0.05)
    await run(env, 600)
    bench.random_cmp = None
    await write(env, f"LDO_FAULT[{c}]", 0xFF)
    await write(env, "INT_STATUS", 1 << INT_LDO_FAULT)
    await run(env, 200)
    for k in cores:
        await read(env, f"LDO_CORE[{k}]")
    modes = {entry[2] for entry in bench.history["bad"]}
    figure_line(f"ldo bad codes: {len(bench.history['bad'])} bad cycles in modes {sorted(modes)}, "
                f"{bench.ldo.events['bad']} in the model")
    for mode in modes:
        hit("top.ldo.fault", f"bad_in_{mode}")
    if not problems:
        hit("top.ldo.fault", "cleared")
    await finish(env, bench, problems, [c, other])


# =============================================================================
# 3. L_ldo writes in every state
# =============================================================================


@cocotb.test()
async def limit_writes(dut):
    """LDO_LIMIT written while enabled, disabled with a core not in bypass, disabled in bypass and locked.

    The write is refused while ENABLE is 1 and while a core of the cluster
    is not in bypass (here ramping out with RAMP 1 after the disable), is
    taken once every core is in bypass, and is refused under the lock. The
    bench compares every PSLVERR with the register model and the new L_ldo
    with the model's u.
    """
    c = 3
    env, bench = await start(dut, [c], seed=43, limit=6, loop=ldo.loop_word(coarse=4, ramp=1, floor=32, holdoff=0))
    problems = []
    offset = model.BY_NAME[f"LDO_LIMIT[{c}]"].offset
    await wait_regulating(env, bench, members(c))
    # the counts walk down from 255 before the control is switched off
    await run(env, 400)
    await bench.settle()
    lowest = min(bench.ldo.legs()[CORES_PER_CLUSTER * c:CORES_PER_CLUSTER * (c + 1)])
    if lowest > 200:
        problems.append(f"the counts of cluster {c} stayed at {lowest} legs or more")
    outcomes = {}

    done = await env.apb.write(offset, 9)
    outcomes["enabled"] = done.error
    await write(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(False))
    await env.cycles(6)
    done = await env.apb.write(offset, 9)
    outcomes["ramping"] = done.error
    await bench.settle()
    ramping = [k for k in members(c) if bench.ldo.cores[k].mode != BYPASS]
    await wait_until(env, lambda: all(bench.ldo.cores[k].mode == BYPASS for k in members(c)), 2000, "bypass")
    await env.cycles(4)
    done = await env.apb.write(offset, 9)
    outcomes["bypass"] = done.error
    value = await read(env, f"LDO_LIMIT[{c}]")
    await write(env, "CTRL", regmap.PMC_CTRL_ENABLE | regmap.PMC_CTRL_LOCK)
    done = await env.apb.write(offset, 3)
    outcomes["locked"] = done.error
    limit_after = await read(env, f"LDO_LIMIT[{c}]")

    # enabled again under the lock is refused too, and L_ldo 9 now bounds u
    done = await env.apb.write(model.BY_NAME[f"LDO_CTRL[{c}]"].offset, ldo.ctrl_word(True))
    outcomes["ctrl_locked"] = done.error
    figure_line(f"ldo limit writes: refused enabled {int(outcomes['enabled'])}, ramping {int(outcomes['ramping'])} "
                f"({len(ramping)} cores not in bypass), bypass {int(outcomes['bypass'])}, locked "
                f"{int(outcomes['locked'])}, LDO_LIMIT {value} then {limit_after}")
    expected = {"enabled": True, "ramping": True, "bypass": False, "locked": True, "ctrl_locked": True}
    if outcomes != expected:
        problems.append(f"LDO_LIMIT outcomes {outcomes}, expected {expected}")
    if not ramping:
        problems.append("no core was still ramping when the write came")
    if value != 9 or limit_after != 9:
        problems.append(f"LDO_LIMIT reads {value} and {limit_after}, expected 9")
    for name, refused in outcomes.items():
        if name in ("enabled", "ramping", "bypass", "locked") and refused == expected[name]:
            hit("top.ldo.limit", name)
    await finish(env, bench, problems, [c])


# =============================================================================
# 4. Faster transitions wait for bypass
# =============================================================================


@cocotb.test()
async def faster_transition_waits_for_bypass(dut):
    """A faster entry holds the cluster, and its divider raise goes out only once every count is 255.

    Two clusters regulate at entry 16 and are sent to entry 20, one of them
    with RAMP 1 so that its cores take up to 223 cycles to reach 255. The
    bench checks in every cycle that a divider raise follows a cycle with
    every count of the cluster at 255 and bypass_o high, and the figures give
    the delay from the request to the raise.
    """
    clusters = [1, 4]
    env, bench = await start(dut, clusters, seed=44, entry=16, loop=ldo.loop_word(coarse=4, ramp=8, floor=32))
    await write(env, "LDO_LOOP[4]", ldo.loop_word(coarse=4, ramp=1, floor=32, holdoff=4))
    problems = []
    await wait_regulating(env, bench, [k for c in clusters for k in members(c)])
    await run(env, 600)
    await bench.settle()
    lowest = min(bench.ldo.legs()[CORES_PER_CLUSTER * 4:CORES_PER_CLUSTER * 5])
    before = len(bench.divider_raises)
    requested = env.cycle
    for c in clusters:
        await write(env, f"SEQ_REQUEST[{c}]", ENTRY)
    await settle_entries(env, {c: ENTRY for c in clusters})
    await bench.settle()
    raises = bench.divider_raises[before:]
    for c in clusters:
        own = [entry for entry in raises if entry[1] == c]
        if not own:
            problems.append(f"cluster {c} made no divider raise")
            continue
        delay = own[0][0] - requested
        figure_line(f"ldo faster transition: cluster {c} first divider raise {delay} cycles after the request, "
                    f"{len(own)} raises, all with bypass {all(entry[3] for entry in own)}")
        if c == 4 and delay < LEGS_MAX - lowest:
            problems.append(f"cluster {c} raised its divider {delay} cycles after the request, before a ramp of "
                            f"RAMP 1 from {lowest} legs could end")
    hit("top.ldo.hold", "faster_transition")
    # the cores regulate again at the new entry
    await wait_regulating(env, bench, [k for c in clusters for k in members(c)])
    await finish(env, bench, problems, clusters)


# =============================================================================
# 5. Timeouts, commits and reset
# =============================================================================


@cocotb.test()
async def timeouts_commits_and_reset(dut):
    """A rail timeout, a divider timeout and a commit hold the cluster; a reset in regulation clears it.

    With the cores regulating, a withheld acknowledge of a move on cluster 0
    times out, and the hold zeroes every u there until SEQ_ERROR is cleared.
    A withheld divider acknowledge on cluster 6 does the same. A P-state
    commit of cluster 6 holds its cores while it runs. Then the controller
    is reset while every core regulates, every count reads 255 from the
    reset, and an APB read in the first cycle after it sees LDO_CORE at its
    reset value.
    """
    clusters = [0, 6]
    env, bench = await start(dut, clusters, seed=45)
    problems = []
    await wait_regulating(env, bench, [k for c in clusters for k in members(c)])

    # rail timeout on a move of cluster 0
    await write(env, "SEQ_ACK_TIMEOUT", 64)
    env.regulator.withhold_ack.add(0)
    await write(env, "SEQ_REQUEST[0]", ENTRY - 2)
    await wait_until(env, lambda: bench.ldo.cores[0].trim == 0 and bench.last_sample is not None
                     and any(bench.last_sample.timeouts[0]), 4000, "the rail timeout of cluster 0")
    await run(env, 300)
    await bench.settle()
    if any(bench.core_trims(members(0))):
        problems.append(f"u of cluster 0 {bench.core_trims(members(0))} under a rail timeout")
    else:
        hit("top.ldo.hold", "rail_timeout")
    env.regulator.withhold_ack.discard(0)
    await write(env, "SEQ_ERROR", 1 << regmap.PMC_SEQ_ERR_ACK_LSB)
    await write(env, "SEQ_ACK_TIMEOUT", 0xFFFF)
    await settle_entries(env, {0: ENTRY - 2})

    # divider timeout on a cut of cluster 6
    await write(env, "SEQ_DIV_TIMEOUT", 64)
    env.clock_generator.withhold.add(6)
    await write(env, "SEQ_REQUEST[6]", ENTRY - 3)
    await wait_until(env, lambda: bench.last_sample is not None and bench.last_sample.timeouts[6][1], 4000,
                     "the divider timeout of cluster 6")
    await run(env, 300)
    await bench.settle()
    if any(bench.core_trims(members(6))):
        problems.append(f"u of cluster 6 {bench.core_trims(members(6))} under a divider timeout")
    else:
        hit("top.ldo.hold", "divider_timeout")
    env.clock_generator.withhold.discard(6)
    await write(env, "SEQ_ERROR", 1 << (regmap.PMC_SEQ_ERR_DIV_LSB + 6))
    await write(env, "SEQ_DIV_TIMEOUT", 0xFFFF)
    await settle_entries(env, {6: ENTRY - 3})
    await wait_regulating(env, bench, members(6))

    # commit of the same table while cluster 6 regulates
    held_before = bench.ldo.events["zero_hold"]
    await commit_tables(env, bench, [6])
    await bench.settle()
    if bench.ldo.events["zero_hold"] == held_before:
        problems.append("the commit of cluster 6 zeroed no u")
    else:
        hit("top.ldo.hold", "commit")
    await wait_regulating(env, bench, [k for c in clusters for k in members(c)])
    await run(env, 200)

    # reset in regulation, a read in the first cycle after it
    core = members(6)[2]
    await env.clock_reset.assert_reset()
    await env.cycles(5)
    await RisingEdge(dut.clk_i)
    await Timer(200, unit="ps")
    cycle0 = env.clock_reset.begin_release()
    completion, error, data = await raw_apb(env, cycle0, ldo.CORE_BASE + 4 * core, write=False)
    completion2, error2, data2 = await raw_apb(env, completion + 1, ldo.LOWERED_BASE + 4 * 6, write=False)
    await env.cycles(50)
    legs = as_int(dut.ldo_legs_o)
    figure_line(f"ldo reset in regulation: LDO_CORE[{core}] 0x{data & MASK32:08X} completed in cycle "
                f"{completion - cycle0} after release, LDO_LOWERED[6] 0x{data2 & MASK32:08X}, "
                f"{len(bench.history['reset_cycles'])} reset cycles checked")
    if error or data != ldo.CORE_RESET or error2 or data2 != 0:
        problems.append(f"first reads after reset LDO_CORE 0x{data & MASK32:08X} PSLVERR {error}, "
                        f"LDO_LOWERED 0x{data2 & MASK32:08X} PSLVERR {error2}")
    first = apb_timing.completion(cycle0, ldo.CORE_BASE + 4 * core, write=False, error=False)
    second = apb_timing.completion(completion + 1, ldo.LOWERED_BASE + 4 * 6, write=False, error=False)
    if not first.allows(completion) or not second.allows(completion2):
        problems.append(f"first reads after reset completed in cycles {completion - cycle0} and "
                        f"{completion2 - cycle0}, expected {first.shifted(-cycle0)} and {second.shifted(-cycle0)}")
    if legs != (1 << 512) - 1:
        problems.append("ldo_legs_o not all 255 after the reset")
    if not bench.history["reset_cycles"]:
        problems.append("no reset cycle was checked")
    else:
        hit("top.ldo.reset", "mid_regulation")
        hit("top.ldo.reset", "first_cycle_access")
    await finish(env, bench, problems)


# =============================================================================
# 6. Transfers to the rail
# =============================================================================


async def transfer_case(dut, seed: int, label: str, setup) -> tuple[TopEnv, LdoBench, list[str], int]:
    c = 0
    env, bench = await start(dut, [c], seed=seed, vtr_limit=31, lower=LDO_LOWER, upper=LDO_UPPER,
                             loop=ldo.loop_word(coarse=4, ramp=8, floor=32, holdoff=0))
    problems = []
    await setup(env, bench, c)
    await env.cycles(8)
    since = env.cycle
    await run(env, 20 * (INTERVAL + 16))
    await bench.settle()
    transfers = [entry for entry in bench.history["transfers"] if entry[0] >= since and entry[1] == c]
    ends = [end for end in bench.window_ends[c] if end[0] >= since]
    counted = await read(env, f"LDO_TRANSFERS[{c}]")
    lowered = await read(env, f"VTR_LOWERED[{c}]")
    figure_line(f"ldo transfer {label}: {len(transfers)} transfers at {len(ends)} window ends, LDO_TRANSFERS "
                f"{counted}, VTR_LOWERED {lowered}, u {bench.core_trims(members(c))}")
    # every case needs window ends at which a transfer could have been issued
    if len(ends) < 10:
        problems.append(f"{label}: only {len(ends)} window ends")
    return env, bench, problems, len(transfers)


async def blocked(dut, seed: int, label: str, setup, bin_name: str) -> None:
    env, bench, problems, count = await transfer_case(dut, seed, label, setup)
    if count:
        problems.append(f"{label}: {count} transfers")
    else:
        hit("top.ldo.transfer", bin_name)
    await finish(env, bench, problems, [0])


@cocotb.test()
async def transfer_blocked_by_masked_core(dut):
    """A core of cluster 0 with its MASK bit clear blocks every transfer while the other seven regulate."""
    async def setup(env, bench, c):
        await write(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(True, 0x7F))
        await wait_regulating(env, bench, list(members(c))[:7])

    await blocked(dut, 46, "masked core", setup, "blocked_masked")


@cocotb.test()
async def transfer_blocked_by_faulted_core(dut):
    """A faulted core blocks every transfer."""
    async def setup(env, bench, c):
        await wait_regulating(env, bench, members(c))
        bench.forced_cmp[members(c)[5]] = 0b1011
        await env.cycles(2)
        del bench.forced_cmp[members(c)[5]]

    await blocked(dut, 47, "faulted core", setup, "blocked_faulted")


@cocotb.test()
async def transfer_blocked_by_mask_zero(dut):
    """MASK 0 with ENABLE set gives no transfer."""
    async def setup(env, bench, c):
        await write(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(True, 0))

    await blocked(dut, 48, "mask 0", setup, "blocked_mask_zero")


@cocotb.test()
async def transfer_blocked_by_low_minimum(dut):
    """A core whose window minimum is below LOWER blocks every transfer."""
    async def setup(env, bench, c):
        # both monitors of core 4 sit between the warning threshold and LOWER
        for monitor in (2 * members(c)[4], 2 * members(c)[4] + 1):
            bench.forced[monitor] = LDO_LOWER - 5
        await wait_regulating(env, bench, [k for k in members(c) if k != members(c)[4]])

    await blocked(dut, 49, "minimum below", setup, "blocked_below")


@cocotb.test()
async def plain_transfer(dut):
    """Every core of cluster 0 regulates, and the shared trim moves into the rail with no reference moving.

    VTR targets that never lower the rail by themselves (0 and 255) leave the
    transfer as the only TrimLower. At each transfer the rail steps down by
    one, every u falls by one in the cycle that the unit sees R_low fall, and
    every ldo_vref_o must keep its value.
    """
    async def nothing(env, bench, c):
        await wait_regulating(env, bench, members(c))

    env, bench, problems, count = await transfer_case(dut, 50, "plain", nothing)
    kept = len(bench.history["rail_fall_kept"])
    figure_line(f"ldo transfer plain: {len(bench.rail_falls)} rail falls seen, {kept} core references kept, "
                f"{bench.vref_falls_with_rail} fell")
    if count == 0:
        problems.append("no transfer")
    if kept == 0:
        problems.append("no rail fall met a regulating core")
    if bench.vref_falls_with_rail:
        problems.append(f"{bench.vref_falls_with_rail} references fell with the rail")
    if count and kept and not bench.vref_falls_with_rail:
        hit("top.ldo.transfer", "plain")

    # the clear restarts the five counts of the cluster
    await write(env, "LDO_CLEAR", 1 << 0)
    await read_status(env, [0])
    transfers = await read(env, "LDO_TRANSFERS[0]")
    if transfers >= count and count:
        problems.append(f"LDO_TRANSFERS reads {transfers} after the clear, with {count} transfers before it")
    await finish(env, bench, problems, [0])


# =============================================================================
# 7. Deep cut and lowest entry
# =============================================================================


@cocotb.test()
async def deep_cut(dut):
    """A slower transition of six VID steps on a regulating cluster keeps every reference whose u covers it.

    Cluster 7 regulates at entry 20 with L_ldo 15, and entry 18 (six VID
    steps lower) is requested. The slower transition lowers the rail in one
    request, every u falls by six, and no reference of a core with u of six
    or more may fall. Cores with less u follow R_low as the model gives.
    """
    c = 7
    env, bench = await start(dut, [c], seed=51, lower=DEEP_LOWER, upper=DEEP_LOWER)
    problems = []
    await wait_regulating(env, bench, members(c), trim=7, limit=120_000)
    before = list(bench.ldo.vrefs())[CORES_PER_CLUSTER * c:CORES_PER_CLUSTER * (c + 1)]
    trims = bench.core_trims(members(c))
    falls = len(bench.rail_falls)
    await write(env, f"SEQ_REQUEST[{c}]", ENTRY - 2)
    await settle_entries(env, {c: ENTRY - 2})
    await bench.settle()
    after = list(bench.ldo.vrefs())[CORES_PER_CLUSTER * c:CORES_PER_CLUSTER * (c + 1)]
    deep = [fall for fall in bench.rail_falls[falls:] if fall[1] == c]
    figure_line(f"ldo deep cut: u {trims} before, falls of R_low {[fall[2] for fall in deep]}, references "
                f"{before} to {after}, {bench.vref_falls_with_rail} fell with the rail")
    if not deep or max(fall[2] for fall in deep) < 2:
        problems.append(f"no rail fall of several steps seen ({deep})")
    if bench.vref_falls_with_rail:
        problems.append(f"{bench.vref_falls_with_rail} references fell with the rail")
    else:
        hit("top.ldo.rail", "deep_cut")

    # a core whose margin falls below LOWER gives up one step per window end
    core = members(c)[2]
    await read_status(env, [c])
    raised_before = await read(env, f"LDO_RAISED[{c}]")
    trim_before = bench.ldo.cores[core].trim
    for monitor in (2 * core, 2 * core + 1):
        bench.forced[monitor] = DEEP_LOWER - 5
    await run(env, 3 * (INTERVAL + 16))
    bench.forced.clear()
    await bench.settle()
    raised = await read(env, f"LDO_RAISED[{c}]")
    figure_line(f"ldo deep cut: core {core} u {trim_before} to {bench.ldo.cores[core].trim} with its minimum "
                f"below LOWER, LDO_RAISED {raised_before} to {raised}")
    if trim_before and raised <= raised_before:
        problems.append(f"core {core} at u {trim_before} below LOWER raised no count")
    if bench.ldo.cores[core].trim >= trim_before and trim_before:
        problems.append(f"core {core} kept u {trim_before} with its minimum below LOWER")
    await finish(env, bench, problems, [c])


@cocotb.test()
async def lowest_entry(dut):
    """Entry 0 with the rail trimmed as far as it goes and L_ldo 15: u stops where R_low - u reaches 0."""
    c = 5
    env, bench = await start(dut, [c], seed=52, entry=0, vtr_limit=31, lower=0, upper=60)
    problems = []
    await wait_until(env, lambda: bench.last_sample is not None and bench.last_sample.seq[c].trim >= 20, 150_000,
                     "the rail trim of cluster 5")
    await run(env, 30 * (INTERVAL + 16))
    await bench.settle()
    rail = bench.last_sample.vid_low[c]
    trims = bench.core_trims(members(c))
    vrefs = bench.ldo.vrefs()[CORES_PER_CLUSTER * c:CORES_PER_CLUSTER * (c + 1)]
    figure_line(f"ldo lowest entry: R_low {rail}, u {trims}, references {vrefs}, clamps {bench.ldo.events['clamp']}")
    if bench.ldo.events["clamp"]:
        problems.append(f"R - u went below 0 in {bench.ldo.events['clamp']} core cycles")
    if any(trim > rail for trim in trims):
        problems.append(f"u {trims} above R_low {rail}")
    if max(trims) != min(rail, LDO_LIMIT):
        problems.append(f"no core reached u = min(R_low, L_ldo) = {min(rail, LDO_LIMIT)}: {trims}")
    else:
        hit("top.ldo.rail", "lowest_entry")
    await finish(env, bench, problems, [c])


# =============================================================================
# 8. Warning and emergency in motion
# =============================================================================


@cocotb.test()
async def events_in_motion(dut):
    """Warnings and emergencies that meet a ramping core, a transfer and a rail move.

    Cluster 1 regulates with transfers into the rail, on a regulator that
    takes 40 cycles per VID step, and RAMP 1 keeps every ramp to bypass long.
    Warning and emergency codes are put on cores in each of the three
    situations, which the bench classifies from the model in the cycle in
    which the core sees the event, and every cycle is checked against the
    model.
    """
    c = 1
    env, bench = await start(dut, [c], seed=53, vtr_limit=31, lower=LDO_LOWER, upper=LDO_UPPER,
                             regulator=RegulatorConfig(cycles_per_step=40, settle_cycles=4),
                             loop=ldo.loop_word(coarse=4, ramp=1, floor=32, holdoff=1))
    problems = []
    generator = random.Random(53)
    await wait_regulating(env, bench, members(c))
    wanted = ("ramp", "transfer", "rail_move")
    start_cycle = env.cycle
    while min(bench.event_contexts[name] for name in wanted) < 3 and env.cycle - start_cycle < 150_000:
        await env.cycles(1)
        sample = bench.vtr_samples.get(env.cycle - 1) or bench.last_sample
        ramping = [k for k in members(c) if bench.ldo.cores[k].mode == RAMP]
        transfers = [t for t, cl in bench.history["transfers"] if cl == c]
        cores = None
        if sample is not None and sample.ramping[c] and bench.event_contexts["rail_move"] < 3:
            cores = list(members(c))
        elif transfers and bench.last_sample is not None and env.cycle - transfers[-1] < 12 \
                and bench.event_contexts["transfer"] < 3:
            cores = list(members(c))
        elif len(ramping) >= 2 and bench.event_contexts["ramp"] < 3:
            cores = ramping
        if cores is None:
            if generator.random() < 0.002:
                # a warning pulse sends a core out of regulation by the ramp
                bench.forced[2 * generator.choice(members(c))] = WARNING_CODE - 3
                await env.cycles(2)
                bench.forced.clear()
            continue
        k = generator.choice(cores)
        code = EMERGENCY_CODE - 5 if generator.random() < 0.5 else WARNING_CODE - 3
        bench.forced[2 * k + 1] = code
        await env.cycles(generator.randint(1, 3))
        bench.forced.clear()
        await env.cycles(generator.randint(50, 300))
        env.watchdog.kick()
    await bench.settle()
    figure_line(f"ldo events in motion: events met {dict(bench.event_contexts)}, "
                f"{len(bench.history['transfers'])} transfers")
    for name in wanted:
        if bench.event_contexts[name] == 0:
            problems.append(f"no warning or emergency met a core during a {name}")
        else:
            hit("top.ldo.event", f"during_{name}")
    await finish(env, bench, problems, [c])


# =============================================================================
# 9. LDO control disabled
# =============================================================================


@cocotb.test()
async def disabled_busy_run(dut):
    """With every ENABLE at reset, a busy run keeps every count at 255 in every cycle.

    Trimming, warnings, emergencies, transitions and random comparator codes
    with non-thermometer codes run on every cluster. Every ldo_legs_o must
    read 255 and every reference R_low in every cycle, no fault may set, the
    LDO counts stay 0, and the skip ratios, throttles, trim commands and
    sequencer steps follow the models, which have no LDO in them.
    """
    clusters = list(range(CLUSTERS))
    env, bench = await ldo_bench(dut, seed=54)
    await prepare(env, bench, clusters)
    await enable_trim(env, clusters, limit=31, window=2, holdoff=1)
    problems = []
    generator = random.Random(54)
    bench.random_cmp = (random.Random(540), 0.2)
    legs_seen = set()
    for round_number in range(40):
        action = generator.random()
        if action < 0.4:
            k = generator.randrange(CORES)
            bench.forced[2 * k] = EMERGENCY_CODE - 5 if generator.random() < 0.5 else WARNING_CODE - 2
            await env.cycles(generator.randint(1, 4))
            bench.forced.clear()
        elif action < 0.6:
            c = generator.randrange(CLUSTERS)
            await write(env, f"SEQ_REQUEST[{c}]", generator.choice((16, 18, 20, 22)))
        await run(env, generator.randint(200, 900))
        legs_seen.add(as_int(dut.ldo_legs_o))
    await bench.settle()
    for c in clusters:
        for name in ldo.COUNT_REGISTERS:
            value = await read(env, f"{name}[{c}]")
            if value:
                problems.append(f"{name}[{c}] reads {value} with LDO control off")
    for k in range(0, CORES, 9):
        await read(env, f"LDO_CORE[{k}]")
    faults = [k for k in range(CORES) if bench.ldo.cores[k].fault]
    figure_line(f"ldo disabled: {bench.ldo_checks} cycles checked, leg words seen {len(legs_seen)}, faults {faults}, "
                f"{bench.non_thermometer_driven} non-thermometer codes driven")
    if faults:
        problems.append(f"faults set with LDO control off: {faults}")
    if legs_seen != {(1 << 512) - 1}:
        problems.append("a leg count other than 255 with LDO control off")
    else:
        hit("top.ldo.disabled", "busy_run")
    await finish(env, bench, problems)


# =============================================================================
# 10. Random run
# =============================================================================


async def soak(dut, seed: int, label: str, waits: tuple[int, int], ramps: tuple[int, ...], floors: tuple[int, ...],
               coarse: tuple[int, int]) -> None:
    """Every cluster under random LDO settings, writes, clears, faults, events, loads and transitions.

    Each cluster regulates with its own random limit, targets and loop
    settings, half of them with transfers into the rail. Random actions then
    rewrite the settings (valid and refused values), clear counts and faults,
    put bad codes, warnings and emergencies on cores, change the core loads,
    switch clusters off and on, and move the entries. Every cycle is checked
    against the models, and every register read against the register model
    and the LDO model.
    """
    clusters = list(range(CLUSTERS))
    generator = random.Random(seed)
    env, bench = await ldo_bench(dut, seed=seed)
    await prepare(env, bench, clusters)
    for c in clusters:
        await enable_trim(env, [c], limit=generator.choice((0, 31)), lower=0, upper=255, window=WINDOW_K,
                          holdoff=generator.randint(0, 2))

    def loop_setting() -> int:
        return ldo.loop_word(coarse=generator.randint(*coarse), ramp=generator.choice(ramps),
                             floor=generator.choice(floors), holdoff=generator.randint(0, 3))

    def target_setting() -> int:
        lower = generator.randint(92, 125)
        return ldo.target_word(lower, generator.randint(lower, 135))

    for c in clusters:
        await write(env, f"LDO_LIMIT[{c}]", generator.randint(1, 15))
        await write(env, f"LDO_TARGET[{c}]", target_setting())
        await write(env, f"LDO_LOOP[{c}]", loop_setting())
        await write(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(True, 0xFF if generator.random() < 0.7 else
                                                          generator.randrange(256)))
    bench.loads = [generator.uniform(0.1, 1.0) for _ in range(CORES)]
    actions: dict[str, int] = defaultdict(int)
    start_cycle = env.cycle
    while env.cycle - start_cycle < 40_000:
        action = generator.choice(("event", "loop", "target", "refused", "clear", "bad", "fault_clear", "entry",
                                   "toggle", "limit", "read", "load", "low"))
        c = generator.randrange(CLUSTERS)
        k = generator.choice(members(c))
        offset = None
        if action == "event":
            bench.forced[2 * k + generator.randrange(2)] = generator.choice((EMERGENCY_CODE - 5, WARNING_CODE - 2))
            await env.cycles(generator.randint(1, 3))
            bench.forced.clear()
        elif action == "loop":
            await write(env, f"LDO_LOOP[{c}]", loop_setting())
        elif action == "target":
            await write(env, f"LDO_TARGET[{c}]", target_setting())
        elif action == "refused":
            offset, data = generator.choice(((model.BY_NAME[f"LDO_LOOP[{c}]"].offset, ldo.loop_word(coarse=0)),
                                             (model.BY_NAME[f"LDO_LOOP[{c}]"].offset, ldo.loop_word(ramp=0)),
                                             (model.BY_NAME[f"LDO_TARGET[{c}]"].offset, ldo.target_word(130, 120))))
            done = await env.apb.write(offset, data)
            if not done.error:
                bench.fail(f"cycle {done.cycle}: out-of-range write 0x{data:08X} to 0x{offset:03X} accepted")
        elif action == "clear":
            await write(env, "LDO_CLEAR", generator.randrange(1, 256))
        elif action == "bad":
            bench.forced_cmp[k] = generator.choice(ldo.NON_THERMOMETER)
            await env.cycles(generator.randint(1, 2))
            del bench.forced_cmp[k]
        elif action == "fault_clear":
            await write(env, f"LDO_FAULT[{c}]", generator.randrange(256))
        elif action == "entry":
            await write(env, f"SEQ_REQUEST[{c}]", generator.choice((17, 18, 20, 21)))
        elif action == "toggle":
            enable = generator.random() < 0.6
            await write(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(enable, 0xFF if generator.random() < 0.7 else
                                                              generator.randrange(256)))
        elif action == "limit":
            # accepted only with the cluster off and every core in bypass; the bench checks the outcome
            await env.apb.write(model.BY_NAME[f"LDO_LIMIT[{c}]"].offset, generator.randint(0, 15))
        elif action == "read":
            await read(env, generator.choice((f"LDO_CORE[{k}]", f"LDO_FAULT[{c}]", "INT_STATUS") +
                                             tuple(f"{name}[{c}]" for name in ldo.COUNT_REGISTERS)))
        elif action == "load":
            bench.loads[k] = generator.uniform(0.05, 1.0)
        elif action == "low":
            # a core's margin falls just above the warning threshold for a window or two
            for monitor in (2 * k, 2 * k + 1):
                bench.forced[monitor] = WARNING_CODE + 1
            await env.cycles(generator.randint(300, 700))
            bench.forced.clear()
        actions[action] += 1
        await env.cycles(generator.randint(*waits))
        env.watchdog.kick()
    await bench.settle()
    events = bench.ldo.events
    outcomes: dict[str, int] = defaultdict(int)
    for _, reason, _ in bench.refusals:
        outcomes[reason] += 1
    figure_line(f"ldo random {label}: {sum(actions.values())} actions {dict(sorted(actions.items()))}, "
                f"limit writes {dict(outcomes)}, model events {dict(events)}")
    problems = []
    for name in ("rise", "fall", "enter", "ramp_start", "ramp_end", "bad", "zero_emergency", "zero_edge"):
        if events[name] == 0:
            problems.append(f"no {name} event in the random run")
    await finish(env, bench, problems, clusters)


@cocotb.test()
async def random_soak(dut):
    """Random run with moderate settings and actions 20 to 400 cycles apart."""
    await soak(dut, 55, "soak", (20, 400), (1, 2, 8, 64, 255), (0, 16, 32, 100, 200), (1, 15))


@cocotb.test()
async def random_extremes(dut):
    """Random run with the loop settings at their ends and actions 2 to 120 cycles apart."""
    await soak(dut, 56, "extremes", (2, 120), (1, 255), (0, 254, 255), (1, 15))
